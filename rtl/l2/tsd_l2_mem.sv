// Memory side of the shared L2

module tsd_l2_mem
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Banks
    input  bus_sresp_t  [L2Banks-1:0] bank_mem_sresp_i,
    input  bus_req_t    [L2Banks-1:0] bank_mem_req_i,
    output logic        [L2Banks-1:0] mem_bank_req_ready_o,
    input  bus_beat_t   [L2Banks-1:0] bank_mem_beat_i,
    output logic        [L2Banks-1:0] mem_bank_beat_ready_o,
    input  bus_cmpl_t   [L2Banks-1:0] bank_mem_cmpl_i,
    output logic        [L2Banks-1:0] mem_bank_cmpl_ready_o,
    input  l2_rd_req_t  [L2Banks-1:0] bank_mem_rd_i,
    output logic        [L2Banks-1:0] mem_bank_rd_ready_o,
    output l2_rd_beat_t [L2Banks-1:0] mem_bank_rd_o,
    input  l2_wr_beat_t [L2Banks-1:0] bank_mem_wr_i,
    output logic        [L2Banks-1:0] mem_bank_wr_ready_o,
    output l2_wr_rsp_t  [L2Banks-1:0] mem_bank_wrsp_o,
    input  logic        [L2Banks-1:0] bank_mem_sweep_i,

    // Bus agent
    output bus_req_t   mem_bus_req_o,
    output bus_req_t   mem_bus_next_o,
    input  logic       bus_mem_grant_i,
    output bus_sresp_t mem_bus_sresp_o,
    output bus_beat_t  mem_bus_beat_o,
    input  logic       bus_mem_beat_ready_i,
    output bus_cmpl_t  mem_bus_cmpl_o,

    // AXI4 master
    output axi_req_t l2_axi_req_o,
    input  axi_rsp_t axi_l2_rsp_i,

    // AXI errors and the reset sweep
    output err_event_t mem_regs_err_o,
    output logic       mem_top_sweep_o
);

  logic     [L2Banks-1:0] bank_req_valid;
  logic     [L2Banks-1:0] bank_req_gnt;
  logic     [L2Banks-1:0] bank_beat_valid;
  logic     [L2Banks-1:0] bank_beat_gnt;
  logic     [L2Banks-1:0] bank_cmpl_valid;
  logic     [L2Banks-1:0] bank_cmpl_gnt;

  bus_req_t               req_q;
  bus_req_t               req_next_q;
  bus_req_t               req_pick;
  logic                   req_take;
  logic                   req_pop;

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      bank_req_valid[b]  = bank_mem_req_i[b].valid;
      bank_beat_valid[b] = bank_mem_beat_i[b].valid;
      bank_cmpl_valid[b] = bank_mem_cmpl_i[b].valid;
    end
  end

  assign mem_top_sweep_o = |bank_mem_sweep_i;

  // Combine the answers: every bank answers every broadcast, only the line's bank kills
  always_comb begin
    mem_bus_sresp_o = bank_mem_sresp_i[0];
    for (int unsigned b = 1; b < L2Banks; b++) begin
      mem_bus_sresp_o.kill |= bank_mem_sresp_i[b].kill;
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
  assign mem_bank_req_ready_o = bank_req_gnt & {L2Banks{req_take}};
  always_comb begin
    req_pick = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (bank_req_gnt[b]) begin
        req_pick = bank_mem_req_i[b];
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
  assign mem_bank_beat_ready_o = bank_beat_gnt & {L2Banks{bus_mem_beat_ready_i}};

  always_comb begin
    mem_bus_beat_o = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (bank_beat_gnt[b]) begin
        mem_bus_beat_o = bank_mem_beat_i[b];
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
  assign mem_bank_cmpl_ready_o = bank_cmpl_gnt;

  always_comb begin
    mem_bus_cmpl_o = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (bank_cmpl_gnt[b]) begin
        mem_bus_cmpl_o = bank_mem_cmpl_i[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI port

  tsd_l2_axi u_axi (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bank_axi_rd_i      (bank_mem_rd_i),
      .axi_bank_rd_ready_o(mem_bank_rd_ready_o),
      .axi_bank_rd_o      (mem_bank_rd_o),
      .bank_axi_wr_i      (bank_mem_wr_i),
      .axi_bank_wr_ready_o(mem_bank_wr_ready_o),
      .axi_bank_wrsp_o    (mem_bank_wrsp_o),
      .axi_regs_err_o     (mem_regs_err_o),
      .l2_axi_req_o       (l2_axi_req_o),
      .axi_l2_rsp_i       (axi_l2_rsp_i)
  );

endmodule
