// L2 maintenance walk checker

module tsd_l2_walk_chk
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter int unsigned StallLimit = 8192
) (
    input logic clk_i,
    input logic rst_ni,

    // Engine side
    input maint_req_t regs_bank_maint_i,
    input logic       bank_regs_maint_done_o,

    // AXI writes of the bank
    input l2_wr_beat_t bank_mem_wr_o,
    input logic        mem_bank_wr_ready_i,
    input l2_wr_rsp_t  mem_bank_wrsp_i,

    // Walk and lookup
    input logic                        sweep,
    input logic                        walk_slot_busy,
    input l2_walk_pass_t               walk_pass,
    input l2_walk_pass_t               walk_retry,
    input logic                        walk_active,
    input logic                        walk_decide,
    input logic          [ L2SetW-1:0] walk_decide_set,
    input logic          [ L2WayW-1:0] walk_decide_way,
    input l2_hold_t      [L2Mshrs-1:0] mshr_hold
);

  localparam int unsigned Ids = L2Mshrs;
  localparam int unsigned StallW = $clog2(StallLimit) + 1;

  logic                start;
  logic [L2WalkPosW:0] acted_q;
  logic [     Ids-1:0] walk_write_open_q;
  logic [     Ids-1:0] walk_id_busy;
  logic [  StallW-1:0] stall_q;

  assign start = regs_bank_maint_i.start && !regs_bank_maint_i.one_line;

  // Count the positions decided in order since the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acted_q <= '0;
    end else if (start) begin
      acted_q <= '0;
    end else if (walk_decide) begin
      acted_q <= acted_q + 1'b1;
    end
  end

  // Track AXI writes of MSHRs the walk owns, from the last beat to BRESP
  always_comb begin
    for (int unsigned m = 0; m < Ids; m++) begin
      walk_id_busy[m] = mshr_hold[m].valid && mshr_hold[m].walk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_write_open_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Ids; m++) begin
        if (mem_bank_wrsp_i.valid && (mem_bank_wrsp_i.id[L2MshrW-1:0] == L2MshrW'(m))) begin
          walk_write_open_q[m] <= 1'b0;
        end
        if (bank_mem_wr_o.valid && mem_bank_wr_ready_i && bank_mem_wr_o.beat &&
            (bank_mem_wr_o.id[L2MshrW-1:0] == L2MshrW'(m)) && walk_id_busy[m]) begin
          walk_write_open_q[m] <= 1'b1;
        end
      end
    end
  end

  // Count cycles without a decided position in which no broadcast takes the tag-read slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!walk_active || walk_decide || walk_slot_busy || sweep) begin
      stall_q <= '0;
    end else if (stall_q != StallW'(StallLimit)) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // Issue only into free tag-read slots, never during the sweep, only while walking
  a_walk_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_pass.valid |-> !walk_slot_busy);

  a_walk_no_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_pass.valid |-> !sweep);

  a_walk_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_pass.valid |-> walk_active);

  // Decide positions in order, each once, so the walk position only moves forward
  a_walk_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_decide |-> ({walk_decide_set, walk_decide_way} == acted_q[L2WalkPosW-1:0]) &&
                    !acted_q[L2WalkPosW]);

  // Retry only a pass that reached its decision stage
  a_walk_retry_decides_not :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_retry.valid |-> !walk_decide);

  // Answer once, after every position and every write the walk started is acknowledged
  a_walk_done_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_regs_maint_done_o |-> acted_q[L2WalkPosW] && (acted_q[L2WalkPosW-1:0] == '0));

  a_walk_done_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_regs_maint_done_o |-> (walk_write_open_q == '0) && (walk_id_busy == '0));

  // A walk in a bank with no broadcasts decides a position within the limit
  a_walk_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stall_q == StallW'(StallLimit - 1)) |=> (stall_q != StallW'(StallLimit)))
  else $error("tsd_l2_walk_chk: walk decided no position in %0d idle cycles", StallLimit);

  a_walk_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_regs_maint_done_o |=> !bank_regs_maint_done_o);

  c_walk_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) walk_retry.valid);

  c_walk_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_regs_maint_done_o);

endmodule
