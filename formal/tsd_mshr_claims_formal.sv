// Install claim and MSHR waiter formal harness

module tsd_mshr_claims_formal
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned ActiveQueue = 5,
    parameter int unsigned ActiveSb    = 1,
    parameter int unsigned MshrsUsed   = 2,
    parameter int unsigned ClaimLimit  = 6,
    parameter int unsigned LapseLimit  = 4,
    parameter int unsigned StayGap     = 0,
    parameter int unsigned ExtraWaits  = 0,
    parameter bit          HolderReturns = 1'b0,
    parameter bit          CheckInstalls = 1'b1,
    parameter bit          CheckClaims   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2 and the outcome the pipeline would give without a claim
    input logic                  pass_valid_i,
    input logic [           4:0] pass_pick_i,
    input logic                  pass_line_i,
    input logic [           1:0] pass_choice_i,
    input logic                  pass_cbo_i,
    input logic [QueueSlots-1:0] blocked_i,
    input logic [     MshrW-1:0] alloc_idx_i,
    input logic                  ready_i,

    // MSHR file events
    input logic             install_valid_i,
    input logic [MshrW-1:0] install_idx_i,
    input logic             install_stay_i,
    input logic             serve_valid_i,
    input logic [MshrW-1:0] serve_idx_i,

    // Request watched over its whole life
    input logic [4:0] watch_i
);

  localparam int unsigned Slots = QueueSlots + SbEntries;
  localparam int unsigned Waiters = Slots + 1;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Active = ActiveQueue + ActiveSb;
  localparam int unsigned InstallsPerMshr = 2;
  localparam int unsigned InstallWaits = InstallsPerMshr * Active;
  localparam int unsigned HolderWaits = InstallsPerMshr * MshrTargets;
  localparam int unsigned GroupWaits = (Active + MshrTargets - 1) / MshrTargets;
  localparam int unsigned CountW = 5;

  localparam logic [1:0] ChoiceOther = 2'd1;
  localparam logic [1:0] ChoiceDone = 2'd2;

  logic                                first_q = 1'b1;
  logic                                check;

  // Requests and MSHRs of the environment
  logic [    Slots-1:0]                busy_q;
  logic [    Slots-1:0]                slot_line_q;
  logic [    Mshrs-1:0]                live_q;
  logic [    Mshrs-1:0]                mline_q;
  logic [    Mshrs-1:0]                closed_q;
  logic [    Mshrs-1:0]                cbo_q;
  logic [    Mshrs-1:0]                stayed_q;
  logic [    Mshrs-1:0][         2:0]  targets_q;
  logic [    Mshrs-1:0][         4:0]  since_q;

  // Pass in S2 and its outcome
  logic [    SlotW-1:0]              slot;
  logic                                line;
  logic                                is_sb;
  logic                                blocked;
  logic                                mshr_hit;
  logic [    MshrW-1:0]                hit_idx;
  logic                                merge_ok;
  logic                                mshr_free;
  logic                                granted;
  logic                                alloc_ok;
  logic                                claimed;
  logic                                held_off;
  logic                                do_alloc;
  logic                                do_merge;
  pass_out_e                           outcome;
  wait_e                               wait_on;
  logic [    MshrW-1:0]                s2_mshr_idx;
  tp_pass_t                            s2_pass;
  tp_cp_result_t                       cp_result;
  tp_sb_result_t                       sb_result;
  l1_install_t                         install;

  // Units under proof
  logic                                wt_alloc_open;
  logic [QueueSlots-1:0]               wt_cp_grant;
  logic [ SbEntries-1:0]               wt_sb_grant;

  // Watched request
  logic [    Slots-1:0]                holder_any;
  logic                                watch_result;
  logic                                watch_done;
  logic                                watch_holds;
  logic                                watch_new_wait;
  logic                                held_seen_q;
  logic                                wait_q;
  logic [    MshrW-1:0]                wait_idx_q;
  logic [   CountW-1:0]                before_q;
  logic [   CountW-1:0]                holder_waits_q;
  logic [   CountW-1:0]                joins_q;
  logic [   CountW-1:0]                overtaken_q;
  logic                                lost_q;
  logic [   CountW-1:0]                allocs_q;
  logic [   CountW-1:0]                departs_q;

  function automatic int unsigned slot_of(input int unsigned active);
    return (active < ActiveQueue) ? active : QueueSlots + active - ActiveQueue;
  endfunction

  // Start from reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  assign check = rst_ni;

  // Name the slot of the pass among the active ones. A request keeps its line until its pass
  // is done (assumption A1).
  always_comb begin
    assume (pass_pick_i < 5'(Active));
    is_sb = pass_pick_i >= 5'(ActiveQueue);
    slot  = is_sb ? SlotW'(QueueSlots) + SlotW'(pass_pick_i - 5'(ActiveQueue))
                  : SlotW'(pass_pick_i);
    line  = busy_q[slot] ? slot_line_q[slot] : pass_line_i;
  end

  // Find the live MSHR of the line and a free one. A line has at most one, because a pass that
  // finds one never allocates (A2).
  always_comb begin
    mshr_hit  = 1'b0;
    hit_idx   = '0;
    mshr_free = 1'b0;
    for (int unsigned m = 0; m < MshrsUsed; m++) begin
      if (live_q[m] && (mline_q[m] == line)) begin
        mshr_hit = 1'b1;
        hit_idx  = MshrW'(m);
      end
      if (!live_q[m]) begin
        mshr_free = 1'b1;
      end
    end
    merge_ok = !closed_q[hit_idx] && (targets_q[hit_idx] < 3'(MshrTargets));
    granted  = is_sb ? wt_sb_grant[slot - SlotW'(QueueSlots)] : wt_cp_grant[slot];
    alloc_ok = mshr_free && ready_i && (wt_alloc_open || granted);
    blocked  = !is_sb && blocked_i[slot];
  end

  // Decide the outcome as the pipeline does, with the claim override last. A pass merges only
  // into an MSHR that is not a CBO's, has not started to serve and has a free target (A3), and
  // allocates only a free MSHR that the waiter order lets it take (A4). Every other result, a
  // hold behind an older request and a finish can come at any time.
  always_comb begin
    outcome     = OUT_REPLAY;
    wait_on     = WAIT_NONE;
    do_alloc    = 1'b0;
    do_merge    = 1'b0;
    held_off    = 1'b0;
    s2_mshr_idx = mshr_hit ? hit_idx : alloc_idx_i;
    if (blocked || (pass_choice_i == ChoiceOther)) begin
      wait_on = WAIT_NONE;
    end else if (pass_choice_i == ChoiceDone) begin
      outcome = OUT_DONE;
    end else if (mshr_hit) begin
      if (merge_ok && !pass_cbo_i) begin
        outcome  = OUT_TARGET;
        do_merge = 1'b1;
      end else begin
        wait_on = WAIT_INSTALL;
      end
    end else if (alloc_ok) begin
      outcome  = OUT_TARGET;
      do_alloc = 1'b1;
    end else begin
      wait_on = WAIT_MSHR_FREE;
    end
    if (claimed && (do_alloc || do_merge || (wait_on == WAIT_MSHR_FREE))) begin
      held_off = 1'b1;
      outcome  = OUT_REPLAY;
      wait_on  = WAIT_LINE;
      do_alloc = 1'b0;
      do_merge = 1'b0;
    end
    if (!pass_valid_i) begin
      held_off = 1'b0;
      outcome  = OUT_REPLAY;
      wait_on  = WAIT_NONE;
      do_alloc = 1'b0;
      do_merge = 1'b0;
    end
  end

  always_comb begin
    assume (pass_choice_i <= ChoiceDone);
    if (do_alloc) begin
      assume (alloc_idx_i < MshrW'(MshrsUsed) && !live_q[alloc_idx_i]);
    end
  end

  always_comb begin
    s2_pass       = '0;
    s2_pass.valid = pass_valid_i;
    s2_pass.kind  = is_sb ? PASS_DRAIN : PASS_LOAD;
    s2_pass.sbidx = SbW'(slot - SlotW'(QueueSlots));
    s2_pass.thread = ThreadW'(slot >> QueueW);
    s2_pass.qidx  = QueueW'(slot);
    cp_result         = '0;
    cp_result.valid   = pass_valid_i && !is_sb;
    cp_result.thread  = ThreadW'(slot >> QueueW);
    cp_result.idx     = QueueW'(slot);
    cp_result.outcome = outcome;
    cp_result.wait_on = wait_on;
    sb_result         = '0;
    sb_result.valid   = pass_valid_i && is_sb;
    sb_result.idx     = SbW'(slot - SlotW'(QueueSlots));
    sb_result.outcome = outcome;
    sb_result.wait_on = wait_on;
  end

  // Install an MSHR only once it serves, and let it stay once for an upgrade, at least StayGap
  // cycles before its second install (A5)
  always_comb begin
    install       = '0;
    install.valid = install_valid_i;
    install.idx   = install_idx_i;
    install.line  = LineAddrW'(mline_q[install_idx_i]);
    if (install_valid_i) begin
      assume (install_idx_i < MshrW'(MshrsUsed) && live_q[install_idx_i] && closed_q[install_idx_i]);
      assume (!install_stay_i || !(cbo_q[install_idx_i] || stayed_q[install_idx_i]));
      assume (!stayed_q[install_idx_i] || (since_q[install_idx_i] >= 5'(StayGap)));
    end
    if (serve_valid_i) begin
      assume (serve_idx_i < MshrW'(MshrsUsed));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      slot_line_q <= '0;
      live_q      <= '0;
      mline_q     <= '0;
      closed_q    <= '0;
      cbo_q       <= '0;
      stayed_q    <= '0;
      targets_q   <= '0;
      since_q     <= '0;
    end else begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (since_q[m] != '1) begin
          since_q[m] <= since_q[m] + 5'd1;
        end
      end
      if (pass_valid_i) begin
        busy_q[slot]      <= outcome == OUT_REPLAY;
        slot_line_q[slot] <= line;
      end
      if (do_merge) begin
        targets_q[hit_idx] <= targets_q[hit_idx] + 3'd1;
      end
      if (serve_valid_i && live_q[serve_idx_i]) begin
        closed_q[serve_idx_i] <= 1'b1;
      end
      if (install_valid_i) begin
        live_q[install_idx_i]   <= install_stay_i;
        stayed_q[install_idx_i] <= 1'b1;
        since_q[install_idx_i]  <= '0;
      end
      if (do_alloc) begin
        live_q[alloc_idx_i]    <= 1'b1;
        mline_q[alloc_idx_i]   <= line;
        closed_q[alloc_idx_i]  <= pass_cbo_i;
        cbo_q[alloc_idx_i]     <= pass_cbo_i;
        stayed_q[alloc_idx_i]  <= 1'b0;
        targets_q[alloc_idx_i] <= 3'd1;
      end
    end
  end

  tsd_mshr_claims #(
      .ClaimLimit(ClaimLimit)
  ) u_claims (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s2_pass_i        (s2_pass),
      .s2_line_i        (LineAddrW'(line)),
      .s2_mshr_idx_i    (s2_mshr_idx),
      .tp_cp_result_s2_i(cp_result),
      .tp_sb_result_s2_i(sb_result),
      .s2_alloc_new_i   (do_alloc),
      .cp_cl_blocked_i  (blocked_i),
      .mf_cl_install_i  (install),
      .cl_tp_block_s2_o (claimed),
      .cl_cp_wake_o     (),
      .cl_sb_wake_o     ()
  );

  tsd_mshr_waiters #(
      .LapseLimit(LapseLimit)
  ) u_waiters (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .mf_wt_ready_i          (mshr_free && ready_i),
      .tp_cp_result_s2_i      (cp_result),
      .tp_sb_result_s2_i      (sb_result),
      .tp_wt_held_off_s2_i    (held_off),
      .mt_wt_result_valid_i   (1'b0),
      .mt_wt_result_refused_i (1'b0),
      .mt_wt_result_finished_i(1'b0),
      .wt_alloc_open_o        (wt_alloc_open),
      .wt_cp_grant_o          (wt_cp_grant),
      .wt_sb_grant_o          (wt_sb_grant),
      .wt_mt_grant_o          ()
  );

  // Watch one active slot for the whole run
  logic [4:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    assume (first_q || (watch_i == watch_q));
    assume ((watch_i < 5'(ActiveQueue))
            || ((watch_i >= 5'(QueueSlots)) && (watch_i < 5'(QueueSlots + ActiveSb))));
  end

  always_comb begin
    holder_any = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      holder_any = holder_any | u_claims.holder_q[m];
    end
  end

  // Bring every holder back within its claim, with a result that needs the line (H1). No unit
  // guarantees this, so only the tasks that name it take it.
  always_comb begin
    if (HolderReturns) begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        assume ((u_claims.holder_q[m] == '0) || (u_claims.timer_q[m] > 1));
      end
      assume ((blocked_i & (holder_any[QueueSlots-1:0] | u_claims.kept_q[QueueSlots-1:0])) == '0);
      if (pass_valid_i && (holder_any[slot] || u_claims.kept_q[slot])) begin
        assume (pass_choice_i != ChoiceOther);
      end
    end
  end

  assign watch_result   = pass_valid_i && (5'(slot) == watch_q);
  assign watch_done     = watch_result && (outcome != OUT_REPLAY);
  assign watch_holds    = holder_any[watch_q] || u_claims.kept_q[watch_q];
  assign watch_new_wait = watch_result && (wait_on == WAIT_INSTALL)
                       && !(wait_q && (wait_idx_q == s2_mshr_idx));

  // Count the install waits and MSHR waits of the watched request as the bound monitor does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_seen_q    <= 1'b0;
      wait_q         <= 1'b0;
      wait_idx_q     <= '0;
      before_q       <= '0;
      holder_waits_q <= '0;
      joins_q        <= '0;
      overtaken_q    <= '0;
    end else begin
      if (watch_done) begin
        held_seen_q    <= 1'b0;
        wait_q         <= 1'b0;
        before_q       <= '0;
        holder_waits_q <= '0;
        joins_q        <= '0;
      end else begin
        if (watch_holds) begin
          held_seen_q <= 1'b1;
        end
        if (watch_new_wait) begin
          if (held_seen_q || watch_holds) begin
            holder_waits_q <= holder_waits_q + 1'b1;
          end else begin
            before_q <= before_q + 1'b1;
          end
        end
        if (watch_result && (wait_on == WAIT_INSTALL)) begin
          wait_q     <= !(install_valid_i && (install_idx_i == s2_mshr_idx));
          wait_idx_q <= s2_mshr_idx;
        end else if (install_valid_i && (install_idx_i == wait_idx_q)) begin
          wait_q <= 1'b0;
        end
        if (watch_result && (wait_on == WAIT_MSHR_FREE) && !u_waiters.waiting_q[watch_q]) begin
          joins_q <= joins_q + 1'b1;
        end
      end
      if (!u_waiters.waiting_d[watch_q]) begin
        overtaken_q <= '0;
      end else if (u_waiters.waiting_q[watch_q] && do_alloc && !u_waiters.passed_q[watch_q]
                   && !watch_result) begin
        overtaken_q <= overtaken_q + 1'b1;
      end
    end
  end

  // Follow the line of the watched request: its older members, the holders and the live MSHR
  logic             watch_line;
  logic             watch_busy;
  logic             watch_member;
  logic             before_phase;
  logic             kept_phase;
  logic [Slots-1:0] on_line;
  logic [Slots-1:0] older_on_line;
  logic [Slots-1:0] holders_on_line;
  logic [Slots-1:0] others_on_line;
  logic             live_on_line;
  logic [MshrW-1:0] live_idx;
  logic [      1:0] countable;
  logic [Slots-1:0] line_members;

  always_comb begin
    watch_line   = slot_line_q[watch_q];
    watch_busy   = busy_q[watch_q];
    watch_member = u_claims.member_q[watch_q];
    for (int unsigned i = 0; i < Slots; i++) begin
      on_line[i] = busy_q[i] && (slot_line_q[i] == watch_line);
    end
    older_on_line = u_claims.member_q & u_claims.older_q[watch_q] & on_line;
    for (int unsigned i = 0; i < Slots; i++) begin
      line_members[i] = busy_q[i] && (slot_line_q[i] == line);
    end
    holders_on_line = u_claims.kept_q;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (u_claims.kept_line_q[i] != LineAddrW'(watch_line)) begin
        holders_on_line[i] = 1'b0;
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (u_claims.line_q[m] == LineAddrW'(watch_line)) begin
        holders_on_line = holders_on_line | u_claims.holder_q[m];
      end
    end
    others_on_line = holders_on_line;
    others_on_line[watch_q] = 1'b0;
    live_on_line = 1'b0;
    live_idx     = '0;
    for (int unsigned m = 0; m < MshrsUsed; m++) begin
      if (live_q[m] && (mline_q[m] == watch_line)) begin
        live_on_line = 1'b1;
        live_idx     = MshrW'(m);
      end
    end
    countable = '0;
    if (live_on_line) begin
      countable = stayed_q[live_idx] ? 2'd1 : 2'd2;
      if (wait_q && (wait_idx_q == live_idx)) begin
        countable = countable - 2'd1;
      end
    end
    before_phase = watch_member && !held_seen_q && !watch_holds && !lost_q;
    kept_phase   = u_claims.kept_q[watch_q] && !lost_q;
  end

  // Count the allocations on the line and the departures of older requests while the watched
  // request waits for its claim, and stop counting a request that let its claim go
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q    <= 1'b0;
      allocs_q  <= '0;
      departs_q <= '0;
    end else begin
      if (watch_done) begin
        lost_q <= 1'b0;
      end else if (u_claims.claim_lost[watch_q]) begin
        lost_q <= 1'b1;
      end
      if (!watch_member) begin
        allocs_q  <= '0;
        departs_q <= '0;
        if (u_claims.joining[watch_q]) begin
          departs_q <= CountW'($countones(u_claims.member_q & line_members & ~u_claims.member_d));
        end
      end else begin
        if (do_alloc && (line == watch_line) && (allocs_q != '1)) begin
          allocs_q <= allocs_q + 1'b1;
        end
        departs_q <= departs_q + CountW'($countones(older_on_line & ~u_claims.member_d));
      end
    end
  end

  // Keep the invariants of the install count. Before its claim, every allocation on the line is
  // paid for by an older request that left the order, and each allocation installs at most
  // twice. As a kept holder, no new holder joins the line, so only the other holders allocate.
  always_comb begin
    if (check && CheckInstalls) begin
      a_member_busy : assert ((u_claims.member_q & ~busy_q) == '0);
      a_holder_member : assert (((holder_any | u_claims.kept_q) & ~u_claims.member_q) == '0);
      for (int unsigned i = 0; i < Slots; i++) begin
        if (busy_q[i]) begin
          assert (u_claims.kept_line_q[i] == LineAddrW'(slot_line_q[i]));
        end
        for (int unsigned m = 0; m < Mshrs; m++) begin
          if (u_claims.holder_q[m][i]) begin
            assert (u_claims.line_q[m] == LineAddrW'(slot_line_q[i]));
          end
        end
      end
      for (int unsigned m = 0; m < MshrsUsed; m++) begin
        for (int unsigned n = m + 1; n < MshrsUsed; n++) begin
          if (live_q[m] && live_q[n]) begin
            assert (mline_q[m] != mline_q[n]);
          end
        end
      end
      a_live_used : assert (live_q[Mshrs-1:MshrsUsed] == '0);
      if (wait_q) begin
        a_wait_live : assert ((wait_idx_q < MshrW'(MshrsUsed)) && live_q[wait_idx_q]
                              && (mline_q[wait_idx_q] == watch_line) && watch_busy);
      end
      for (int unsigned l = 0; l < 2; l++) begin
        logic [Slots-1:0] fit;
        fit = '0;
        for (int unsigned i = 0; i < Slots; i++) begin
          if (u_claims.kept_q[i] && (u_claims.kept_line_q[i] == LineAddrW'(l))) begin
            fit[i] = 1'b1;
          end
        end
        for (int unsigned m = 0; m < Mshrs; m++) begin
          if (u_claims.line_q[m] == LineAddrW'(l)) begin
            fit = fit | u_claims.holder_q[m];
          end
        end
        assert ($countones(fit) <= MshrTargets);
      end
      a_held_now : assert (!held_seen_q || watch_holds || lost_q || !watch_busy);
      a_watch_idle : assert (watch_busy || (!held_seen_q && !lost_q && !wait_q && (before_q == '0)
                                            && (holder_waits_q == '0)));
      a_lost_held : assert (!lost_q || held_seen_q);
      a_holder_idle : assert (held_seen_q || (holder_waits_q == '0));
      a_before_idle : assert (watch_member || held_seen_q || lost_q || (before_q == '0));
      if (before_phase) begin
        a_before_count : assert (int'(before_q) + int'(countable)
                                 <= InstallsPerMshr * (1 + int'(allocs_q)));
        a_before_paid : assert (allocs_q <= departs_q);
        a_before_older : assert (int'(departs_q) + $countones(older_on_line) <= Active - 1);
        a_before_credit : assert ((holders_on_line != '0) || live_on_line || (departs_q > allocs_q));
        a_before_holders : assert ((holders_on_line & ~older_on_line) == '0);
      end
      if (watch_holds && !lost_q) begin
        if (!u_claims.kept_q[watch_q]) begin
          a_claim_unreturned : assert (holder_waits_q == '0);
        end
      end
      if (kept_phase) begin
        a_kept_count : assert (int'(holder_waits_q) + int'(countable)
                               + InstallsPerMshr * $countones(others_on_line) <= HolderWaits);
      end
    end
  end

  // Hold the watched request to its install and MSHR waits
  always_comb begin
    if (check && CheckInstalls) begin
      a_install_before : assert (before_q <= CountW'(InstallWaits + ExtraWaits));
      a_install_holder : assert (lost_q || (holder_waits_q <= CountW'(HolderWaits)));
    end
    if (check) begin
      a_mshr_joins : assert (joins_q <= CountW'(1));
      a_overtaken : assert (overtaken_q <= CountW'(Active - 1));
    end
  end

  // Keep the waiter order total among the waiters, and its oldest the oldest eligible one
  logic [Waiters-1:0] active_waiters;
  logic [Waiters-1:0] eligible;
  logic [Waiters-1:0] oldest_expected;

  always_comb begin
    active_waiters = '0;
    for (int unsigned i = 0; i < ActiveQueue; i++) begin
      active_waiters[i] = 1'b1;
    end
    for (int unsigned i = 0; i < ActiveSb; i++) begin
      active_waiters[QueueSlots+i] = 1'b1;
    end
    eligible = u_waiters.waiting_q & ~u_waiters.passed_q;
    for (int unsigned i = 0; i < Waiters; i++) begin
      oldest_expected[i] = eligible[i] && !(|(u_waiters.older_q[i] & eligible));
    end
  end

  always_comb begin
    if (check) begin
      a_waiters_active : assert ((u_waiters.waiting_q & ~active_waiters) == '0);
      a_passed_waits : assert ((u_waiters.passed_q & ~u_waiters.waiting_q) == '0);
      a_oldest : assert (u_waiters.oldest_q == oldest_expected);
      a_eligible : assert ((u_waiters.waiting_q == '0) || (eligible != '0));
      for (int unsigned i = 0; i < Waiters; i++) begin
        if (u_waiters.waiting_q[i]) begin
          assert (!u_waiters.older_q[i][i]);
          for (int unsigned j = 0; j < Waiters; j++) begin
            if (u_waiters.waiting_q[j] && (i != j)) begin
              assert (u_waiters.older_q[i][j] != u_waiters.older_q[j][i]);
            end
          end
        end
      end
      a_joins_waiting : assert (joins_q == CountW'(u_waiters.waiting_q[watch_q]));
      if (u_waiters.waiting_q[watch_q]) begin
        a_overtaken_ahead : assert (int'(overtaken_q)
            + $countones(u_waiters.waiting_q & u_waiters.older_q[watch_q]) <= Active - 1);
      end else begin
        a_overtaken_idle : assert (overtaken_q == '0);
      end
    end
  end

  // Keep the install order total among its members, give no member a new elder, and keep the
  // holders of a line within one MSHR
  logic [Slots-1:0] active_slots;

  assign active_slots = active_waiters[Slots-1:0];

  always_comb begin
    if (check && CheckClaims) begin
      a_members_active : assert ((u_claims.member_q & ~active_slots) == '0);
      a_holders_active : assert (((holder_any | u_claims.kept_q) & ~active_slots) == '0);
      a_kept_apart : assert ((u_claims.kept_q & holder_any) == '0);
      for (int unsigned a = 0; a < Active; a++) begin
        if (u_claims.member_q[slot_of(a)]) begin
          assert (!u_claims.older_q[slot_of(a)][slot_of(a)]);
          assert ((u_claims.older_d[slot_of(a)] & ~u_claims.older_q[slot_of(a)]) == '0);
          for (int unsigned b = 0; b < Active; b++) begin
            if (u_claims.member_q[slot_of(b)] && (a != b)) begin
              assert (u_claims.older_q[slot_of(a)][slot_of(b)]
                      != u_claims.older_q[slot_of(b)][slot_of(a)]);
              for (int unsigned c = 0; c < Active; c++) begin
                if (u_claims.member_q[slot_of(c)] && u_claims.older_q[slot_of(a)][slot_of(b)]
                    && u_claims.older_q[slot_of(b)][slot_of(c)]) begin
                  assert (u_claims.older_q[slot_of(a)][slot_of(c)]);
                end
              end
            end
          end
        end
      end
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (m >= MshrsUsed) begin
          assert (u_claims.holder_q[m] == '0);
        end else begin
          assert ($countones(u_claims.holder_q[m]) <= MshrTargets);
          assert ((u_claims.holder_q[m] == '0) || (u_claims.timer_q[m] != '0));
        end
      end
    end
  end

  // Reach the counts that the bound allows
  always_comb begin
    if (check) begin
      c_install_before : cover (before_q == CountW'(GroupWaits + 1) && watch_holds);
      c_install_holder : cover (holder_waits_q != '0);
      c_overtaken : cover ((joins_q == CountW'(1)) && (overtaken_q > CountW'(1)));
    end
  end

endmodule
