// Tsodilo-L1D top level

module tsd_top
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8,
  parameter build_e      Build    = BUILD_BUS_ONLY
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // Core request channels
  input  logic      [NumCores-1:0]                 core_l1_req_valid_i,
  input  core_req_t [NumCores-1:0]                 core_l1_req_i,
  output logic      [NumCores-1:0][ThreadsPerCore-1:0] l1_core_req_ready_o,

  // Core response channels
  output logic      [NumCores-1:0]                 l1_core_rsp_valid_o,
  output core_rsp_t [NumCores-1:0]                 l1_core_rsp_o,

  // AXI4 master
  output logic [AxiIdW-1:0]                        axi_awid_o,
  output logic [AxiAddrW-1:0]                      axi_awaddr_o,
  output logic [7:0]                               axi_awlen_o,
  output logic [2:0]                               axi_awsize_o,
  output logic [1:0]                               axi_awburst_o,
  output logic                                     axi_awlock_o,
  output logic [3:0]                               axi_awcache_o,
  output logic [2:0]                               axi_awprot_o,
  output logic [3:0]                               axi_awqos_o,
  output logic                                     axi_awvalid_o,
  input  logic                                     axi_awready_i,
  output logic [AxiDataW-1:0]                      axi_wdata_o,
  output logic [AxiStrbW-1:0]                      axi_wstrb_o,
  output logic                                     axi_wlast_o,
  output logic [AxiUserW-1:0]                      axi_wuser_o,
  output logic                                     axi_wvalid_o,
  input  logic                                     axi_wready_i,
  input  logic [AxiIdW-1:0]                        axi_bid_i,
  input  logic [1:0]                               axi_bresp_i,
  input  logic                                     axi_bvalid_i,
  output logic                                     axi_bready_o,
  output logic [AxiIdW-1:0]                        axi_arid_o,
  output logic [AxiAddrW-1:0]                      axi_araddr_o,
  output logic [7:0]                               axi_arlen_o,
  output logic [2:0]                               axi_arsize_o,
  output logic [1:0]                               axi_arburst_o,
  output logic                                     axi_arlock_o,
  output logic [3:0]                               axi_arcache_o,
  output logic [2:0]                               axi_arprot_o,
  output logic [3:0]                               axi_arqos_o,
  output logic                                     axi_arvalid_o,
  input  logic                                     axi_arready_i,
  input  logic [AxiIdW-1:0]                        axi_rid_i,
  input  logic [AxiDataW-1:0]                      axi_rdata_i,
  input  logic [1:0]                               axi_rresp_i,
  input  logic                                     axi_rlast_i,
  input  logic [AxiUserW-1:0]                      axi_ruser_i,
  input  logic                                     axi_rvalid_i,
  output logic                                     axi_rready_o,

  // APB4 register slave
  input  logic                                     apb_psel_i,
  input  logic                                     apb_penable_i,
  input  logic                                     apb_pwrite_i,
  input  logic [ApbAddrW-1:0]                      apb_paddr_i,
  input  logic [ApbDataW-1:0]                      apb_pwdata_i,
  input  logic [ApbDataW/8-1:0]                    apb_pstrb_i,
  input  logic [2:0]                               apb_pprot_i,
  output logic [ApbDataW-1:0]                      apb_prdata_o,
  output logic                                     apb_pready_o,
  output logic                                     apb_pslverr_o,

  // Interrupt
  output logic                                     irq_o
);

  logic                            rst_sync_n;
  logic                            l2_sweep;

  // Core ports and APB seen through the sweep hold
  logic        [NumCores-1:0]      core_req_valid;
  logic        [NumCores-1:0][ThreadsPerCore-1:0] l1_req_ready;
  logic        [NumCores-1:0]      l1_rsp_valid;
  core_rsp_t   [NumCores-1:0]      l1_rsp;

  // AXI4 master and APB handshake ahead of the reset gate
  axi_req_t                        mem_axi_req;
  axi_rsp_t                        axi_mem_rsp;
  logic                            apb_pready;

  // L1 bus agents
  bus_req_t    [NumCores-1:0]      l1_bus_req;
  logic        [NumCores-1:0]      bus_l1_grant;
  bus_sresp_t  [NumCores-1:0]      l1_bus_sresp;
  bus_beat_t   [NumCores-1:0]      l1_bus_beat;
  logic        [NumCores-1:0]      bus_l1_beat_ready;
  err_event_t  [NumCores-1:0]      l1_regs_err;

  // Memory-side agent
  bus_req_t                        mem_bus_req;
  bus_req_t                        mem_bus_next;
  logic                            bus_mem_grant;
  bus_sresp_t                      mem_bus_sresp;
  bus_beat_t                       mem_bus_beat;
  logic                            bus_mem_beat_ready;
  bus_cmpl_t                       mem_bus_cmpl;
  err_event_t                      mem_regs_err;

  // Broadcasts and configuration
  bus_snoop_t                      bus_snoop;
  bus_commit_t                     bus_commit;
  bus_beat_t                       bus_beat;
  bus_cmpl_t                       bus_cmpl;
  tsd_cfg_t                        regs_l1_cfg;

  // Injection and maintenance
  inj_ctrl_t   [NumCores-1:0]      regs_l1_inj;
  inj_done_t   [NumCores-1:0]      l1_regs_inj_done;
  maint_req_t  [NumCores-1:0]      regs_l1_maint;
  logic        [NumCores-1:0]      l1_regs_maint_done;

  // L2 banks, quiet in the bus-only build
  err_event_t  [ErrL2Banks-1:0]       l2_regs_err;
  inj_ctrl_t   [ErrL2Banks-1:0]       regs_l2_inj;
  inj_done_t   [ErrL2Banks-1:0]       l2_regs_inj_done;
  maint_req_t  [ErrL2Banks-1:0]       regs_l2_maint;
  logic        [ErrL2Banks-1:0]       l2_regs_maint_done;
  logic                            l2_regs_sweep;

  // Synchronize the reset release
  tsd_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_sync_n)
  );

  // Hold every core port while the L2 sweeps its tags. The valid is masked as well as the
  // ready, so no request slips into an L1 whose ready is hidden. The response fields are
  // cleared with their valid by the reset level, because the L1 flops behind them hold any
  // value before the first reset edge.
  for (genvar i = 0; i < NumCores; i++) begin : gen_core_hold
    assign core_req_valid[i]      = core_l1_req_valid_i[i] && !l2_sweep;
    assign l1_core_req_ready_o[i] = l1_req_ready[i] & {ThreadsPerCore{!l2_sweep && rst_ni}};
    assign l1_core_rsp_valid_o[i] = l1_rsp_valid[i] && rst_ni;
    assign l1_core_rsp_o[i]       = rst_ni ? l1_rsp[i] : '0;
  end

  // Gate the AXI and APB handshakes with the reset input. The flops behind them clear only
  // once the reset has passed the synchronizer, and they hold any value before the first
  // reset edge, so the ports are held quiet by the reset level itself.
  assign axi_awvalid_o = mem_axi_req.aw_valid && rst_ni;
  assign axi_wvalid_o  = mem_axi_req.w_valid && rst_ni;
  assign axi_bready_o  = mem_axi_req.b_ready && rst_ni;
  assign axi_arvalid_o = mem_axi_req.ar_valid && rst_ni;
  assign axi_rready_o  = mem_axi_req.r_ready && rst_ni;
  assign apb_pready_o  = apb_pready && rst_ni;

  // Flatten the AXI4 request onto the ports
  assign axi_awid_o    = mem_axi_req.aw.id;
  assign axi_awaddr_o  = mem_axi_req.aw.addr;
  assign axi_awlen_o   = mem_axi_req.aw.len;
  assign axi_awsize_o  = mem_axi_req.aw.size;
  assign axi_awburst_o = mem_axi_req.aw.burst;
  assign axi_awlock_o  = mem_axi_req.aw.lock;
  assign axi_awcache_o = mem_axi_req.aw.cache;
  assign axi_awprot_o  = mem_axi_req.aw.prot;
  assign axi_awqos_o   = mem_axi_req.aw.qos;
  assign axi_wdata_o   = mem_axi_req.w.data;
  assign axi_wstrb_o   = mem_axi_req.w.strb;
  assign axi_wlast_o   = mem_axi_req.w.last;
  assign axi_wuser_o   = mem_axi_req.w.user;
  assign axi_arid_o    = mem_axi_req.ar.id;
  assign axi_araddr_o  = mem_axi_req.ar.addr;
  assign axi_arlen_o   = mem_axi_req.ar.len;
  assign axi_arsize_o  = mem_axi_req.ar.size;
  assign axi_arburst_o = mem_axi_req.ar.burst;
  assign axi_arlock_o  = mem_axi_req.ar.lock;
  assign axi_arcache_o = mem_axi_req.ar.cache;
  assign axi_arprot_o  = mem_axi_req.ar.prot;
  assign axi_arqos_o   = mem_axi_req.ar.qos;

  // Gather the AXI4 response from the ports
  always_comb begin
    axi_mem_rsp.aw_ready = axi_awready_i;
    axi_mem_rsp.w_ready  = axi_wready_i;
    axi_mem_rsp.b.id     = axi_bid_i;
    axi_mem_rsp.b.resp   = axi_bresp_i;
    axi_mem_rsp.b_valid  = axi_bvalid_i;
    axi_mem_rsp.ar_ready = axi_arready_i;
    axi_mem_rsp.r.id     = axi_rid_i;
    axi_mem_rsp.r.data   = axi_rdata_i;
    axi_mem_rsp.r.resp   = axi_rresp_i;
    axi_mem_rsp.r.last   = axi_rlast_i;
    axi_mem_rsp.r.user   = axi_ruser_i;
    axi_mem_rsp.r_valid  = axi_rvalid_i;
  end

  // L1 caches
  for (genvar i = 0; i < NumCores; i++) begin : gen_l1
    tsd_l1 #(
      .AgentId(AgentW'(i))
    ) u_l1 (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .core_l1_req_valid_i (core_req_valid[i]),
      .core_l1_req_i       (core_l1_req_i[i]),
      .l1_core_req_ready_o (l1_req_ready[i]),
      .l1_core_rsp_valid_o (l1_rsp_valid[i]),
      .l1_core_rsp_o       (l1_rsp[i]),
      .l1_bus_req_o        (l1_bus_req[i]),
      .bus_l1_grant_i      (bus_l1_grant[i]),
      .bus_l1_snoop_i      (bus_snoop),
      .l1_bus_sresp_o      (l1_bus_sresp[i]),
      .bus_l1_commit_i     (bus_commit),
      .l1_bus_beat_o       (l1_bus_beat[i]),
      .bus_l1_beat_ready_i (bus_l1_beat_ready[i]),
      .bus_l1_beat_i       (bus_beat),
      .bus_l1_cmpl_i       (bus_cmpl),
      .cfg_l1_i            (regs_l1_cfg),
      .l1_regs_err_o       (l1_regs_err[i]),
      .regs_l1_inj_i       (regs_l1_inj[i]),
      .l1_regs_inj_done_o  (l1_regs_inj_done[i]),
      .regs_l1_maint_i     (regs_l1_maint[i]),
      .l1_regs_maint_done_o(l1_regs_maint_done[i]),
      // The testbench reads the perform record through bound monitors
      /* verilator lint_off PINCONNECTEMPTY */
      .l1_perf_o           ()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Bus fabric
  tsd_bus_fabric #(
    .NumCores(NumCores)
  ) u_bus_fabric (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .l1_bus_req_i        (l1_bus_req),
    .bus_l1_grant_o      (bus_l1_grant),
    .l1_bus_sresp_i      (l1_bus_sresp),
    .l1_bus_beat_i       (l1_bus_beat),
    .bus_l1_beat_ready_o (bus_l1_beat_ready),
    .mem_bus_req_i       (mem_bus_req),
    .mem_bus_next_i      (mem_bus_next),
    .bus_mem_grant_o     (bus_mem_grant),
    .mem_bus_sresp_i     (mem_bus_sresp),
    .mem_bus_beat_i      (mem_bus_beat),
    .bus_mem_beat_ready_o(bus_mem_beat_ready),
    .mem_bus_cmpl_i      (mem_bus_cmpl),
    .bus_snoop_o         (bus_snoop),
    .bus_commit_o        (bus_commit),
    .bus_beat_o          (bus_beat),
    .bus_cmpl_o          (bus_cmpl)
  );

  // Memory side: the AXI4 memory port, or the shared L2 in front of it
  if (Build == BUILD_L2) begin : gen_l2
    tsd_l2 u_l2 (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .mem_bus_req_o       (mem_bus_req),
      .mem_bus_next_o      (mem_bus_next),
      .bus_mem_grant_i     (bus_mem_grant),
      .bus_mem_snoop_i     (bus_snoop),
      .mem_bus_sresp_o     (mem_bus_sresp),
      .bus_mem_commit_i    (bus_commit),
      .mem_bus_beat_o      (mem_bus_beat),
      .bus_mem_beat_ready_i(bus_mem_beat_ready),
      .bus_mem_beat_i      (bus_beat),
      .mem_bus_cmpl_o      (mem_bus_cmpl),
      .l2_axi_req_o        (mem_axi_req),
      .axi_l2_rsp_i        (axi_mem_rsp),
      .mem_regs_err_o      (mem_regs_err),
      .l2_regs_err_o       (l2_regs_err),
      .regs_l2_inj_i       (regs_l2_inj),
      .l2_regs_inj_done_o  (l2_regs_inj_done),
      .regs_l2_maint_i     (regs_l2_maint),
      .l2_regs_maint_done_o(l2_regs_maint_done),
      .l2_top_sweep_o      (l2_sweep)
    );
  end else begin : gen_mem_port
    // Queue no second request, because the memory port makes none
    assign mem_bus_next = '0;

    tsd_mem_port u_mem_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .mem_bus_req_o       (mem_bus_req),
      .bus_mem_grant_i     (bus_mem_grant),
      .bus_mem_snoop_i     (bus_snoop),
      .mem_bus_sresp_o     (mem_bus_sresp),
      .bus_mem_commit_i    (bus_commit),
      .mem_bus_beat_o      (mem_bus_beat),
      .bus_mem_beat_ready_i(bus_mem_beat_ready),
      .bus_mem_beat_i      (bus_beat),
      .mem_bus_cmpl_o      (mem_bus_cmpl),
      .mem_axi_req_o       (mem_axi_req),
      .axi_mem_rsp_i       (axi_mem_rsp),
      .mem_regs_err_o      (mem_regs_err)
    );

    // Tie off the L2's register ports, which the bus-only build has no use for
    assign l2_sweep           = 1'b0;
    assign l2_regs_err        = '0;
    assign l2_regs_inj_done   = '0;
    assign l2_regs_maint_done = '0;

    logic unused_l2_regs;
    assign unused_l2_regs = ^{regs_l2_inj, regs_l2_maint};
  end

  // The register block holds the APB off while the L2 sweeps
  assign l2_regs_sweep = l2_sweep;

  // Register block
  tsd_apb_regs #(
    .NumCores(NumCores),
    .Build   (Build)
  ) u_apb_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_sync_n),
    .apb_psel_i    (apb_psel_i),
    .apb_penable_i (apb_penable_i),
    .apb_pwrite_i  (apb_pwrite_i),
    .apb_paddr_i   (apb_paddr_i),
    .apb_pwdata_i  (apb_pwdata_i),
    .apb_pstrb_i   (apb_pstrb_i),
    .apb_pprot_i   (apb_pprot_i),
    .apb_prdata_o  (apb_prdata_o),
    .apb_pready_o  (apb_pready),
    .apb_pslverr_o (apb_pslverr_o),
    .l1_regs_err_i       (l1_regs_err),
    .mem_regs_err_i      (mem_regs_err),
    .l2_regs_err_i       (l2_regs_err),
    .l2_regs_sweep_i     (l2_regs_sweep),
    .regs_l1_inj_o       (regs_l1_inj),
    .l1_regs_inj_done_i  (l1_regs_inj_done),
    .regs_l2_inj_o       (regs_l2_inj),
    .l2_regs_inj_done_i  (l2_regs_inj_done),
    .regs_l1_maint_o     (regs_l1_maint),
    .l1_regs_maint_done_i(l1_regs_maint_done),
    .regs_l2_maint_o     (regs_l2_maint),
    .l2_regs_maint_done_i(l2_regs_maint_done),
    .regs_l1_cfg_o       (regs_l1_cfg),
    .regs_irq_o          (irq_o)
  );

endmodule
