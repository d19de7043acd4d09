// L1 maintenance walker checker

module tsd_l1_maint_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned Waiters    = 25,
    parameter int unsigned StallLimit = 8192
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input maint_req_t                      regs_mt_req_i,
    input logic                            mt_regs_done_o,
    input tp_pass_t                        mt_tp_pass_o,
    input logic                            tp_mt_issue_i,
    input logic                            tp_mt_result_valid_i,
    input logic                            tp_mt_result_replay_i,
    input logic                            tp_mt_result_target_i,
    input logic       [   IndexW+WayW-1:0] tp_mt_result_pos_i,
    input logic                            s2_hit_i,
    input logic       [          WayW-1:0] s2_hit_way_i,
    input logic                            mf_mt_done_i,
    input logic                            busy_q,
    input logic                            one_line_q,
    input logic       [               1:0] flight_q,
    input logic       [           MshrW:0] open_q,
    input logic       [               1:0] stale_q,
    input logic                            walk_waiting_i,
    input l1_alloc_t                       tp_mf_alloc_s2_i,
    input cp_cand_t   [ThreadsPerCore-1:0] cp_tp_cand_i,
    input cp_bypass_t                      cp_tp_bypass_i,
    input sb_drain_t                       sb_tp_drain_i
);

  localparam int unsigned CountW = $clog2(Waiters) + 1;
  localparam int unsigned StallW = $clog2(StallLimit) + 1;

  logic [CountW-1:0] overtaken_q;
  logic              other_alloc;
  logic [StallW-1:0] stall_q;
  logic              core_offer;
  logic              progress;

  assign other_alloc = tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge
                    && (tp_mf_alloc_s2_i.target.kind != TGT_MAINT);

  // Count new MSHRs that other passes take while the walk waits in the waiter order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overtaken_q <= '0;
    end else if (!walk_waiting_i) begin
      overtaken_q <= '0;
    end else if (other_alloc) begin
      overtaken_q <= overtaken_q + 1'b1;
    end
  end

  // Count cycles without progress in which no core pass is offered at S0. Progress is a position
  // that finishes or a CBO of the walk that ends.
  always_comb begin
    core_offer = cp_tp_bypass_i.valid || sb_tp_drain_i.valid;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      core_offer = core_offer || cp_tp_cand_i[t].valid;
    end
  end

  assign progress = (tp_mt_result_valid_i && (stale_q == '0) && !tp_mt_result_replay_i)
                 || mf_mt_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!busy_q || progress || core_offer) begin
      stall_q <= '0;
    end else if (stall_q != StallW'(StallLimit)) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // The sequencer starts a share only when the walker is idle
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_mt_req_i.start |-> !busy_q)
  else $error("tsd_l1_maint_chk: start while busy");

  // The pipeline takes only a pass that is offered, and offers go out only while busy
  a_issue_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tp_mt_issue_i |-> mt_tp_pass_o.valid)
  else $error("tsd_l1_maint_chk: issue without a pass");

  a_offer_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mt_tp_pass_o.valid |-> busy_q && (mt_tp_pass_o.kind == PASS_MAINT))
  else $error("tsd_l1_maint_chk: pass offered while idle");

  // At most two passes sit between S0 and S2, and every S2 result has a pass in flight
  a_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q <= 2'd2)
  else $error("tsd_l1_maint_chk: %0d passes in flight", flight_q);

  a_result_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tp_mt_result_valid_i |-> (flight_q != '0))
  else $error("tsd_l1_maint_chk: S2 result with no pass in flight");

  // Every finished CBO was handed on by this walker, and done waits for all of them
  a_cbo_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mf_mt_done_i |-> (open_q != '0))
  else $error("tsd_l1_maint_chk: CBO done with none open");

  a_cbo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tp_mt_result_valid_i && tp_mt_result_target_i) |-> (open_q <= (MshrW + 1)'(Mshrs - 1)))
  else $error("tsd_l1_maint_chk: more CBOs open than MSHRs");

  // Stale passes are among those in flight
  a_stale_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q <= flight_q)
  else $error("tsd_l1_maint_chk: %0d stale passes with %0d in flight", stale_q, flight_q);

  // Only the waiters recorded ahead of the walk can take a new MSHR before it
  a_mshr_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_waiting_i && other_alloc |-> (overtaken_q < CountW'(Waiters - 1)))
  else
    $error(
        "tsd_l1_maint_chk: %0d other passes took an MSHR while the walk waited", overtaken_q + 1
    );

  // A walk hands on only the line its own way holds
  a_walk_own_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_mt_result_valid_i && tp_mt_result_target_i && !one_line_q
    |-> s2_hit_i && (s2_hit_way_i == tp_mt_result_pos_i[WayW-1:0]))
  else $error("tsd_l1_maint_chk: a walk pass handed on a line outside its own way");

  // A walk on an L1 with no core traffic finishes a position or a CBO within the limit
  a_walk_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stall_q == StallW'(StallLimit - 1)) |=> (stall_q != StallW'(StallLimit)))
  else $error("tsd_l1_maint_chk: walk made no progress in %0d cycles on an idle L1", StallLimit);

  a_done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mt_regs_done_o |-> busy_q && (flight_q == '0) && (open_q == '0) ##1 !busy_q)
  else $error("tsd_l1_maint_chk: done with passes or CBOs outstanding");

endmodule
