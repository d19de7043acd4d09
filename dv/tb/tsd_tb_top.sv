// Top-level testbench

module tsd_tb_top
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
#(
    parameter int unsigned NumCores = 2,
    parameter build_e      Build    = BUILD_BUS_ONLY
) ();

  logic                                           clk;
  logic                                           rst_n;

  logic      [  NumCores-1:0]                     core_l1_req_valid;
  core_req_t [  NumCores-1:0]                     core_l1_req;
  logic      [  NumCores-1:0][ThreadsPerCore-1:0] l1_core_req_ready;
  logic      [  NumCores-1:0]                     l1_core_rsp_valid;
  core_rsp_t [  NumCores-1:0]                     l1_core_rsp;
  logic      [  NumCores-1:0][              63:0] core_accepted;

  logic      [    AxiIdW-1:0]                     axi_awid;
  logic      [  AxiAddrW-1:0]                     axi_awaddr;
  logic      [           7:0]                     axi_awlen;
  logic      [           2:0]                     axi_awsize;
  logic      [           1:0]                     axi_awburst;
  logic                                           axi_awlock;
  logic      [           3:0]                     axi_awcache;
  logic      [           2:0]                     axi_awprot;
  logic      [           3:0]                     axi_awqos;
  logic                                           axi_awvalid;
  logic                                           axi_awready;
  logic      [  AxiDataW-1:0]                     axi_wdata;
  logic      [  AxiStrbW-1:0]                     axi_wstrb;
  logic                                           axi_wlast;
  logic      [  AxiUserW-1:0]                     axi_wuser;
  logic                                           axi_wvalid;
  logic                                           axi_wready;
  logic      [    AxiIdW-1:0]                     axi_bid;
  logic      [           1:0]                     axi_bresp;
  logic                                           axi_bvalid;
  logic                                           axi_bready;
  logic      [    AxiIdW-1:0]                     axi_arid;
  logic      [  AxiAddrW-1:0]                     axi_araddr;
  logic      [           7:0]                     axi_arlen;
  logic      [           2:0]                     axi_arsize;
  logic      [           1:0]                     axi_arburst;
  logic                                           axi_arlock;
  logic      [           3:0]                     axi_arcache;
  logic      [           2:0]                     axi_arprot;
  logic      [           3:0]                     axi_arqos;
  logic                                           axi_arvalid;
  logic                                           axi_arready;
  logic      [    AxiIdW-1:0]                     axi_rid;
  logic      [  AxiDataW-1:0]                     axi_rdata;
  logic      [           1:0]                     axi_rresp;
  logic                                           axi_rlast;
  logic      [  AxiUserW-1:0]                     axi_ruser;
  logic                                           axi_rvalid;
  logic                                           axi_rready;

  logic                                           apb_psel;
  logic                                           apb_penable;
  logic                                           apb_pwrite;
  logic      [  ApbAddrW-1:0]                     apb_paddr;
  logic      [  ApbDataW-1:0]                     apb_pwdata;
  logic      [ApbDataW/8-1:0]                     apb_pstrb;
  logic      [           2:0]                     apb_pprot;
  logic      [  ApbDataW-1:0]                     apb_prdata;
  logic                                           apb_pready;
  logic                                           apb_pslverr;
  logic                                           irq;

  // Clock, with the cycle count advanced just before each rising edge
  initial begin
    num_cores = NumCores;
    build_l2 = Build == BUILD_L2;
    clk = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = 1'b0;
      #1 cycle++;
      clk = 1'b1;
    end
  end

  // Design. A netlist of the top has no parameters and is built at this bench's size, so it
  // is taken without them under TSD_NETLIST.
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

  // Core request drivers, four thread sources each
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    tsd_core_driver #(
        .CoreIndex(core)
    ) u_driver (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .l1_core_req_ready_i(l1_core_req_ready[core]),
        .l1_core_rsp_valid_i(l1_core_rsp_valid[core]),
        .l1_core_rsp_i      (l1_core_rsp[core]),
        .core_l1_req_valid_o(core_l1_req_valid[core]),
        .core_l1_req_o      (core_l1_req[core]),
        .accepted_o         (core_accepted[core])
    );
  end

  // Memory behind the AXI port, reset with the block
  tsd_axi_slave u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (axi_awid),
      .awaddr_i (axi_awaddr),
      .awlen_i  (axi_awlen),
      .awsize_i (axi_awsize),
      .awburst_i(axi_awburst),
      .awlock_i (axi_awlock),
      .awcache_i(axi_awcache),
      .awprot_i (axi_awprot),
      .awqos_i  (axi_awqos),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .wdata_i  (axi_wdata),
      .wstrb_i  (axi_wstrb),
      .wlast_i  (axi_wlast),
      .wuser_i  (axi_wuser),
      .wvalid_i (axi_wvalid),
      .wready_o (axi_wready),
      .bid_o    (axi_bid),
      .bresp_o  (axi_bresp),
      .bvalid_o (axi_bvalid),
      .bready_i (axi_bready),
      .arid_i   (axi_arid),
      .araddr_i (axi_araddr),
      .arlen_i  (axi_arlen),
      .arsize_i (axi_arsize),
      .arburst_i(axi_arburst),
      .arlock_i (axi_arlock),
      .arcache_i(axi_arcache),
      .arprot_i (axi_arprot),
      .arqos_i  (axi_arqos),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .rid_o    (axi_rid),
      .rdata_o  (axi_rdata),
      .rresp_o  (axi_rresp),
      .rlast_o  (axi_rlast),
      .ruser_o  (axi_ruser),
      .rvalid_o (axi_rvalid),
      .rready_i (axi_rready)
  );

  // Reference model and checkers
  tsd_ref_model u_model (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

`ifndef TSD_NETLIST
  tsd_tb_binds u_binds ();
`else
  // Watch the netlist through the ports of its kept L1 and fabric modules, in place of the
  // binds. The walk monitor reads state inside the L1 and is left out.
  initial begin
    if (NumCores != 2) $fatal(1, "tsd_tb_top: the netlist is built with two cores");
  end

  tsd_l1_perf_mon u_perf_mon_0 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .agent_i  (AgentW'(0)),
      .l1_perf_i(u_dut.\gen_l1[0].u_l1 .l1_perf_o)
  );

  tsd_l1_perf_mon u_perf_mon_1 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .agent_i  (AgentW'(1)),
      .l1_perf_i(u_dut.\gen_l1[1].u_l1 .l1_perf_o)
  );

  tsd_merge_mon u_merge_mon_0 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .agent_i        (AgentW'(0)),
      .l1_bus_req_i   (u_dut.\gen_l1[0].u_l1 .l1_bus_req_o),
      .bus_l1_snoop_i (u_dut.\gen_l1[0].u_l1 .bus_l1_snoop_i),
      .l1_bus_sresp_i (u_dut.\gen_l1[0].u_l1 .l1_bus_sresp_o),
      .bus_l1_commit_i(u_dut.\gen_l1[0].u_l1 .bus_l1_commit_i),
      .bus_l1_cmpl_i  (u_dut.\gen_l1[0].u_l1 .bus_l1_cmpl_i),
      .l1_perf_i      (u_dut.\gen_l1[0].u_l1 .l1_perf_o)
  );

  tsd_merge_mon u_merge_mon_1 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .agent_i        (AgentW'(1)),
      .l1_bus_req_i   (u_dut.\gen_l1[1].u_l1 .l1_bus_req_o),
      .bus_l1_snoop_i (u_dut.\gen_l1[1].u_l1 .bus_l1_snoop_i),
      .l1_bus_sresp_i (u_dut.\gen_l1[1].u_l1 .l1_bus_sresp_o),
      .bus_l1_commit_i(u_dut.\gen_l1[1].u_l1 .bus_l1_commit_i),
      .bus_l1_cmpl_i  (u_dut.\gen_l1[1].u_l1 .bus_l1_cmpl_i),
      .l1_perf_i      (u_dut.\gen_l1[1].u_l1 .l1_perf_o)
  );

  tsd_fabric_mon u_fabric_mon (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .bus_commit_i(u_dut.u_bus_fabric.bus_commit_o),
      .bus_beat_i  (u_dut.u_bus_fabric.bus_beat_o)
  );
`endif

  // Queue the responses of every core
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        if (l1_core_rsp_valid[core]) begin
          rsp_rec_t record;
          record.cycle = cycle;
          record.core  = core;
          record.rsp   = l1_core_rsp[core];
          rsp_queue.push_back(record);
        end
      end
    end
  end

  // No port takes a transfer while in reset, checked from the first clock edge. The registers
  // are still unknown or random there, so only the gating by the reset input holds the ports.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (l1_core_req_ready !== '0) fail("a core port is ready while in reset");
      if (l1_core_rsp_valid !== '0) fail("a core port responds while in reset");
      if ({axi_rready, axi_bready} !== '0) fail("the AXI master is ready for R or B in reset");
      if ({axi_arvalid, axi_awvalid, axi_wvalid} !== '0)
        fail("the AXI master drives a valid in reset");
      if (apb_pready !== 1'b0) fail("the APB port is ready while in reset");
    end
  end

  // Byte offsets of the build's registers, which alone may read other than zero
  bit apb_mapped[int unsigned];

  initial begin
    int count;
    count = tsd_regs_dpi_pkg::tsd_regs_build(NumCores, Build == BUILD_L2);
    for (int index = 0; index < count; index++) begin
      apb_mapped[tsd_regs_dpi_pkg::tsd_regs_offset(index)] = 1'b1;
    end
  end

  // Response fields are zero in reset and while their valid is low. APB read data and PSLVERR
  // are zero in reset, read data also outside the access cycle of a read, for an unmapped offset
  // and with PSLVERR, and PSLVERR rises only in an access cycle. Cycles are counted as the
  // interface counts them, cycle 0 being sampled at the third edge that sees the reset input
  // high.
  longint high_edges;

  always @(posedge clk) begin
    longint port_cycle;
    bit access;
    bit read_access;
    bit mapped;
    high_edges = rst_n ? high_edges + 1 : 0;
    port_cycle = high_edges - 3;

    // Check the response channel of every core
    for (int core = 0; core < NumCores; core++) begin
      if ((l1_core_rsp_valid[core] !== 1'b1) && (l1_core_rsp[core] !== '0)) begin
        fail($sformatf({"core %0d: response 0x%0x (thread %0d tag %0d data 0x%016x status %0d) ",
                        "with its valid %b, %s"}, core, l1_core_rsp[core],
                       l1_core_rsp[core].thread, l1_core_rsp[core].tag, l1_core_rsp[core].data,
                       l1_core_rsp[core].status, l1_core_rsp_valid[core],
                       rst_n ? $sformatf("cycle %0d after reset", port_cycle) : "in reset"));
      end
    end

    // Check the APB read data and slave error
    access = (apb_psel === 1'b1) && (apb_penable === 1'b1);
    read_access = access && (apb_pwrite === 1'b0);
    mapped = (apb_paddr[1:0] == 2'b00) && apb_mapped.exists(int'(apb_paddr));
    if (!rst_n) begin
      if ((apb_prdata !== '0) || (apb_pslverr !== 1'b0)) begin
        fail($sformatf("APB read data 0x%08x and PSLVERR %b in reset, offset 0x%03x psel %b penable %b",
                       apb_prdata, apb_pslverr, apb_paddr, apb_psel, apb_penable));
      end
    end else begin
      if ((apb_prdata !== '0) && !read_access) begin
        fail($sformatf({"APB read data 0x%08x outside the access cycle of a read (psel %b ",
                        "penable %b pwrite %b offset 0x%03x), cycle %0d after reset"}, apb_prdata,
                       apb_psel, apb_penable, apb_pwrite, apb_paddr, port_cycle));
      end else if ((apb_prdata !== '0) && (!mapped || (apb_pslverr !== 1'b0))) begin
        fail($sformatf("APB read data 0x%08x for %s offset 0x%03x with PSLVERR %b, cycle %0d after reset",
                       apb_prdata, mapped ? "mapped" : "unmapped", apb_paddr, apb_pslverr,
                       port_cycle));
      end
      if ((apb_pslverr !== 1'b0) && !access) begin
        fail($sformatf({"APB PSLVERR %b outside an access cycle (psel %b penable %b offset ",
                        "0x%03x), cycle %0d after reset"}, apb_pslverr, apb_psel, apb_penable,
                       apb_paddr, port_cycle));
      end
    end
  end

  // Tests, reset and register accesses
  tsd_test_runner #(
      .NumCores(NumCores)
  ) u_test (
      .clk_i        (clk),
      .rst_no       (rst_n),
      .apb_psel_o   (apb_psel),
      .apb_penable_o(apb_penable),
      .apb_pwrite_o (apb_pwrite),
      .apb_paddr_o  (apb_paddr),
      .apb_pwdata_o (apb_pwdata),
      .apb_pstrb_o  (apb_pstrb),
      .apb_pprot_o  (apb_pprot),
      .apb_prdata_i (apb_prdata),
      .apb_pready_i (apb_pready),
      .apb_pslverr_i(apb_pslverr),
      .irq_i        (irq)
  );

endmodule
