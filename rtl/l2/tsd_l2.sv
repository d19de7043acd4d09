// Shared L2

module tsd_l2
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bus agent
    output bus_req_t    mem_bus_req_o,
    output bus_req_t    mem_bus_next_o,
    input  logic        bus_mem_grant_i,
    input  bus_snoop_t  bus_mem_snoop_i,
    output bus_sresp_t  mem_bus_sresp_o,
    input  bus_commit_t bus_mem_commit_i,
    output bus_beat_t   mem_bus_beat_o,
    input  logic        bus_mem_beat_ready_i,
    input  bus_beat_t   bus_mem_beat_i,
    output bus_cmpl_t   mem_bus_cmpl_o,

    // AXI4 master
    output axi_req_t l2_axi_req_o,
    input  axi_rsp_t axi_l2_rsp_i,

    // Error logs, injection, maintenance and the reset sweep
    output err_event_t               mem_regs_err_o,
    output err_event_t [L2Banks-1:0] l2_regs_err_o,
    input  inj_ctrl_t  [L2Banks-1:0] regs_l2_inj_i,
    output inj_done_t  [L2Banks-1:0] l2_regs_inj_done_o,
    input  maint_req_t [L2Banks-1:0] regs_l2_maint_i,
    output logic       [L2Banks-1:0] l2_regs_maint_done_o,
    output logic                     l2_top_sweep_o
);

  // The register block sizes its L2 ports by its own count of L2 error sources
  if (L2Banks != ErrL2Banks) begin : gen_bad_banks
    $error("tsd_l2: L2Banks differs from the register block's ErrL2Banks");
  end

  // Bank ports
  bus_sresp_t  [L2Banks-1:0] bank_sresp;
  bus_req_t    [L2Banks-1:0] bank_req;
  logic        [L2Banks-1:0] bank_req_valid;
  logic        [L2Banks-1:0] bank_req_gnt;
  bus_beat_t   [L2Banks-1:0] bank_beat;
  logic        [L2Banks-1:0] bank_beat_valid;
  logic        [L2Banks-1:0] bank_beat_gnt;
  bus_cmpl_t   [L2Banks-1:0] bank_cmpl;
  logic        [L2Banks-1:0] bank_cmpl_valid;
  logic        [L2Banks-1:0] bank_cmpl_gnt;



  logic        [L2Banks-1:0] bank_sweep;
  l2_rd_req_t  [L2Banks-1:0] bank_rd;
  logic        [L2Banks-1:0] bank_rd_ready;
  l2_rd_beat_t [L2Banks-1:0] bank_rd_beat;
  l2_wr_beat_t [L2Banks-1:0] bank_wr;
  logic        [L2Banks-1:0] bank_wr_ready;
  l2_wr_rsp_t  [L2Banks-1:0] bank_wrsp;

  bus_req_t                  req_q;
  bus_req_t                  req_next_q;
  bus_req_t                  req_pick;
  logic                      req_take;
  logic                      req_pop;


  // Place the banks
  for (genvar b = 0; b < L2Banks; b++) begin : gen_bank
    tsd_l2_bank #(
        .BankId(L2BankW'(b))
    ) u_bank (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .bus_bank_snoop_i      (bus_mem_snoop_i),
        .bank_bus_sresp_o      (bank_sresp[b]),
        .bus_bank_commit_i     (bus_mem_commit_i),
        .bank_bus_req_o        (bank_req[b]),
        .bus_bank_req_ready_i  (bank_req_gnt[b] && req_take),
        .bank_bus_beat_o       (bank_beat[b]),
        .bus_bank_beat_ready_i (bank_beat_gnt[b] && bus_mem_beat_ready_i),
        .bus_bank_beat_i       (bus_mem_beat_i),
        .bank_bus_cmpl_o       (bank_cmpl[b]),
        .bus_bank_cmpl_ready_i (bank_cmpl_gnt[b]),
        .bank_mem_rd_o         (bank_rd[b]),
        .mem_bank_rd_ready_i   (bank_rd_ready[b]),
        .mem_bank_rd_i         (bank_rd_beat[b]),
        .bank_mem_wr_o         (bank_wr[b]),
        .mem_bank_wr_ready_i   (bank_wr_ready[b]),
        .mem_bank_wrsp_i       (bank_wrsp[b]),
        .bank_regs_err_o       (l2_regs_err_o[b]),
        .regs_bank_inj_i       (regs_l2_inj_i[b]),
        .bank_regs_inj_done_o  (l2_regs_inj_done_o[b]),
        .regs_bank_maint_i     (regs_l2_maint_i[b]),
        .bank_regs_maint_done_o(l2_regs_maint_done_o[b]),
        .bank_top_sweep_o      (bank_sweep[b])
    );

    assign bank_req_valid[b]  = bank_req[b].valid;
    assign bank_beat_valid[b] = bank_beat[b].valid;
    assign bank_cmpl_valid[b] = bank_cmpl[b].valid;

  end

  assign l2_top_sweep_o = |bank_sweep;

  // Combine the answers: every bank answers every broadcast, only the line's bank kills
  always_comb begin
    mem_bus_sresp_o = bank_sresp[0];
    for (int unsigned b = 1; b < L2Banks; b++) begin
      mem_bus_sresp_o.kill |= bank_sresp[b].kill;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // BackInvalidate requests, a queue of two shown to the fabric
  // The fabric sees both entries and can grant the second in the cycle after the first, so
  // the head is dropped in the cycle its grant is seen and never before.
  assign req_pop  = bus_mem_grant_i;
  assign req_take = !req_next_q.valid || req_pop;
  tsd_l2_pick #(
      .N(L2Banks)
  ) u_req_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_req_valid),
      .ready_i(req_take),
      .keep_i (1'b0),
      .gnt_o  (bank_req_gnt)
  );
  always_comb begin
    req_pick = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (bank_req_gnt[b]) begin
        req_pick = bank_req[b];
      end
    end
    req_pick.valid = |bank_req_gnt;
  end
  // Shift on a grant and fill the first free entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= '0;
      req_next_q <= '0;
    end else if (req_pop) begin
      req_q      <= req_next_q.valid ? req_next_q : req_pick;
      req_next_q <= req_next_q.valid ? req_pick : '0;
    end else if (!req_q.valid) begin
      req_q <= req_pick;
    end else if (!req_next_q.valid) begin
      req_next_q <= req_pick;
    end
  end
  assign mem_bus_req_o  = req_q;
  assign mem_bus_next_o = req_next_q;

  // ---------------------------------------------------------------------------------------------
  // Beats, a line's two back to back

  tsd_l2_pick #(
      .N(L2Banks)
  ) u_beat_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_beat_valid),
      .ready_i(bus_mem_beat_ready_i),
      .keep_i (!mem_bus_beat_o.beat),
      .gnt_o  (bank_beat_gnt)
  );

  always_comb begin
    mem_bus_beat_o = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (bank_beat_gnt[b]) begin
        mem_bus_beat_o = bank_beat[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completions, one a cycle

  tsd_l2_pick #(
      .N(L2Banks)
  ) u_cmpl_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_cmpl_valid),
      .ready_i(1'b1),
      .keep_i (1'b0),
      .gnt_o  (bank_cmpl_gnt)
  );

  always_comb begin
    mem_bus_cmpl_o = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (bank_cmpl_gnt[b]) begin
        mem_bus_cmpl_o = bank_cmpl[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI port

  tsd_l2_axi u_axi (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bank_axi_rd_i      (bank_rd),
      .axi_bank_rd_ready_o(bank_rd_ready),
      .axi_bank_rd_o      (bank_rd_beat),
      .bank_axi_wr_i      (bank_wr),
      .axi_bank_wr_ready_o(bank_wr_ready),
      .axi_bank_wrsp_o    (bank_wrsp),
      .axi_regs_err_o     (mem_regs_err_o),
      .l2_axi_req_o       (l2_axi_req_o),
      .axi_l2_rsp_i       (axi_l2_rsp_i)
  );

endmodule
