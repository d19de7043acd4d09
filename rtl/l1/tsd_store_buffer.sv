// L1 store buffer

module tsd_store_buffer
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stores from the core port
    input  sb_write_t                                     cp_sb_write_i,
    output logic      [ThreadsPerCore-1:0]                sb_cp_can_alloc_o,
    output logic      [ThreadsPerCore-1:0]                sb_cp_empty_o,
    output logic      [ThreadsPerCore-1:0]                sb_cp_sync_pending_o,
    output logic      [ThreadsPerCore-1:0]                sb_cp_sync_only_o,
    output logic      [           SbW-1:0]                sb_cp_write_idx_o,
    input  logic      [     SbEntries-1:0]                cp_sb_release_i,
    input  logic      [ThreadsPerCore-1:0]                cp_sb_flush_i,
    output logic      [ThreadsPerCore-1:0][SbEntries-1:0] sb_cp_thread_mask_o,
    output logic      [     SbEntries-1:0]                sb_cp_freed_o,
    output logic      [ThreadsPerCore-1:0]                sb_cp_progress_o,

    // Drain passes
    output sb_drain_t               sb_tp_drain_o,
    output logic                    sb_tp_drain_urgent_o,
    input  logic                    tp_sb_issue_i,
    input  logic                    tp_sb_queued_pick_i,
    input  tp_sb_result_t           tp_sb_result_s2_i,
    input  logic                    tp_sb_perform_valid_s3_i,
    input  logic          [SbW-1:0] tp_sb_perform_idx_s3_i,

    // Entries for same-thread forwarding
    output sb_view_t [SbEntries-1:0]                sb_tp_entry_o,
    output logic     [SbEntries-1:0][SbEntries-1:0] sb_tp_older_o,

    // Entries finished as MSHR targets, and replay wakeups. The error flag of a completion is
    // kept by the core port, and each wakeup source leaves one of its free flags at zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input l1_sb_done_t                 mf_sb_done_i,
    input l1_wake_t                    mf_l1_wake_i,
    input l1_wake_t                    wb_l1_wake_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        mf_tp_alloc_ready_i,
    input logic                        wt_sb_alloc_open_i = 1'b1,
    input logic        [SbEntries-1:0] wt_sb_grant_i = '0,
    input logic        [SbEntries-1:0] tp_sb_claim_wake_i = '0,
    input logic                        wb_tp_victim_ready_i
);

  localparam int unsigned CountW = SbW + 1;

  sb_entry_t [     SbEntries-1:0]                entry_q;
  sb_entry_t [     SbEntries-1:0]                entry_d;

  // Row i holds the entries older than entry i
  logic      [     SbEntries-1:0][SbEntries-1:0] older_q;
  logic      [     SbEntries-1:0][SbEntries-1:0] older_d;

  logic      [       ThreadW-1:0]                drain_rr_q;
  logic      [       ThreadW-1:0]                drain_rr_d;
  logic                                          drain_valid_q;
  logic      [           SbW-1:0]                drain_idx_q;
  logic                                          drain_pick_valid;
  logic      [           SbW-1:0]                drain_pick_idx;

  logic      [     SbEntries-1:0]                valid_vec;
  logic      [     SbEntries-1:0]                free_vec;
  logic      [        CountW-1:0]                free_count;
  logic      [        CountW-1:0]                used_count;
  logic      [ThreadsPerCore-1:0]                thread_none;
  logic      [ThreadsPerCore-1:0]                thread_busy;
  logic      [ThreadsPerCore-1:0][SbEntries-1:0] idle_vec;

  logic      [     SbEntries-1:0]                word_match;
  logic      [     SbEntries-1:0]                word_youngest;
  logic      [     SbEntries-1:0]                own_youngest;
  logic                                          coalesce;
  logic      [           SbW-1:0]                coalesce_idx;
  logic                                          alloc;
  logic      [           SbW-1:0]                alloc_idx;
  logic                                          alloc_found;

  logic      [     SbEntries-1:0]                freed;
  logic      [     SbEntries-1:0]                to_mshr;
  logic      [     SbEntries-1:0]                wake_vec;
  logic                                          issue;
  logic                                          issue_in_store;

  // Summarize entries
  always_comb begin
    free_count  = '0;
    thread_none = '1;
    thread_busy = '0;
    for (int unsigned i = 0; i < SbEntries; i++) begin
      valid_vec[i] = entry_q[i].valid;
      free_vec[i]  = !entry_q[i].valid;
      if (!entry_q[i].valid) begin
        free_count = free_count + CountW'(1);
      end
    end
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      sb_cp_thread_mask_o[t] = '0;
      idle_vec[t]            = '0;
      for (int unsigned i = 0; i < SbEntries; i++) begin
        if (entry_q[i].valid && (entry_q[i].thread == ThreadW'(t))) begin
          sb_cp_thread_mask_o[t][i] = 1'b1;
          thread_none[t]            = 1'b0;
          if ((entry_q[i].state == SB_DRAIN) || (entry_q[i].state == SB_WAIT)) begin
            thread_busy[t] = 1'b1;
          end
          if (entry_q[i].state == SB_IDLE) begin
            idle_vec[t][i] = 1'b1;
          end
        end
      end
    end
  end

  assign used_count = CountW'(SbEntries) - free_count;

  // Keep one entry reachable for every thread that holds none
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      logic [CountW-1:0] others_none;
      others_none = '0;
      for (int unsigned u = 0; u < ThreadsPerCore; u++) begin
        if ((u != t) && thread_none[u]) begin
          others_none = others_none + CountW'(1);
        end
      end
      sb_cp_can_alloc_o[t] = (free_count > others_none);
    end
  end

  // Report per-thread sync and empty status
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      logic only_sync;
      logic any_sync;
      only_sync = 1'b1;
      any_sync  = 1'b0;
      for (int unsigned i = 0; i < SbEntries; i++) begin
        if (entry_q[i].valid && (entry_q[i].thread == ThreadW'(t))) begin
          if (entry_q[i].sync) begin
            any_sync = 1'b1;
          end else begin
            only_sync = 1'b0;
          end
        end
      end
      sb_cp_empty_o[t]        = thread_none[t];
      sb_cp_sync_pending_o[t] = any_sync;
      sb_cp_sync_only_o[t]    = any_sync && only_sync;
    end
  end

  // Find the youngest entry of the writing thread on the same word. Whether an entry is the
  // youngest of its own thread and word does not depend on the store, so it is found from the
  // entries alone and the late request meets only the word compare.
  always_comb begin
    for (int unsigned i = 0; i < SbEntries; i++) begin
      own_youngest[i] = 1'b1;
      for (int unsigned j = 0; j < SbEntries; j++) begin
        if (entry_q[j].valid && (entry_q[j].thread == entry_q[i].thread)
            && (entry_q[j].word == entry_q[i].word) && older_q[j][i]) begin
          own_youngest[i] = 1'b0;
        end
      end
    end
    for (int unsigned i = 0; i < SbEntries; i++) begin
      word_match[i]    = entry_q[i].valid && (entry_q[i].thread == cp_sb_write_i.thread)
                      && (entry_q[i].word == cp_sb_write_i.word);
      word_youngest[i] = word_match[i] && own_youngest[i];
    end
  end

  // Coalesce into that entry while it is idle and not being issued, else take a free one. A
  // store cycle has no load on the bypass, so the queued pick of S0 stands for the issue here and
  // keeps the request decode of S0 out of this path.
  always_comb begin
    coalesce     = 1'b0;
    coalesce_idx = '0;
    for (int unsigned i = 0; i < SbEntries; i++) begin
      if (word_youngest[i] && (entry_q[i].state == SB_IDLE) && !entry_q[i].sync && !entry_q[i].held
          && !(issue_in_store && (drain_idx_q == SbW'(i)))) begin
        coalesce     = cp_sb_write_i.valid && !cp_sb_write_i.no_coalesce && !cp_sb_write_i.hold;
        coalesce_idx = SbW'(i);
      end
    end
    alloc_found = 1'b0;
    alloc_idx   = '0;
    for (int i = SbEntries - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        alloc_found = 1'b1;
        alloc_idx   = SbW'(i);
      end
    end
    alloc = cp_sb_write_i.valid && !coalesce && alloc_found;
  end

  // Pick each thread's oldest idle entry, then rotate over threads. An entry that S0 takes in
  // this cycle can be picked again, and its offer is then dropped because it is no longer idle.
  always_comb begin
    logic [ThreadsPerCore-1:0] thread_ready;
    logic [ThreadsPerCore-1:0][SbW-1:0] thread_idx;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      thread_ready[t] = 1'b0;
      thread_idx[t]   = '0;
      for (int unsigned i = 0; i < SbEntries; i++) begin
        if (idle_vec[t][i] && !(|(idle_vec[t] & older_q[i])) && !thread_busy[t]
            && !entry_q[i].held) begin
          thread_ready[t] = 1'b1;
          thread_idx[t]   = SbW'(i);
        end
      end
    end
    drain_pick_valid = 1'b0;
    drain_pick_idx   = '0;
    drain_rr_d       = drain_rr_q;
    for (int unsigned k = 0; k < ThreadsPerCore; k++) begin
      logic [ThreadW-1:0] t;
      t = drain_rr_q + ThreadW'(k);
      if (!drain_pick_valid && thread_ready[t]) begin
        drain_pick_valid = 1'b1;
        drain_pick_idx   = thread_idx[t];
        drain_rr_d       = t + ThreadW'(1);
      end
    end
  end

  // Offer the registered pick with the entry's current bytes, which a store may have just merged
  always_comb begin
    sb_tp_drain_o.valid  = drain_valid_q && entry_q[drain_idx_q].valid
                        && (entry_q[drain_idx_q].state == SB_IDLE);
    sb_tp_drain_o.idx = drain_idx_q;
    sb_tp_drain_o.thread = entry_q[drain_idx_q].thread;
    sb_tp_drain_o.word = entry_q[drain_idx_q].word;
    sb_tp_drain_o.be = entry_q[drain_idx_q].be;
    sb_tp_drain_o.data = entry_q[drain_idx_q].data;
  end

  assign issue = tp_sb_issue_i && sb_tp_drain_o.valid;
  assign issue_in_store = tp_sb_queued_pick_i && sb_tp_drain_o.valid;

  assign sb_cp_write_idx_o = coalesce ? coalesce_idx : alloc_idx;

  assign sb_tp_drain_urgent_o = (used_count >= CountW'(SbDrainPressure))
                             || (|(cp_sb_flush_i & ~thread_none));

  // Mark entries that finish this cycle
  always_comb begin
    freed   = '0;
    to_mshr = '0;
    if (tp_sb_perform_valid_s3_i) begin
      freed[tp_sb_perform_idx_s3_i] = 1'b1;
    end
    if (mf_sb_done_i.valid) begin
      freed[mf_sb_done_i.idx] = 1'b1;
    end
    if (tp_sb_result_s2_i.valid && (tp_sb_result_s2_i.outcome == OUT_TARGET)) begin
      to_mshr[tp_sb_result_s2_i.idx] = 1'b1;
    end
  end

  assign sb_cp_freed_o = freed;

  // Tell waiting loads of a thread that its entries moved on
  always_comb begin
    sb_cp_progress_o = '0;
    for (int unsigned i = 0; i < SbEntries; i++) begin
      if ((freed[i] || to_mshr[i]) && entry_q[i].valid) begin
        sb_cp_progress_o[entry_q[i].thread] = 1'b1;
      end
    end
  end

  // Match wakeups against each entry's line
  always_comb begin
    for (int unsigned i = 0; i < SbEntries; i++) begin
      wake_vec[i] = mf_l1_wake_i.mshr_free || wb_l1_wake_i.wb_free || tp_sb_claim_wake_i[i]
          || (mf_l1_wake_i.line_valid && (mf_l1_wake_i.line == line_of_word(entry_q[i].word))) ||
          (wb_l1_wake_i.line_valid && (wb_l1_wake_i.line == line_of_word(entry_q[i].word)));
    end
  end

  // Update entries
  always_comb begin
    entry_d = entry_q;

    for (int unsigned i = 0; i < SbEntries; i++) begin
      logic wake;
      wake = wake_vec[i];

      // Release a store held for its acknowledgment
      if (cp_sb_release_i[i]) begin
        entry_d[i].held = 1'b0;
      end

      // Catch wakeups while the drain is in flight
      if (entry_q[i].state == SB_DRAIN) begin
        entry_d[i].woken = entry_q[i].woken || wake;
      end

      // Leave the wait state on a matching wakeup
      if (entry_q[i].state == SB_WAIT) begin
        case (entry_q[i].wait_on)
          WAIT_MSHR_FREE:
          if ((mf_tp_alloc_ready_i && (wt_sb_alloc_open_i || wt_sb_grant_i[i]))
              || tp_sb_claim_wake_i[i]) begin
            entry_d[i].state = SB_IDLE;
          end
          WAIT_VICTIM: if (wb_tp_victim_ready_i) entry_d[i].state = SB_IDLE;
          WAIT_WB:     if (wb_l1_wake_i.wb_free || wake) entry_d[i].state = SB_IDLE;
          WAIT_INSTALL: begin
            if (mf_l1_wake_i.line_valid && (mf_l1_wake_i.line == line_of_word(
                    entry_q[i].word
                ))) begin
              entry_d[i].state = SB_IDLE;
            end
          end
          default:     if (wake) entry_d[i].state = SB_IDLE;
        endcase
      end
    end

    // Start a drain
    if (issue) begin
      entry_d[drain_idx_q].state = SB_DRAIN;
      entry_d[drain_idx_q].woken = 1'b0;
    end

    // Apply the S2 outcome
    if (tp_sb_result_s2_i.valid) begin
      case (tp_sb_result_s2_i.outcome)
        OUT_TARGET: entry_d[tp_sb_result_s2_i.idx].state = SB_MSHR;
        OUT_REPLAY: begin
          if ((tp_sb_result_s2_i.wait_on == WAIT_NONE) || entry_q[tp_sb_result_s2_i.idx].woken
              || wake_vec[tp_sb_result_s2_i.idx]) begin
            entry_d[tp_sb_result_s2_i.idx].state = SB_IDLE;
          end else begin
            entry_d[tp_sb_result_s2_i.idx].state   = SB_WAIT;
            entry_d[tp_sb_result_s2_i.idx].wait_on = tp_sb_result_s2_i.wait_on;
          end
        end
        default: ;
      endcase
    end

    // Merge a coalescing store
    if (coalesce) begin
      for (int unsigned b = 0; b < ByteEnW; b++) begin
        if (cp_sb_write_i.be[b]) begin
          entry_d[coalesce_idx].data[8*b+:8] = cp_sb_write_i.data[8*b+:8];
        end
      end
      entry_d[coalesce_idx].be = entry_q[coalesce_idx].be | cp_sb_write_i.be;
    end

    // Free finished entries
    for (int unsigned i = 0; i < SbEntries; i++) begin
      if (freed[i]) begin
        entry_d[i].valid = 1'b0;
        entry_d[i].state = SB_IDLE;
      end
    end

    // Allocate a new entry, younger than every live one
    if (alloc) begin
      entry_d[alloc_idx].valid   = 1'b1;
      entry_d[alloc_idx].state   = SB_IDLE;
      entry_d[alloc_idx].thread  = cp_sb_write_i.thread;
      entry_d[alloc_idx].word    = cp_sb_write_i.word;
      entry_d[alloc_idx].be      = cp_sb_write_i.be;
      entry_d[alloc_idx].data    = cp_sb_write_i.data;
      entry_d[alloc_idx].sync    = cp_sb_write_i.sync;
      entry_d[alloc_idx].held    = cp_sb_write_i.hold;
      entry_d[alloc_idx].wait_on = WAIT_NONE;
      entry_d[alloc_idx].woken   = 1'b0;
    end
  end

  // Write the row of every free entry and clear the column of every entry that was free. An
  // entry allocated now then follows every live one, and neither the late store nor a free of
  // this cycle reaches the matrix. A row or column of an invalid entry is never read.
  always_comb begin
    for (int unsigned i = 0; i < SbEntries; i++) begin
      older_d[i] = free_vec[i] ? valid_vec : (older_q[i] & valid_vec);
    end
  end

  // Register entries and the age matrix
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q    <= '0;
      older_q    <= '0;
      drain_rr_q <= '0;
    end else begin
      entry_q    <= entry_d;
      older_q    <= older_d;
      drain_rr_q <= drain_rr_d;
    end
  end

  // Register the next drain offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_idx_q   <= '0;
    end else begin
      drain_valid_q <= drain_pick_valid;
      drain_idx_q   <= drain_pick_idx;
    end
  end

  // Show entries for forwarding
  always_comb begin
    for (int unsigned i = 0; i < SbEntries; i++) begin
      sb_tp_entry_o[i].valid   = entry_q[i].valid;
      sb_tp_entry_o[i].in_mshr = (entry_q[i].state == SB_MSHR);
      sb_tp_entry_o[i].thread  = entry_q[i].thread;
      sb_tp_entry_o[i].word    = entry_q[i].word;
      sb_tp_entry_o[i].be      = entry_q[i].be;
      sb_tp_entry_o[i].data    = entry_q[i].data;
    end
  end

  assign sb_tp_older_o = older_q;

endmodule
