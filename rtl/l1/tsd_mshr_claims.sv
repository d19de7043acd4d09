// Install claims of MSHR waiters

module tsd_mshr_claims
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned ClaimLimit = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2 and its outcome; only the slot of the pass is read
    /* verilator lint_off UNUSEDSIGNAL */
    input tp_pass_t             s2_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LineAddrW-1:0] s2_line_i,
    input logic [    MshrW-1:0] s2_mshr_idx_i,
    input tp_cp_result_t        tp_cp_result_s2_i,
    input tp_sb_result_t        tp_sb_result_s2_i,
    input logic                 s2_alloc_new_i,

    // Queue slots held behind an older request of their thread
    input logic [QueueSlots-1:0] cp_cl_blocked_i,

    // Install of an MSHR's line
    input l1_install_t mf_cl_install_i,

    // Another pass claims the line of the pass in S2
    output logic cl_tp_block_s2_o,

    // Kept holders whose line has just been given an MSHR, and passes held off a line
    output logic [QueueSlots-1:0] cl_cp_wake_o,
    output logic [ SbEntries-1:0] cl_sb_wake_o
);

  localparam int unsigned Slots = QueueSlots + SbEntries;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned ClaimW = $clog2(ClaimLimit + 1);
  localparam logic [SlotW:0] Targets = (SlotW + 1)'(MshrTargets);

  logic [    Mshrs-1:0][    Slots-1:0] holder_q;
  logic [    Mshrs-1:0][    Slots-1:0] holder_d;
  logic [    Mshrs-1:0][LineAddrW-1:0] line_q;
  logic [    Mshrs-1:0][   ClaimW-1:0] timer_q;
  logic [    Mshrs-1:0][   ClaimW-1:0] timer_d;
  logic [    Slots-1:0]                pass_slot;
  logic [    Slots-1:0]                result_slot;
  logic                                result_install;
  logic                                result_done;
  logic [    Slots-1:0]                member_q;
  logic [    Slots-1:0]                member_d;
  logic [    Slots-1:0][    Slots-1:0] older_q;
  logic [    Slots-1:0][    Slots-1:0] older_d;
  logic [    Slots-1:0]                joining;
  logic [    Slots-1:0]                install_set;
  logic [    Slots-1:0]                install_first;
  logic [    Slots-1:0]                install_held;
  logic [    Slots-1:0]                install_kept;
  logic [    Slots-1:0]                install_line;
  logic [    Slots-1:0]                kept_q;
  logic [    Slots-1:0]                kept_d;
  logic [    Slots-1:0][LineAddrW-1:0] kept_line_q;
  logic [    Slots-1:0]                kept_on_line;
  logic [    Slots-1:0]                holds_line;
  logic [    Slots-1:0]                holder_any;
  logic [    Slots-1:0]                blocked_slot;
  logic [    Slots-1:0]                wake_q;
  logic                                release_now;
  logic                                result_keep;
  logic [    Slots-1:0]                holder_any_d;
  logic [    Slots-1:0]                claim_lost;

  // Count set slots in four states, so that an unknown slot gives an unknown count as it would in
  // gates, where $countones would return a two-state int that drops it
  function automatic logic [SlotW:0] count_slots(input logic [Slots-1:0] slots);
    count_slots = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      count_slots = count_slots + (SlotW + 1)'(slots[i]);
    end
  endfunction

  // Name the slots of the pass in S2 and of its result
  always_comb begin
    pass_slot = '0;
    if (s2_pass_i.valid && (s2_pass_i.kind == PASS_DRAIN)) begin
      pass_slot[SlotW'(QueueSlots)+SlotW'(s2_pass_i.sbidx)] = 1'b1;
    end else if (s2_pass_i.valid && (s2_pass_i.kind != PASS_MAINT)) begin
      pass_slot[SlotW'({s2_pass_i.thread, s2_pass_i.qidx})] = 1'b1;
    end
  end

  always_comb begin
    result_slot    = '0;
    result_install = 1'b0;
    result_done    = 1'b0;
    result_keep    = 1'b0;
    if (tp_cp_result_s2_i.valid) begin
      result_slot[SlotW'({tp_cp_result_s2_i.thread, tp_cp_result_s2_i.idx})] = 1'b1;
      result_install = (tp_cp_result_s2_i.outcome == OUT_REPLAY)
                    && (tp_cp_result_s2_i.wait_on == WAIT_INSTALL);
      result_keep = (tp_cp_result_s2_i.outcome == OUT_REPLAY)
                 && (tp_cp_result_s2_i.wait_on != WAIT_SB);
      result_done = tp_cp_result_s2_i.outcome != OUT_REPLAY;
    end else if (tp_sb_result_s2_i.valid) begin
      result_slot[SlotW'(QueueSlots)+SlotW'(tp_sb_result_s2_i.idx)] = 1'b1;
      result_install = (tp_sb_result_s2_i.outcome == OUT_REPLAY)
                    && (tp_sb_result_s2_i.wait_on == WAIT_INSTALL);
      result_keep = (tp_sb_result_s2_i.outcome == OUT_REPLAY)
                 && (tp_sb_result_s2_i.wait_on != WAIT_SB);
      result_done = tp_sb_result_s2_i.outcome != OUT_REPLAY;
    end
  end

  // Order the requests by their first wait for an install. A request keeps its age through
  // every replay until it merges, allocates or finishes.
  assign joining = (result_install && !(|(result_slot & member_q))) ? result_slot : '0;

  always_comb begin
    member_d = member_q | joining;
    older_d  = older_q;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (joining[i]) begin
        older_d[i] = member_q;
      end else begin
        older_d[i] = older_q[i] & ~joining;
      end
    end
    if (result_done) begin
      member_d = member_d & ~result_slot;
    end
    member_d = member_d & ~claim_lost;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
      older_q  <= '0;
    end else begin
      member_q <= member_d;
      older_q  <= older_d;
    end
  end

  // Find the slots on the installing line, and those that already hold it by a claim or kept.
  // The holders of the installing MSHR itself count as well, since they keep their claim.
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      install_line[i] = kept_line_q[i] == mf_cl_install_i.line;
      install_kept[i] = kept_q[i] && install_line[i];
      install_held[i] = install_kept[i];
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (holder_q[m][i] && (line_q[m] == mf_cl_install_i.line)) begin
          install_held[i] = 1'b1;
        end
      end
    end
    install_held = install_held & ~(result_done ? result_slot : '0);
  end

  // Pick the oldest waiters of the installing line, so that the line has no more holders than an
  // MSHR takes targets. A line with a kept claim gets no new holder until the kept holders are
  // served, which bounds the MSHRs a kept holder can miss. A request that joins now is the
  // youngest. Every request in the order on the line is a waiter, also one whose pass came back
  // early with another result, because a waiter left out here waits for one more install.
  always_comb begin
    logic [Slots-1:0] others;
    logic             result_set;
    logic             result_ahead;
    logic             room_joined;
    others = member_q & install_line & ~install_held & ~result_slot;
    result_set = ((|(result_slot & member_q & install_line) && !result_done)
                  || (result_install && (s2_mshr_idx_i == mf_cl_install_i.idx)))
              && !(|(result_slot & install_held));
    install_set = result_set ? (others | result_slot) : others;
    result_ahead = result_set && (joining == '0);
    room_joined = count_slots(others | install_held) < Targets;

    // Count the waiters ahead without the slot of the S2 result and add that slot last, because
    // its outcome comes late in the cycle. The holders go into the same count, which saves an
    // adder on the path, since others never holds a holder.
    for (int unsigned i = 0; i < Slots; i++) begin
      logic [SlotW:0] older_count;
      logic           room_older;
      logic           room_older_next;
      logic           room;
      older_count     = count_slots((older_q[i] & others) | install_held);
      room_older      = older_count < Targets;
      room_older_next = older_count < Targets - 1'b1;
      if (joining[i]) begin
        room = room_joined;
      end else if (result_ahead && ((older_q[i] & result_slot) != '0)) begin
        room = room_older_next;
      end else begin
        room = room_older;
      end
      install_first[i] = install_set[i] && (install_kept == '0) && room;
    end
  end

  // Hand the oldest waiters of a line a claim on it when one of its MSHRs installs. A holder
  // leaves this table with its next result, which keeps the claim when it replays (below), and
  // a claim whose holder does not come back ends after ClaimLimit cycles, so that a holder that
  // never returns cannot stop the line for good.
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      holder_d[m] = holder_q[m] & ~result_slot;
      timer_d[m]  = timer_q[m];
      if (holder_q[m] != '0) begin
        timer_d[m] = timer_q[m] - ClaimW'(1);
        if (timer_q[m] == ClaimW'(1)) begin
          holder_d[m] = '0;
        end
      end
      if (mf_cl_install_i.valid && (mf_cl_install_i.idx == MshrW'(m))) begin
        holder_d[m] = install_first;
        if (line_q[m] == mf_cl_install_i.line) begin
          holder_d[m] = holder_d[m] | (holder_q[m] & ~result_slot);
        end
        timer_d[m] = ClaimW'(ClaimLimit);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_q <= '0;
      timer_q  <= '0;
    end else begin
      holder_q <= holder_d;
      timer_q  <= timer_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (mf_cl_install_i.valid && (mf_cl_install_i.idx == MshrW'(m))) begin
          line_q[m] <= mf_cl_install_i.line;
        end
      end
    end
  end

  // Keep the claim of a holder through every replay until it merges, allocates or finishes.
  // Otherwise the passes behind it could take the next MSHR of the line and send it back to the
  // install wait, for example after a snoop of the line in its window. A slot held behind
  // an older request of its thread drops its claim at once, because that request may need the
  // line, and so does a load that waits for the store buffer to drain to the line.
  always_comb begin
    holder_any = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      holder_any = holder_any | holder_q[m];
    end
    blocked_slot = {{SbEntries{1'b0}}, cp_cl_blocked_i};
  end

  always_comb begin
    kept_d = kept_q & ~blocked_slot;
    if (result_keep && (|(result_slot & (holder_any | kept_q) & ~blocked_slot))) begin
      kept_d = kept_d | result_slot;
    end else begin
      kept_d = kept_d & ~result_slot;
    end

    // Give a holder that waits for an install of this cycle the new claim rather than keep its
    // old one, since a slot that held both would stop every other claim on the line
    if (mf_cl_install_i.valid) begin
      kept_d = kept_d & ~install_first;
    end
  end

  // Take a slot out of the install order when it stops holding its line without merging,
  // allocating or finishing. It joins again as the youngest at its next install wait, so that a
  // holder that lets its claim go cannot take the claims of every later install on the line.
  always_comb begin
    holder_any_d = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      holder_any_d = holder_any_d | holder_d[m];
    end
    claim_lost = (holder_any | kept_q) & ~(holder_any_d | kept_d);
    if (result_done) begin
      claim_lost = claim_lost & ~result_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else begin
      kept_q <= kept_d;
    end
  end

  // Note the line of each pass; a slot keeps its line while its request lives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_line_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (pass_slot[i]) begin
          kept_line_q[i] <= s2_line_i;
        end
      end
    end
  end

  // Hold off a pass that holds no claim on the line of a claim
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      kept_on_line[i] = kept_q[i] && (kept_line_q[i] == s2_line_i);
    end
    holds_line = kept_on_line;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (line_q[m] == s2_line_i) begin
        holds_line = holds_line | holder_q[m];
      end
    end
    cl_tp_block_s2_o = (holds_line != '0) && !(|(holds_line & pass_slot));
  end

  // Wake the kept holders of a line that has just been given an MSHR, so that they merge into it
  // rather than wait for a free one. Wake every slot when a holder gives up its claim, because
  // the passes held off a line sleep until then, so that they do not take every pipeline slot
  // from a holder.
  always_comb begin
    release_now = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if ((holder_q[m] & ~holder_d[m]) != '0) begin
        release_now = 1'b1;
      end
    end
    if ((kept_q & ~kept_d) != '0) begin
      release_now = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      wake_q <= (s2_alloc_new_i ? (kept_on_line & ~pass_slot) : '0) | {Slots{release_now}};
    end
  end

  assign cl_cp_wake_o = wake_q[QueueSlots-1:0];
  assign cl_sb_wake_o = wake_q[Slots-1:QueueSlots];

endmodule
