// MSHR waiter order

module tsd_mshr_waiters
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned LapseLimit = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Free MSHR and the outcomes of S2
    input logic          mf_wt_ready_i,
    input tp_cp_result_t tp_cp_result_s2_i,
    input tp_sb_result_t tp_sb_result_s2_i,
    input logic          tp_wt_held_off_s2_i,

    // Current results of the maintenance walk
    input logic mt_wt_result_valid_i,
    input logic mt_wt_result_refused_i,
    input logic mt_wt_result_finished_i,

    // Allocation rights
    output logic                  wt_alloc_open_o,
    output logic [QueueSlots-1:0] wt_cp_grant_o,
    output logic [ SbEntries-1:0] wt_sb_grant_o,
    output logic                  wt_mt_grant_o
);

  localparam int unsigned WalkSlot = QueueSlots + SbEntries;
  localparam int unsigned Waiters = WalkSlot + 1;
  localparam int unsigned LapseW = $clog2(LapseLimit);
  localparam int unsigned SlotW = $clog2(Waiters);

  logic [Waiters-1:0]              waiting_q;
  logic [Waiters-1:0]              waiting_d;
  logic [Waiters-1:0]              passed_q;
  logic [Waiters-1:0]              passed_d;
  logic [Waiters-1:0]              passed_base;
  logic [Waiters-1:0]              eligible_base;
  logic [Waiters-1:0]              eligible_join;
  logic [Waiters-1:0]              eligible_back;
  logic [Waiters-1:0]              eligible_gone;
  logic [Waiters-1:0]              eligible_stay;
  logic [Waiters-1:0]              eligible_held;
  logic [Waiters-1:0][Waiters-1:0] older_q;
  logic [Waiters-1:0][Waiters-1:0] older_d;
  logic [Waiters-1:0]              oldest_q;
  logic [Waiters-1:0]              oldest_d;
  logic [Waiters-1:0]              oldest_join;
  logic [Waiters-1:0]              oldest_back;
  logic [Waiters-1:0]              oldest_gone;
  logic [Waiters-1:0]              oldest_stay;
  logic [Waiters-1:0]              oldest_held;
  logic [ LapseW-1:0]              lapse_q;
  logic [ LapseW-1:0]              lapse_d;
  logic                            lapse_end;
  logic                            result_valid;
  logic                            result_refused;
  logic                            result_kept;
  logic                            result_join;
  logic                            result_back;
  logic                            result_gone;
  logic                            result_held;
  logic [Waiters-1:0]              result_slot;

  // Name the slot of the pass leaving S2
  always_comb begin
    result_slot    = '0;
    result_valid   = 1'b0;
    result_refused = 1'b0;
    result_kept    = 1'b0;
    // A waiter keeps its place through every other replay until it merges, allocates or
    // finishes, so that a replay on its way back does not send it to the back of the order
    if (tp_cp_result_s2_i.valid) begin
      result_valid = 1'b1;
      result_refused = (tp_cp_result_s2_i.outcome == OUT_REPLAY)
                    && (tp_cp_result_s2_i.wait_on == WAIT_MSHR_FREE);
      result_kept = (tp_cp_result_s2_i.outcome == OUT_REPLAY) && !result_refused;
      result_slot[SlotW'({tp_cp_result_s2_i.thread, tp_cp_result_s2_i.idx})] = 1'b1;
    end else if (tp_sb_result_s2_i.valid) begin
      result_valid = 1'b1;
      result_refused = (tp_sb_result_s2_i.outcome == OUT_REPLAY)
                    && (tp_sb_result_s2_i.wait_on == WAIT_MSHR_FREE);
      result_kept = (tp_sb_result_s2_i.outcome == OUT_REPLAY) && !result_refused;
      result_slot[SlotW'(QueueSlots)+SlotW'(tp_sb_result_s2_i.idx)] = 1'b1;
    end else if (mt_wt_result_valid_i) begin
      // The walk keeps its place while its position replays for its line, and leaves once the
      // position is done, so that a line in transition does not send it to the back
      result_valid = 1'b1;
      result_refused = mt_wt_result_refused_i;
      result_kept = !mt_wt_result_refused_i && !mt_wt_result_finished_i;
      result_slot[WalkSlot] = 1'b1;
    end
  end

  assign result_join = result_valid && result_refused && !(|(result_slot & waiting_q));
  assign result_back = result_valid && result_refused && (|(result_slot & waiting_q));
  assign result_gone = result_valid && !result_refused && !result_kept;

  // Pass over a waiter at once when its pass is held off a line that others claim, since it
  // cannot allocate before they do
  assign result_held = tp_wt_held_off_s2_i && (tp_cp_result_s2_i.valid || tp_sb_result_s2_i.valid);

  // Pass over the oldest waiter when it has not come back while an MSHR stayed free, so that a
  // waiter held behind an older request of its own thread cannot stop every allocation. It
  // keeps its place and is served first again once its pass comes back. A walk pass that
  // replays for its line does not count as coming back.
  assign lapse_end = (lapse_q == LapseW'(LapseLimit - 1));

  always_comb begin
    lapse_d = lapse_q + LapseW'(1);
    if (!mf_wt_ready_i || !(|waiting_q) || lapse_end
        || (result_valid && !result_kept && |(result_slot & oldest_q))) begin
      lapse_d = '0;
    end
  end

  assign passed_base   = lapse_end ? (passed_q | oldest_q) : passed_q;
  assign eligible_base = waiting_q & ~passed_base;

  // Write the row of a named slot that does not wait, and clear the column of every slot that
  // did not wait. The late S2 outcome then reaches no matrix flop, because a row or column of a
  // slot outside the order is never read before the slot joins and its row is written again.
  always_comb begin
    for (int unsigned i = 0; i < Waiters; i++) begin
      older_d[i] = (result_slot[i] && !waiting_q[i]) ? waiting_q : (older_q[i] & waiting_q);
    end
  end

  // Add a refused pass behind every waiter, remove a pass that went ahead. When every waiter
  // has been passed over, the order starts again from the oldest. The passed flags of each
  // waiting set the outcome can leave are worked out first and picked at the end, as for the
  // oldest waiter below.
  function automatic logic [Waiters-1:0] passed_of(input logic [Waiters-1:0] waiting,
                                                   input logic [Waiters-1:0] passed);
    logic [Waiters-1:0] kept;
    kept = passed & waiting;
    return ((waiting & ~kept) == '0) ? '0 : kept;
  endfunction

  always_comb begin
    logic [Waiters-1:0] passed_left;
    logic [Waiters-1:0] waiting_join;
    logic [Waiters-1:0] waiting_gone;
    passed_left  = (result_valid && !result_kept) ? (passed_base & ~result_slot) : passed_base;
    if (result_held) begin
      passed_left = passed_base | (result_slot & waiting_q);
    end
    waiting_join = waiting_q | result_slot;
    waiting_gone = waiting_q & ~result_slot;
    if (result_join) begin
      waiting_d = waiting_join;
      passed_d  = passed_of(waiting_join, passed_left);
    end else if (result_gone) begin
      waiting_d = waiting_gone;
      passed_d  = passed_of(waiting_gone, passed_left);
    end else begin
      waiting_d = waiting_q;
      passed_d  = passed_of(waiting_q, passed_left);
    end
  end

  // Find the oldest waiter for the next cycle. Each order the S2 outcome can leave is worked
  // out from the registered matrix and picked at the end, because the outcome comes late.
  function automatic logic [Waiters-1:0] oldest_of(input logic [Waiters-1:0] eligible);
    logic [Waiters-1:0] oldest;
    for (int unsigned i = 0; i < Waiters; i++) begin
      oldest[i] = eligible[i] && !(|(older_q[i] & eligible));
    end
    return oldest;
  endfunction

  always_comb begin
    eligible_stay = (eligible_base != '0) ? eligible_base : waiting_q;
    eligible_held = eligible_base & ~result_slot;
    if (eligible_held == '0) begin
      eligible_held = waiting_q;
    end
    eligible_join = eligible_base;
    eligible_back = eligible_base | result_slot;
    eligible_gone = eligible_base & ~result_slot;
    if (eligible_gone == '0) begin
      eligible_gone = waiting_q & ~result_slot;
    end
    oldest_stay = oldest_of(eligible_stay);
    oldest_held = oldest_of(eligible_held);
    oldest_back = oldest_of(eligible_back);
    oldest_gone = oldest_of(eligible_gone);
    oldest_join = (eligible_join != '0) ? oldest_of(eligible_join) : result_slot;
    if (result_join) begin
      oldest_d = oldest_join;
    end else if (result_back) begin
      oldest_d = oldest_back;
    end else if (result_gone) begin
      oldest_d = oldest_gone;
    end else if (result_held) begin
      oldest_d = oldest_held;
    end else begin
      oldest_d = oldest_stay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      passed_q  <= '0;
      older_q   <= '0;
      oldest_q  <= '0;
      lapse_q   <= '0;
    end else begin
      waiting_q <= waiting_d;
      passed_q  <= passed_d;
      older_q   <= older_d;
      oldest_q  <= oldest_d;
      lapse_q   <= lapse_d;
    end
  end

  // Let the oldest waiter, or anyone when none waits, take the next free MSHR
  assign wt_alloc_open_o = !(|waiting_q);
  assign wt_cp_grant_o   = oldest_q[QueueSlots-1:0];
  assign wt_sb_grant_o   = oldest_q[WalkSlot-1:QueueSlots];
  assign wt_mt_grant_o   = oldest_q[WalkSlot];

endmodule
