// Top reset from unknown state

module tb_top_reset_x
  import tsd_pkg::*;
#(
    parameter build_e Build = BUILD_BUS_ONLY
) ();

  localparam int unsigned NumCores = 2;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned WatchCycles = 64;
  localparam int unsigned ControlW = NumCores * ThreadsPerCore + NumCores + 9;

  logic                                       clk;
  logic                                       rst_n;

  logic      [NumCores-1:0]                   core_l1_req_valid;
  core_req_t [NumCores-1:0]                   core_l1_req;
  logic      [NumCores-1:0][ThreadsPerCore-1:0] l1_core_req_ready;
  logic      [NumCores-1:0]                   l1_core_rsp_valid;
  core_rsp_t [NumCores-1:0]                   l1_core_rsp;

  logic      [  AxiIdW-1:0]                   axi_awid;
  logic      [AxiAddrW-1:0]                   axi_awaddr;
  logic      [         7:0]                   axi_awlen;
  logic      [         2:0]                   axi_awsize;
  logic      [         1:0]                   axi_awburst;
  logic                                       axi_awlock;
  logic      [         3:0]                   axi_awcache;
  logic      [         2:0]                   axi_awprot;
  logic      [         3:0]                   axi_awqos;
  logic                                       axi_awvalid;
  logic                                       axi_awready;
  logic      [AxiDataW-1:0]                   axi_wdata;
  logic      [AxiStrbW-1:0]                   axi_wstrb;
  logic                                       axi_wlast;
  logic      [AxiUserW-1:0]                   axi_wuser;
  logic                                       axi_wvalid;
  logic                                       axi_wready;
  logic      [  AxiIdW-1:0]                   axi_bid;
  logic      [         1:0]                   axi_bresp;
  logic                                       axi_bvalid;
  logic                                       axi_bready;
  logic      [  AxiIdW-1:0]                   axi_arid;
  logic      [AxiAddrW-1:0]                   axi_araddr;
  logic      [         7:0]                   axi_arlen;
  logic      [         2:0]                   axi_arsize;
  logic      [         1:0]                   axi_arburst;
  logic                                       axi_arlock;
  logic      [         3:0]                   axi_arcache;
  logic      [         2:0]                   axi_arprot;
  logic      [         3:0]                   axi_arqos;
  logic                                       axi_arvalid;
  logic                                       axi_arready;
  logic      [  AxiIdW-1:0]                   axi_rid;
  logic      [AxiDataW-1:0]                   axi_rdata;
  logic      [         1:0]                   axi_rresp;
  logic                                       axi_rlast;
  logic      [AxiUserW-1:0]                   axi_ruser;
  logic                                       axi_rvalid;
  logic                                       axi_rready;

  logic                                       apb_psel;
  logic                                       apb_penable;
  logic                                       apb_pwrite;
  logic      [ApbAddrW-1:0]                   apb_paddr;
  logic      [ApbDataW-1:0]                   apb_pwdata;
  logic      [ApbDataW/8-1:0]                 apb_pstrb;
  logic      [         2:0]                   apb_pprot;
  logic      [ApbDataW-1:0]                   apb_prdata;
  logic                                       apb_pready;
  logic                                       apb_pslverr;
  logic                                       irq;

  int unsigned                                passed;
  int unsigned                                failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Take the netlist, which is built at this size and has no parameters, under TSD_NETLIST
  tsd_top
`ifndef TSD_NETLIST
  #(
      .NumCores(NumCores),
      .Build   (Build)
  )
`endif
  u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_l1_req_valid_i(core_l1_req_valid),
      .core_l1_req_i      (core_l1_req),
      .l1_core_req_ready_o(l1_core_req_ready),
      .l1_core_rsp_valid_o(l1_core_rsp_valid),
      .l1_core_rsp_o      (l1_core_rsp),
      .axi_awid_o         (axi_awid),
      .axi_awaddr_o       (axi_awaddr),
      .axi_awlen_o        (axi_awlen),
      .axi_awsize_o       (axi_awsize),
      .axi_awburst_o      (axi_awburst),
      .axi_awlock_o       (axi_awlock),
      .axi_awcache_o      (axi_awcache),
      .axi_awprot_o       (axi_awprot),
      .axi_awqos_o        (axi_awqos),
      .axi_awvalid_o      (axi_awvalid),
      .axi_awready_i      (axi_awready),
      .axi_wdata_o        (axi_wdata),
      .axi_wstrb_o        (axi_wstrb),
      .axi_wlast_o        (axi_wlast),
      .axi_wuser_o        (axi_wuser),
      .axi_wvalid_o       (axi_wvalid),
      .axi_wready_i       (axi_wready),
      .axi_bid_i          (axi_bid),
      .axi_bresp_i        (axi_bresp),
      .axi_bvalid_i       (axi_bvalid),
      .axi_bready_o       (axi_bready),
      .axi_arid_o         (axi_arid),
      .axi_araddr_o       (axi_araddr),
      .axi_arlen_o        (axi_arlen),
      .axi_arsize_o       (axi_arsize),
      .axi_arburst_o      (axi_arburst),
      .axi_arlock_o       (axi_arlock),
      .axi_arcache_o      (axi_arcache),
      .axi_arprot_o       (axi_arprot),
      .axi_arqos_o        (axi_arqos),
      .axi_arvalid_o      (axi_arvalid),
      .axi_arready_i      (axi_arready),
      .axi_rid_i          (axi_rid),
      .axi_rdata_i        (axi_rdata),
      .axi_rresp_i        (axi_rresp),
      .axi_rlast_i        (axi_rlast),
      .axi_ruser_i        (axi_ruser),
      .axi_rvalid_i       (axi_rvalid),
      .axi_rready_o       (axi_rready),
      .apb_psel_i         (apb_psel),
      .apb_penable_i      (apb_penable),
      .apb_pwrite_i       (apb_pwrite),
      .apb_paddr_i        (apb_paddr),
      .apb_pwdata_i       (apb_pwdata),
      .apb_pstrb_i        (apb_pstrb),
      .apb_pprot_i        (apb_pprot),
      .apb_prdata_o       (apb_prdata),
      .apb_pready_o       (apb_pready),
      .apb_pslverr_o      (apb_pslverr),
      .irq_o              (irq)
  );

  // Gather the control outputs of every port: core, AXI write and read, APB and interrupt
  function automatic logic [ControlW-1:0] control_outputs();
    return {
      l1_core_req_ready,
      l1_core_rsp_valid,
      axi_awvalid,
      axi_wvalid,
      axi_bready,
      axi_arvalid,
      axi_rready,
      apb_pready,
      apb_pready & apb_pslverr,
      irq,
      axi_wvalid & axi_wlast
    };
  endfunction

  // Count one check
  task automatic check(input string name, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_top_reset_x: %s", name);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;

    // Hold every valid and select low and leave the payloads unknown
    core_l1_req = 'x;
    core_l1_req_valid = '0;
    {axi_bid, axi_bresp, axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_ruser} = 'x;
    {axi_awready, axi_wready, axi_arready} = '1;
    {axi_bvalid, axi_rvalid} = '0;
    {apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = 'x;
    apb_psel = 1'b0;

    // Start with the reset unknown, then assert it
    rst_n = 1'bx;
    $display("tb_top_reset_x: registers and reset start unknown");
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    $display("tb_top_reset_x: %0d cycles in reset, control outputs %b", ResetCycles,
             control_outputs());
    check("a control output is unknown in reset", !$isunknown(control_outputs()));
    check("a valid, ready or interrupt is set in reset",
          {l1_core_req_ready, l1_core_rsp_valid, axi_awvalid, axi_wvalid, axi_arvalid,
           axi_bready, axi_rready, apb_pready, irq} == '0);

    // Release the reset and watch the control outputs
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < WatchCycles; c++) begin
      @(negedge clk);
      if ($isunknown(control_outputs())) begin
        check($sformatf(
              "a control output is unknown %0d cycles after reset: %b", c + 1, control_outputs()),
              1'b0);
      end else if (c == WatchCycles - 1) begin
        check("control outputs known after reset", 1'b1);
      end
    end
    $display("tb_top_reset_x: watched %0d cycles after reset", WatchCycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_top_reset_x: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
