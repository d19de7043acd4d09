// L1 core port

module tsd_core_port
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core request and response
    input  logic                           core_l1_req_valid_i,
    // Every fence orders all earlier and later accesses, so its sets are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  core_req_t                      core_l1_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ThreadsPerCore-1:0] l1_core_req_ready_o,
    output logic                           l1_core_rsp_valid_o,
    output core_rsp_t                      l1_core_rsp_o,

    // Store buffer
    output sb_write_t                                     cp_sb_write_o,
    input  logic      [ThreadsPerCore-1:0]                sb_cp_can_alloc_i,
    input  logic      [ThreadsPerCore-1:0]                sb_cp_empty_i,
    input  logic      [ThreadsPerCore-1:0]                sb_cp_sync_pending_i,
    input  logic      [ThreadsPerCore-1:0]                sb_cp_sync_only_i,
    input  logic      [           SbW-1:0]                sb_cp_write_idx_i,
    output logic      [     SbEntries-1:0]                cp_sb_release_o,
    output logic      [ThreadsPerCore-1:0]                cp_sb_flush_o,
    input  logic      [ThreadsPerCore-1:0][SbEntries-1:0] sb_cp_thread_mask_i,
    input  logic      [     SbEntries-1:0]                sb_cp_freed_i,
    input  logic      [ThreadsPerCore-1:0]                sb_cp_progress_i,

    // Tag and state pipeline
    output cp_cand_t      [ThreadsPerCore-1:0]                cp_tp_cand_o,
    output cp_bypass_t                                        cp_tp_bypass_o,
    input  tp_issue_t                                         tp_cp_issue_i,
    input  tp_cp_result_t                                     tp_cp_result_s2_i,
    output logic          [    QueueSlots-1:0]                cp_tp_blocked_o,
    output logic          [    QueueSlots-1:0][SbEntries-1:0] cp_tp_sb_older_o,
    input  tp_cp_rsp_t                                        tp_cp_rsp_s3_i,
    output logic                                              cp_tp_rsp_urgent_o,

    // MSHR line-buffer responses and store completions
    input  logic        mf_cp_rsp_valid_i,
    input  core_rsp_t   mf_cp_rsp_i,
    output logic        cp_mf_rsp_ready_o,
    input  logic        mf_tp_rsp_urgent_i,
    // Only the thread and error flag of a completion matter here, and each wakeup source
    // leaves one of its free flags at zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  l1_sb_done_t mf_sb_done_i,

    // Replay wakeups
    input l1_wake_t                  mf_l1_wake_i,
    input l1_wake_t                  wb_l1_wake_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      mf_tp_alloc_ready_i,
    input logic                      wt_cp_alloc_open_i = 1'b1,
    input logic     [QueueSlots-1:0] wt_cp_grant_i = '0,
    input logic     [QueueSlots-1:0] tp_cp_claim_wake_i = '0,
    input logic                      wb_tp_victim_ready_i,

    // Atomics unit responses and replays, and LRs passed by younger requests
    input  au_rsp_t                         au_cp_rsp_a2_i = '0,
    input  au_replay_t [  AtomicStages-1:0] au_cp_replay_i = '0,
    output logic       [ThreadsPerCore-1:0] cp_au_lr_passed_o
);

  q_entry_t   [ThreadsPerCore-1:0][QueueDepth-1:0] q_q;
  q_entry_t   [ThreadsPerCore-1:0][QueueDepth-1:0] q_d;

  logic                                            init_q;

  // Request decode
  logic                                            accept;
  logic       [       ThreadW-1:0]                 req_thread;
  logic                                            req_well_formed;
  logic                                            req_atomic;
  q_kind_e                                         req_kind;
  logic                                            req_block;
  logic       [     LineAddrW-1:0]                 req_line;
  logic       [    QueueDepth-1:0]                 req_older;
  logic       [    QueueDepth-1:0]                 req_line_dep;
  logic                                            req_bypass;
  logic       [ThreadsPerCore-1:0]                 bypass_ready;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] same_line;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] live_vec;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] line_dep_vec;

  // Per-thread queue status
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] valid_vec;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] hold_vec;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] behind_vec;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] atomic_vec;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] ready_vec;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] issue_ok;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] local_ok;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] freed;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] wake_any;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] wake_match;
  logic       [ThreadsPerCore-1:0]                 full;
  logic       [ThreadsPerCore-1:0]                 blocker;
  logic       [ThreadsPerCore-1:0][    QueueW-1:0] alloc_idx;

  logic                                            direct_ok;

  // Decode the request
  assign req_thread = core_l1_req_i.thread;
  assign req_line   = line_of(core_l1_req_i.addr);
  assign accept     = core_l1_req_valid_i && l1_core_req_ready_o[req_thread];

  always_comb begin
    req_well_formed = 1'b0;
    req_atomic      = 1'b0;
    req_kind        = Q_ERR;
    unique case (core_l1_req_i.op)
      OP_LOAD: begin
        req_well_formed = be_aligned(core_l1_req_i.be);
        req_kind        = req_well_formed ? Q_LOAD : Q_ERR;
      end
      OP_STORE: begin
        req_well_formed = be_aligned(core_l1_req_i.be);
        req_kind        = req_well_formed ? Q_ACK : Q_ERR;
      end
      OP_LR, OP_SC: begin
        req_well_formed = be_atomic(core_l1_req_i.be);
        req_atomic      = req_well_formed;
        req_kind        = req_well_formed ? Q_LOAD : Q_ERR;
      end
      OP_AMO: begin
        req_well_formed = be_atomic(core_l1_req_i.be) && (core_l1_req_i.amo_fn <= AMO_MAXU);
        req_atomic      = req_well_formed;
        req_kind        = req_well_formed ? Q_LOAD : Q_ERR;
      end
      OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL, OP_CBO_ZERO: begin
        req_well_formed = 1'b1;
        req_atomic      = 1'b1;
        req_kind        = Q_LOAD;
      end
      OP_FENCE: begin
        req_well_formed = 1'b1;
        req_kind        = Q_FENCE;
      end
      default: ;
    endcase
    req_block = (req_kind == Q_FENCE)
             || ((req_kind != Q_ERR) && (core_l1_req_i.aq || core_l1_req_i.rl));
  end

  // Summarize each thread queue
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      full[t]      = 1'b1;
      blocker[t]   = sb_cp_sync_pending_i[t];
      alloc_idx[t] = '0;
      for (int i = QueueDepth - 1; i >= 0; i--) begin
        if (!q_q[t][i].valid) begin
          full[t]      = 1'b0;
          alloc_idx[t] = QueueW'(i);
        end
      end
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        valid_vec[t][i] = q_q[t][i].valid;
        ready_vec[t][i] = q_q[t][i].valid && (q_q[t][i].kind == Q_LOAD)
                       && (q_q[t][i].state == Q_READY);
        hold_vec[t][i]  = q_q[t][i].valid
                       && ((q_q[t][i].kind != Q_LOAD) || (q_q[t][i].state == Q_READY)
                           || (q_q[t][i].state == Q_WAIT));
        behind_vec[t][i] = q_q[t][i].valid && (q_q[t][i].kind == Q_LOAD)
                        && (q_q[t][i].state == Q_PIPE) && !q_q[t][i].decided;
        atomic_vec[t][i] = q_q[t][i].valid && q_q[t][i].atomic;
        if (q_q[t][i].valid && q_q[t][i].block) begin
          blocker[t] = 1'b1;
        end
      end
    end
  end

  // Drive per-thread ready, low through reset. The reset level gates it as well as init_q,
  // so no request is taken before the reset has reached the flops.
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      l1_core_req_ready_o[t] = rst_ni && init_q && !full[t] && sb_cp_can_alloc_i[t] && !blocker[t];
    end
  end

  // Find older entries of the thread, and those on the same line. Every slot is compared before
  // the thread select, because the thread comes late from the core.
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        live_vec[t][i] = q_q[t][i].valid && !freed[t][i];
        line_dep_vec[t][i] = live_vec[t][i] && (q_q[t][i].kind != Q_FENCE) &&
            (line_of(q_q[t][i].addr) == req_line);
      end
    end
    req_older    = live_vec[req_thread];
    req_line_dep = line_dep_vec[req_thread];
  end

  // Let a load go straight to S0 when nothing of its thread would issue ahead of it or hold it.
  // The line compare runs on every slot before the thread select, and a slot that responds this
  // cycle still counts, to keep this path short.
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      bypass_ready[t] = l1_core_req_ready_o[t] && !(|ready_vec[t]);
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        same_line[t][i] = (hold_vec[t][i] || atomic_vec[t][i]) && (q_q[t][i].kind != Q_FENCE)
                       && (line_of(q_q[t][i].addr) == req_line);
      end
    end
  end

  assign req_bypass = core_l1_req_valid_i && bypass_ready[req_thread]
                   && (core_l1_req_i.op == OP_LOAD) && be_aligned(
      core_l1_req_i.be
  ) && !core_l1_req_i.rl && !(|same_line[req_thread]);

  // Write stores into the store buffer at acceptance
  always_comb begin
    cp_sb_write_o.valid       = accept && (req_kind == Q_ACK);
    cp_sb_write_o.thread      = req_thread;
    cp_sb_write_o.word        = word_of(core_l1_req_i.addr);
    cp_sb_write_o.be          = core_l1_req_i.be;
    cp_sb_write_o.data        = core_l1_req_i.data;
    cp_sb_write_o.no_coalesce = |req_line_dep;
    cp_sb_write_o.hold        = (|req_line_dep) || core_l1_req_i.aq || core_l1_req_i.rl;
    cp_sb_write_o.sync        = core_l1_req_i.aq || core_l1_req_i.rl;
  end

  // Match wakeups against waiting and in-flight entries
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        logic line_wake;
        logic wb_wake;
        line_wake = (mf_l1_wake_i.line_valid && (mf_l1_wake_i.line == line_of(q_q[t][i].addr))) ||
            (wb_l1_wake_i.line_valid && (wb_l1_wake_i.line == line_of(q_q[t][i].addr)));
        wb_wake = wb_l1_wake_i.wb_free ||
            (wb_l1_wake_i.line_valid && (wb_l1_wake_i.line == line_of(q_q[t][i].addr)));
        wake_any[t][i] = line_wake || wb_wake || mf_l1_wake_i.mshr_free || sb_cp_progress_i[t]
                      || tp_cp_claim_wake_i[t*QueueDepth+i];
        case (q_q[t][i].wait_on)
          WAIT_MSHR_FREE:
          wake_match[t][i] = (mf_tp_alloc_ready_i
                              && (wt_cp_alloc_open_i || wt_cp_grant_i[t*QueueDepth+i]))
                          || tp_cp_claim_wake_i[t*QueueDepth+i];
          WAIT_VICTIM: wake_match[t][i] = wb_tp_victim_ready_i;
          WAIT_LINE:
          wake_match[t][i] = line_wake || mf_l1_wake_i.mshr_free
                          || tp_cp_claim_wake_i[t*QueueDepth+i];
          WAIT_INSTALL: wake_match[t][i] = line_wake;
          WAIT_WB: wake_match[t][i] = wb_wake;
          WAIT_SB: wake_match[t][i] = sb_cp_progress_i[t];
          default: wake_match[t][i] = wake_any[t][i];
        endcase
      end
    end
  end

  // Decide which entries may issue or respond
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        logic older_done;
        logic blocked;
        older_done = !(|(q_q[t][i].older & valid_vec[t]));
        // An atomic holds younger requests to its line until it responds, since A1 and A2 can
        // still send it back to the queue. An atomic waits for every older request to its line,
        // because a failing SC answers without looking for an MSHR. LR and SC also wait for
        // every older atomic of the thread, so that each sees the reservation left by the ones
        // before it.
        blocked    = |(q_q[t][i].line_dep & (hold_vec[t] | atomic_vec[t]))
                  || (q_q[t][i].atomic && |(q_q[t][i].line_dep & valid_vec[t]))
                  || (q_q[t][i].lrsc && |(q_q[t][i].older & atomic_vec[t]));
        // An older load on the line that is in flight but undecided re-entered S0 after this one
        cp_tp_blocked_o[t*QueueDepth+i] = blocked || |(q_q[t][i].line_dep & behind_vec[t]);
        cp_tp_sb_older_o[t*QueueDepth+i] = q_q[t][i].sb_older;
        issue_ok[t][i] = ready_vec[t][i] && !blocked
                      && (!q_q[t][i].sync || (older_done && sb_cp_empty_i[t]))
                      && !(q_q[t][i].atomic && (q_q[t][i].sb_older != '0));
        local_ok[t][i] = 1'b0;
        if (q_q[t][i].valid && (q_q[t][i].state == Q_LOCAL)) begin
          unique case (q_q[t][i].kind)
            Q_ACK: begin
              if (q_q[t][i].sync) begin
                local_ok[t][i] = older_done && sb_cp_sync_only_i[t];
              end else begin
                local_ok[t][i] = !(|(q_q[t][i].line_dep & valid_vec[t]));
              end
            end
            Q_ERR:   local_ok[t][i] = !(|(q_q[t][i].line_dep & valid_vec[t]));
            Q_FENCE: local_ok[t][i] = older_done && sb_cp_empty_i[t];
            default: ;
          endcase
        end
      end
    end
  end

  // Offer each thread's oldest issuable load, with the row and kind of every slot
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      cp_tp_cand_o[t] = '0;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        cp_tp_cand_o[t].slot_row[i]  = {set_of_word(word_of(q_q[t][i].addr)),
                                        bank_of_word(word_of(q_q[t][i].addr))};
        cp_tp_cand_o[t].slot_load[i] = q_q[t][i].op == OP_LOAD;
        if (issue_ok[t][i] && !(|(issue_ok[t] & q_q[t][i].older))) begin
          cp_tp_cand_o[t].pick[i] = 1'b1;
          cp_tp_cand_o[t].valid  = 1'b1;
          cp_tp_cand_o[t].idx    = QueueW'(i);
          cp_tp_cand_o[t].op     = q_q[t][i].op;
          cp_tp_cand_o[t].amo_fn = q_q[t][i].amo_fn;
          cp_tp_cand_o[t].tag    = q_q[t][i].tag;
          cp_tp_cand_o[t].addr   = q_q[t][i].addr;
          cp_tp_cand_o[t].be     = q_q[t][i].be;
          cp_tp_cand_o[t].data   = q_q[t][i].data;
        end
      end
    end
  end

  // Offer the new load on the bypass; its thread then has no queued candidate
  always_comb begin
    cp_tp_bypass_o.valid    = req_bypass;
    cp_tp_bypass_o.arriving = core_l1_req_valid_i && (core_l1_req_i.op == OP_LOAD)
                           && bypass_ready[req_thread];
    cp_tp_bypass_o.thread   = req_thread;
    cp_tp_bypass_o.idx      = alloc_idx[req_thread];
    cp_tp_bypass_o.tag      = core_l1_req_i.tag;
    cp_tp_bypass_o.addr     = core_l1_req_i.addr;
    cp_tp_bypass_o.be       = core_l1_req_i.be;
  end

  // Answer the core
  assign direct_ok = (((req_kind == Q_ACK) && !core_l1_req_i.aq && !core_l1_req_i.rl)
                      || (req_kind == Q_ERR))
                  && !(|req_line_dep);

  tsd_core_port_rsp u_rsp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cq_cr_queue_i     (q_q),
      .cq_cr_local_ok_i  (local_ok),
      .cr_cq_freed_o     (freed),
      .cq_cr_accept_i    (accept),
      .cq_cr_direct_ok_i (direct_ok),
      .cq_cr_error_i     (req_kind == Q_ERR),
      .cq_cr_thread_i    (req_thread),
      .cq_cr_alloc_idx_i (alloc_idx[req_thread]),
      .cq_cr_tag_i       (core_l1_req_i.tag),
      .l1_core_rsp_valid_o(l1_core_rsp_valid_o),
      .l1_core_rsp_o     (l1_core_rsp_o),
      .cp_sb_release_o   (cp_sb_release_o),
      .tp_cp_rsp_s3_i    (tp_cp_rsp_s3_i),
      .cp_tp_rsp_urgent_o(cp_tp_rsp_urgent_o),
      .mf_cp_rsp_valid_i (mf_cp_rsp_valid_i),
      .mf_cp_rsp_i       (mf_cp_rsp_i),
      .cp_mf_rsp_ready_o (cp_mf_rsp_ready_o),
      .mf_tp_rsp_urgent_i(mf_tp_rsp_urgent_i),
      .mf_sb_done_i      (mf_sb_done_i),
      .au_cp_rsp_a2_i    (au_cp_rsp_a2_i)
  );

  // Hurry drains while a fence, a sync store or an atomic of the thread waits for them
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      cp_sb_flush_o[t] = 1'b0;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (q_q[t][i].valid && (q_q[t][i].block || (q_q[t][i].atomic && (q_q[t][i].sb_older != '0)))) begin
          cp_sb_flush_o[t] = 1'b1;
        end
      end
    end
  end

  // Flag a thread's LR that a younger request other than an SC or a fence has passed. The flag
  // belongs to the thread's youngest LR, so it clears when an LR is accepted, and an older LR
  // in flight is marked by the LR queued behind it. LRs of a thread answer in order.
  logic [ThreadsPerCore-1:0] lr_live;
  logic [ThreadsPerCore-1:0] lr_behind;
  logic [ThreadsPerCore-1:0] lr_passed_q;
  logic [ThreadsPerCore-1:0] lr_passed_d;
  logic [ThreadsPerCore-1:0] lr_passed_enable;

  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      logic [QueueDepth-1:0] lr_vec;
      logic accept_here;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        lr_vec[i] = q_q[t][i].valid && (q_q[t][i].op == OP_LR);
      end
      lr_live[t]   = |lr_vec;
      lr_behind[t] = |(lr_vec & (lr_vec - QueueDepth'(1)));
      accept_here  = accept && (req_thread == ThreadW'(t));

      lr_passed_d[t]      = 1'b0;
      lr_passed_enable[t] = 1'b0;
      if (accept_here && (core_l1_req_i.op == OP_LR)) begin
        lr_passed_enable[t] = 1'b1;
      end else if (accept_here && lr_live[t] && (core_l1_req_i.op != OP_SC)
                   && (core_l1_req_i.op != OP_FENCE)) begin
        lr_passed_d[t]      = 1'b1;
        lr_passed_enable[t] = 1'b1;
      end else if (!lr_live[t] && lr_passed_q[t]) begin
        lr_passed_enable[t] = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < ThreadsPerCore; t++) begin : gen_lr_passed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lr_passed_q[t] <= 1'b0;
      end else if (lr_passed_enable[t]) begin
        lr_passed_q[t] <= lr_passed_d[t];
      end
    end
  end

  assign cp_au_lr_passed_o = lr_passed_q | lr_behind;

  // Update the queues
  always_comb begin
    q_d = q_q;

    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        // Forget store-buffer entries that left
        q_d[t][i].sb_older = q_q[t][i].sb_older & ~sb_cp_freed_i;

        // Catch wakeups while the pass is in flight
        if (q_q[t][i].state == Q_PIPE) begin
          q_d[t][i].woken = q_q[t][i].woken || wake_any[t][i];
        end

        // Leave the wait state on a matching wakeup
        if ((q_q[t][i].state == Q_WAIT) && wake_match[t][i]) begin
          q_d[t][i].state = Q_READY;
        end
      end
    end

    // Move an issued entry into the pipeline. A load on the bypass enters as a new entry below.
    if (tp_cp_issue_i.valid) begin
      q_d[tp_cp_issue_i.thread][tp_cp_issue_i.idx].state   = Q_PIPE;
      q_d[tp_cp_issue_i.thread][tp_cp_issue_i.idx].woken   = 1'b0;
      q_d[tp_cp_issue_i.thread][tp_cp_issue_i.idx].decided = 1'b0;
    end

    // Apply the S2 outcome
    if (tp_cp_result_s2_i.valid) begin
      logic [ThreadW-1:0] t;
      logic [ QueueW-1:0] i;
      t = tp_cp_result_s2_i.thread;
      i = tp_cp_result_s2_i.idx;
      q_d[t][i].decided = 1'b1;
      unique case (tp_cp_result_s2_i.outcome)
        OUT_TARGET: q_d[t][i].state = Q_MSHR;
        OUT_REPLAY: begin
          if ((tp_cp_result_s2_i.wait_on == WAIT_NONE) || q_q[t][i].woken || wake_any[t][i]) begin
            q_d[t][i].state = Q_READY;
          end else begin
            q_d[t][i].state   = Q_WAIT;
            q_d[t][i].wait_on = tp_cp_result_s2_i.wait_on;
          end
        end
        default: ;
      endcase
    end

    // Send atomics dropped in A1 or A2 back to their queues
    for (int unsigned s = 0; s < AtomicStages; s++) begin
      if (au_cp_replay_i[s].valid) begin
        q_d[au_cp_replay_i[s].thread][au_cp_replay_i[s].idx].state = Q_READY;
      end
    end

    // Retire responded entries and drop them from every older mask
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        q_d[t][i].older    = q_q[t][i].older & ~freed[t];
        q_d[t][i].line_dep = q_q[t][i].line_dep & ~freed[t];
        if (freed[t][i]) begin
          q_d[t][i].valid = 1'b0;
        end
      end
    end

    // Take the new request
    if (accept) begin
      q_entry_t entry;
      entry = '0;
      entry.valid = 1'b1;
      entry.kind = req_kind;
      entry.state = (req_kind == Q_LOAD) ? Q_READY : Q_LOCAL;
      entry.wait_on = WAIT_NONE;
      entry.sync     = (req_kind != Q_ERR) && (core_l1_req_i.aq || core_l1_req_i.rl)
                    && !((req_kind == Q_LOAD) && !core_l1_req_i.rl);
      entry.rl       = (req_kind != Q_ERR) && core_l1_req_i.rl;
      entry.block = req_block;
      entry.sb_held = (req_kind == Q_ACK) && cp_sb_write_o.hold;
      entry.atomic = req_atomic;
      entry.lrsc = (core_l1_req_i.op == OP_LR) || (core_l1_req_i.op == OP_SC);
      entry.op = core_l1_req_i.op;
      entry.amo_fn = core_l1_req_i.amo_fn;
      entry.tag = core_l1_req_i.tag;
      entry.addr = core_l1_req_i.addr;
      entry.be = core_l1_req_i.be;
      entry.data = core_l1_req_i.data;
      entry.older = req_older;
      entry.line_dep = req_line_dep;
      entry.sb_older = sb_cp_thread_mask_i[req_thread] & ~sb_cp_freed_i;
      entry.sb_idx = sb_cp_write_idx_i;
      if (tp_cp_issue_i.bypass) begin
        entry.state = Q_PIPE;
      end
      q_d[req_thread][alloc_idx[req_thread]] = entry;
    end
  end

  // Register the queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q    <= '0;
      init_q <= 1'b0;
    end else begin
      q_q    <= q_d;
      init_q <= 1'b1;
    end
  end

endmodule
