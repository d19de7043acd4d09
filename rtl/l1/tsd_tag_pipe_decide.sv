// Tag pipeline S2 outcome and state decision

module tsd_tag_pipe_decide
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass and lookups from S1
    input tp_pass_t s2_pass_i,
    input tp_look_t s2_look_i,
    input tp_look_t s2_look_plain_i,
    input logic     s1_valid_i,
    input logic     s1_bypassed_i,

    // Thread queues and store buffer
    input  logic          [QueueSlots-1:0]                cp_tp_blocked_i,
    output tp_cp_result_t                                 tp_cp_result_s2_o,
    output tp_sb_result_t                                 tp_sb_result_s2_o,
    input  sb_view_t      [ SbEntries-1:0]                sb_tp_entry_i,
    input  logic          [ SbEntries-1:0][SbEntries-1:0] sb_tp_older_i,
    output logic          [QueueSlots-1:0]                tp_cp_claim_wake_o,
    output logic          [ SbEntries-1:0]                tp_sb_claim_wake_o,

    // Data array word
    // The pipeline knows which stage holds a read, so the valid flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input da_out_t da_tp_out_s2_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // MSHR file, writeback buffer, snoop and fill writes
    output l1_alloc_t                      tp_mf_alloc_s2_o,
    input  logic                           mf_tp_alloc_ready_i,
    input  logic         [      Mshrs-1:0] mf_tp_notice_bcast_i,
    input  logic                           wt_tp_alloc_open_i,
    input  logic         [ QueueSlots-1:0] wt_tp_cp_grant_i,
    input  logic         [  SbEntries-1:0] wt_tp_sb_grant_i,
    input  logic                           wt_tp_mt_grant_i,
    output l1_victim_t                     tp_wb_victim_s2_o,
    input  logic                           wb_tp_victim_ready_i,
    output l1_tag_wr_t                     tp_sp_tag_wr_o,
    // Only the valid flag and set of a fill write are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  l1_state_wr_t                   mf_tp_state_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  l1_install_t                    mf_tp_install_i,
    input  l1_window_t   [SnoopWindow-1:0] sp_tp_window_i,

    // Atomics unit
    input  au_lookup_rsp_t au_tp_lookup_s2_i,
    input  logic           au_tp_rsp_next_i,
    output au_op_t         tp_au_op_s2_o,
    output logic           s2_atomic_go_o,
    output logic           s2_sc_fail_o,
    output logic           s2_window_replay_o,

    // Maintenance walker
    output logic                   tp_wt_held_off_s2_o,
    output logic                   tp_mt_result_valid_o,
    output logic                   tp_mt_result_replay_o,
    output logic                   tp_mt_result_mshr_o,
    output logic                   tp_mt_result_target_o,
    output logic [IndexW+WayW-1:0] tp_mt_result_pos_o,

    // Decision
    output tp_look_t                   s2_look_o,
    output l1_state_wr_t               s2_state_intent_o,
    output logic                       s2_tag_intent_o,
    output l1_state_wr_t               s2_state_wr_o,
    output logic                       s2_alloc_o,
    output logic                       s2_upgrade_o,
    output logic                       s2_perform_o,
    output logic                       s2_respond_o,
    output logic                       s2_scrub_o,
    output logic         [  WordW-1:0] s2_load_data_o,
    output logic         [ByteEnW-1:0] s2_fwd_bytes_o
);

  tp_look_t                     s2_look;
  logic         [LineAddrW-1:0] s2_line;
  logic         [   IndexW-1:0] s2_set;
  logic                         s2_changed_now;
  logic                         s2_window_line;
  logic                         s2_window_commit;
  logic                         s2_window_victim;
  logic                         s2_victim_dirty;
  logic                         s2_victim_clean;
  logic                         s2_notice_window;
  // Read by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         s2_notice_replay;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_out_e                    s2_outcome;
  wait_e                        s2_wait;
  logic                         s2_alloc;
  logic                         s2_upgrade;
  logic                         s2_merge;
  logic                         s2_perform;
  logic                         s2_respond;
  l1_state_wr_t                 s2_state_wr;
  l1_state_wr_t                 s2_state_intent;
  logic                         s2_tag_intent;
  logic         [    WordW-1:0] s2_load_data;
  logic         [  ByteEnW-1:0] s2_fwd_bytes;
  logic                         s2_replayed_intent_q;
  logic                         s2_intent_dropped;
  logic                         s2_retag_dropped;
  logic                         s2_replayed_retag_q;
  logic         [     WayW-1:0] s2_replayed_retag_way_q;
  logic                         s2_walk_line_lost;
  logic                         s2_atomic;
  logic                         s2_amo_class;
  logic                         s2_sc_no_resv;
  logic                         s2_atomic_go;
  logic                         s2_sc_fail;
  logic                         s2_window_replay;
  logic                         s2_cbo;
  logic                         s2_cbo_zero;
  logic                         s2_cbo_alloc;
  logic                         s2_alloc_ok;
  mshr_req_e                    s2_cbo_req;
  logic                         s2_maint;
  logic                         s2_maint_walk;
  logic                         s2_maint_drop;
  logic                         s2_claimed;
  logic                         s2_held_off;

  // Take the plain lookup when the pass ahead replayed after S1 had seen its intended writes
  assign s2_look       = s2_replayed_intent_q ? s2_look_plain_i : s2_look_i;

  assign s2_line       = line_of_word(s2_pass_i.word);
  assign s2_set        = set_of_word(s2_pass_i.word);

  assign s2_atomic     = s2_pass_i.kind == PASS_ATOMIC;
  assign s2_sc_no_resv = s2_atomic && (s2_pass_i.op == OP_SC) && !au_tp_lookup_s2_i.resv;
  assign s2_amo_class  = s2_atomic && (s2_pass_i.op inside {OP_AMO, OP_LR, OP_SC});
  assign s2_maint      = s2_pass_i.kind == PASS_MAINT;
  assign s2_maint_walk = s2_maint && s2_pass_i.walk;

  // Cache-block operations: cbo.zero takes the line unique, the others send their command
  always_comb begin
    s2_cbo      = (s2_atomic || s2_maint) && (s2_pass_i.op inside {OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL,
                                                     OP_CBO_ZERO});
    s2_cbo_zero = s2_atomic && (s2_pass_i.op == OP_CBO_ZERO);
    unique case (s2_pass_i.op)
      OP_CBO_CLEAN: s2_cbo_req = MREQ_CLEAN;
      OP_CBO_FLUSH: s2_cbo_req = MREQ_FLUSH;
      OP_CBO_INVAL: s2_cbo_req = MREQ_INVAL;
      default:      s2_cbo_req = MREQ_ZERO;
    endcase
  end

  // A walk pass takes its line from the tag row that S1 saw, so it lost its line only when the
  // dropped write ahead of it was a tag write to its own way
  assign s2_walk_line_lost = s2_replayed_retag_q && (s2_replayed_retag_way_q == s2_pass_i.way);

  // Check this cycle's fill write and the snoop window. A snoop write of this cycle lands a cycle
  // late, after the pass's own write, and its line is still in the window (the commit comes in
  // the window's last cycle), so the window check stands in for it and keeps the commit input
  // off this decision.
  always_comb begin
    s2_changed_now   = mf_tp_state_wr_i.valid && (mf_tp_state_wr_i.set == s2_set);
    s2_window_line   = 1'b0;
    s2_window_commit = 1'b0;
    s2_window_victim = 1'b0;
    for (int unsigned k = 0; k < SnoopWindow; k++) begin
      if (sp_tp_window_i[k].valid && (sp_tp_window_i[k].line == s2_line)) begin
        s2_window_line = 1'b1;
        if (k >= SnoopWindow - 2) begin
          s2_window_commit = 1'b1;
        end
      end
      if (sp_tp_window_i[k].valid && (sp_tp_window_i[k].line == s2_look.victim_line)
          && (s2_look.victim_state != LS_I)) begin
        s2_window_victim = 1'b1;
      end
    end
    s2_victim_dirty = (s2_look.victim_state == LS_M) || (s2_look.victim_state == LS_O);
    s2_victim_clean = (s2_look.victim_state == LS_S) || (s2_look.victim_state == LS_E);
  end

  // Find an MSHR whose notice names this line and whose request is between grant and commit
  assign s2_notice_window = (s2_look.notice_hit & mf_tp_notice_bcast_i) != '0;

  // Decide the outcome of the pass. An SC without its reservation fails at once, wherever its
  // line is. A store, AMO or SC of another thread to a line under a window replays. A load hit
  // replays while a snoop to its line is in the last two window cycles, because the snoop can
  // commit in the load's S3 cycle, or has committed after the load's S1 read and lands its
  // state a cycle late. While the line's own MSHR is in the window, the snoop there is that
  // request, since the fabric orders one request a line at a time, and it changes no state in
  // the snoop pipeline. A CBO's MSHR is not counted, since its commit changes this cache's own
  // line there.
  // Hold a free MSHR for the oldest pass it refused
  always_comb begin
    logic granted;
    granted = s2_maint ? wt_tp_mt_grant_i
            : (s2_pass_i.kind == PASS_DRAIN) ? wt_tp_sb_grant_i[s2_pass_i.sbidx]
                                             : wt_tp_cp_grant_i[{s2_pass_i.thread, s2_pass_i.qidx}];
    s2_alloc_ok = mf_tp_alloc_ready_i && (wt_tp_alloc_open_i || granted);
  end

  always_comb begin
    line_state_e hit_state;
    logic        write_class;
    hit_state        = s2_look.hit_state;
    write_class      = (s2_pass_i.kind == PASS_DRAIN) || (s2_atomic && (s2_pass_i.op != OP_LR))
                     || s2_cbo;
    s2_maint_drop    = 1'b0;
    s2_outcome       = OUT_REPLAY;
    s2_wait          = WAIT_NONE;
    s2_alloc         = 1'b0;
    s2_upgrade       = 1'b0;
    s2_merge         = 1'b0;
    s2_perform       = 1'b0;
    s2_respond       = 1'b0;
    s2_atomic_go     = 1'b0;
    s2_sc_fail       = 1'b0;
    s2_window_replay = 1'b0;
    s2_cbo_alloc     = 1'b0;
    s2_held_off      = 1'b0;
    s2_notice_replay = 1'b0;

    if (s2_look.changed || s2_changed_now
        || ((s2_pass_i.kind != PASS_DRAIN) && !s2_maint
            && cp_tp_blocked_i[{s2_pass_i.thread, s2_pass_i.qidx}]))
    begin
      s2_wait = WAIT_NONE;
    end else if (s2_maint_walk) begin
      // Act on the line of one walk position as the maintenance table says. Behind a dropped
      // intent the pass decides on the plain lookup like any other pass. Only a pass whose way
      // the dropped fill retagged goes round again, since its line is not the one its way holds.
      if (s2_walk_line_lost) begin
        s2_wait = WAIT_NONE;
      end else if (!s2_look.hit) begin
        s2_outcome = OUT_DONE;
      end else if (is_transient(
              hit_state
          ) || s2_look.hit_held || s2_look.mshr_hit || s2_window_line) begin
        s2_wait = WAIT_LINE;
      end else if (s2_pass_i.op == OP_CBO_INVAL) begin
        s2_outcome    = OUT_DONE;
        s2_maint_drop = 1'b1;
      end else if ((hit_state == LS_S) || (hit_state == LS_E)) begin
        s2_outcome    = OUT_DONE;
        s2_maint_drop = s2_pass_i.op == OP_CBO_FLUSH;
      end else if (s2_look.wb_hit) begin
        s2_wait = WAIT_WB;
      end else if (!s2_alloc_ok) begin
        s2_wait = WAIT_MSHR_FREE;
      end else begin
        s2_outcome   = OUT_TARGET;
        s2_cbo_alloc = 1'b1;
      end
    end else if ((s2_pass_i.kind == PASS_LOAD) && s2_look.hit && is_readable(
            hit_state
        ) && s2_window_commit && !s2_look.mshr_bcast) begin
      s2_wait = WAIT_NONE;
    end else if (s2_sc_no_resv) begin
      s2_outcome   = OUT_DONE;
      s2_atomic_go = 1'b1;
      s2_sc_fail   = 1'b1;
    end else if (s2_look.hit && (s2_pass_i.kind == PASS_LOAD) && is_readable(
            hit_state
        ) && !(s2_look.mshr_hit && s2_look.mshr_hold)) begin
      // Leave the port to an atomic that answers from its write stage in the next cycle
      if (!au_tp_rsp_next_i) begin
        s2_outcome = OUT_DONE;
        s2_respond = 1'b1;
      end
    end else if (s2_look.mshr_hit) begin
      if ((s2_pass_i.kind == PASS_LOAD) && s2_look.sb_pending) begin
        s2_wait = WAIT_SB;
      end else if (s2_look.mshr_merge_ok && s2_amo_class && au_tp_lookup_s2_i.other_window) begin
        s2_window_replay = 1'b1;
      end else if (s2_look.mshr_merge_ok && !s2_cbo && !s2_maint) begin
        s2_outcome = OUT_TARGET;
        s2_merge   = 1'b1;
      end else begin
        s2_wait = WAIT_INSTALL;
      end
    end else if (s2_look.hit && is_transient(hit_state)) begin
      s2_wait = ((hit_state == LS_COPY_O) || (hit_state == LS_COPY_I)) ? WAIT_NONE : WAIT_LINE;
    end else if (s2_look.hit && write_class && au_tp_lookup_s2_i.other_window) begin
      s2_window_replay = 1'b1;
    end else if (s2_maint && s2_look.hit && s2_look.hit_held) begin
      s2_wait = WAIT_LINE;
    end else if (s2_cbo && !s2_cbo_zero) begin
      if (s2_window_line) begin
        s2_wait = WAIT_NONE;
      end else if (s2_look.wb_hit) begin
        s2_wait = WAIT_WB;
      end else if (!s2_alloc_ok) begin
        s2_wait = WAIT_MSHR_FREE;
      end else begin
        s2_outcome   = OUT_TARGET;
        s2_cbo_alloc = 1'b1;
      end
    end else if (s2_look.hit && s2_cbo_zero) begin
      if (s2_window_line) begin
        s2_wait = WAIT_NONE;
      end else if (!s2_alloc_ok) begin
        s2_wait = WAIT_MSHR_FREE;
      end else begin
        s2_outcome = OUT_TARGET;
        s2_upgrade = 1'b1;
      end
    end else if (s2_look.hit && is_writable(hit_state) && (s2_pass_i.kind != PASS_LOAD)) begin
      if (!s2_window_line) begin
        s2_outcome   = OUT_DONE;
        s2_perform   = !s2_atomic;
        s2_atomic_go = s2_atomic;
      end
    end else if (s2_look.hit) begin
      if (s2_window_line) begin
        s2_wait = WAIT_NONE;
      end else if (!s2_alloc_ok) begin
        s2_wait = WAIT_MSHR_FREE;
      end else begin
        s2_outcome = OUT_TARGET;
        s2_upgrade = 1'b1;
      end
    end else if (s2_atomic && (s2_pass_i.op == OP_SC)) begin
      s2_outcome   = OUT_DONE;
      s2_atomic_go = 1'b1;
      s2_sc_fail   = 1'b1;
    end else if (s2_look.wb_hit) begin
      s2_wait = WAIT_WB;
    end else if ((s2_pass_i.kind == PASS_LOAD) && s2_look.sb_pending) begin
      s2_wait = WAIT_SB;
    end else if (!s2_look.victim_ok) begin
      s2_wait = WAIT_ANY;
    end else if (s2_window_line || s2_window_victim) begin
      s2_wait = WAIT_NONE;
    end else if (s2_notice_window) begin
      // Another MSHR's notice of this line is on the bus, so wait for its commit
      s2_wait          = WAIT_NONE;
      s2_notice_replay = 1'b1;
    end else if (!s2_alloc_ok) begin
      s2_wait = WAIT_MSHR_FREE;
    end else if (s2_victim_dirty && !wb_tp_victim_ready_i) begin
      s2_wait = WAIT_VICTIM;
    end else begin
      s2_outcome = OUT_TARGET;
      s2_alloc   = 1'b1;
    end

    // Leave the line to the holders of an install claim. A pass that would be refused an MSHR is
    // held off as well, so that it does not take the next free MSHR from a holder. A held-off
    // pass of a thread or the store buffer sleeps until a holder gives up its claim or an MSHR
    // frees, since an urgent store buffer replaying at every turn would starve a holder.
    if (s2_claimed && (s2_alloc || s2_upgrade || s2_merge || s2_cbo_alloc
                       || (s2_wait == WAIT_MSHR_FREE))) begin
      s2_held_off  = 1'b1;
      s2_outcome   = OUT_REPLAY;
      s2_wait      = s2_maint ? WAIT_NONE : WAIT_LINE;
      s2_alloc     = 1'b0;
      s2_upgrade   = 1'b0;
      s2_merge     = 1'b0;
      s2_cbo_alloc = 1'b0;
    end

    if (!s2_pass_i.valid) begin
      s2_held_off      = 1'b0;
      s2_outcome       = OUT_REPLAY;
      s2_alloc         = 1'b0;
      s2_upgrade       = 1'b0;
      s2_merge         = 1'b0;
      s2_perform       = 1'b0;
      s2_respond       = 1'b0;
      s2_atomic_go     = 1'b0;
      s2_sc_fail       = 1'b0;
      s2_window_replay = 1'b0;
      s2_cbo_alloc     = 1'b0;
      s2_maint_drop    = 1'b0;
      s2_notice_replay = 1'b0;
    end
  end

  // Track the passes that wait for an install and the claims they hold
  tsd_mshr_claims u_claims (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s2_pass_i        (s2_pass_i),
      .s2_line_i        (s2_line),
      .s2_mshr_idx_i    (s2_look.mshr_idx),
      .tp_cp_result_s2_i(tp_cp_result_s2_o),
      .tp_sb_result_s2_i(tp_sb_result_s2_o),
      .s2_alloc_new_i   (tp_mf_alloc_s2_o.valid && !tp_mf_alloc_s2_o.merge),
      .cp_cl_blocked_i  (cp_tp_blocked_i),
      .mf_cl_install_i  (mf_tp_install_i),
      .cl_tp_block_s2_o (s2_claimed),
      .cl_cp_wake_o     (tp_cp_claim_wake_o),
      .cl_sb_wake_o     (tp_sb_claim_wake_o)
  );

  // Work out the tag and state writes the pass makes if it goes ahead
  always_comb begin
    s2_state_intent = '0;
    s2_tag_intent   = 1'b0;
    if (s2_pass_i.valid && s2_maint_walk) begin
      s2_state_intent.valid = s2_look.hit && !s2_look.mshr_hit
                           && (s2_look.hit_state inside {LS_S, LS_E, LS_M, LS_O})
                           && ((s2_pass_i.op == OP_CBO_INVAL)
                               || ((s2_pass_i.op == OP_CBO_FLUSH)
                                   && (s2_look.hit_state inside {LS_S, LS_E})));
      s2_state_intent.way = s2_look.hit_way;
      s2_state_intent.state = LS_I;
    end else if (s2_pass_i.valid && !s2_look.mshr_hit && !(s2_cbo && !s2_cbo_zero)) begin
      if (s2_look.hit && s2_cbo_zero) begin
        s2_state_intent.way = s2_look.hit_way;
        s2_state_intent.valid = is_stable_valid(s2_look.hit_state);
        s2_state_intent.state = ((s2_look.hit_state == LS_M) || (s2_look.hit_state == LS_O))
                              ? LS_UPG_O : LS_UPG_S;
      end else if (!s2_look.hit && s2_look.victim_ok) begin
        s2_state_intent.valid = 1'b1;
        s2_state_intent.way   = s2_look.victim_way;
        s2_state_intent.state = LS_FILL;
        s2_tag_intent         = 1'b1;
      end else if (s2_look.hit && ((s2_pass_i.kind == PASS_DRAIN) || (s2_atomic
                                   && !((s2_pass_i.op == OP_LR) && is_writable(
              s2_look.hit_state
          ))))) begin
        s2_state_intent.way = s2_look.hit_way;
        unique case (s2_look.hit_state)
          LS_E: begin
            s2_state_intent.valid = 1'b1;
            s2_state_intent.state = LS_M;
          end
          LS_S: begin
            s2_state_intent.valid = 1'b1;
            s2_state_intent.state = LS_UPG_S;
          end
          LS_O: begin
            s2_state_intent.valid = 1'b1;
            s2_state_intent.state = LS_UPG_O;
          end
          default: ;
        endcase
      end
    end
    s2_state_intent.set = s2_set;
  end

  always_comb begin
    s2_state_wr = s2_state_intent;
    s2_state_wr.valid = s2_state_intent.valid
                     && (s2_alloc || s2_upgrade || s2_perform || (s2_atomic_go && !s2_sc_fail)
                         || s2_maint_drop);
  end

  // Catch a younger pass that saw a write which then did not happen. The intent of an SC does
  // not wait for the reservation lookup, which comes late, so a failed SC drops its intent.
  assign s2_retag_dropped  = s2_tag_intent && !s2_alloc;
  assign s2_intent_dropped = (s2_state_intent.valid && !s2_state_wr.valid) || s2_retag_dropped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_replayed_intent_q <= 1'b0;
      s2_replayed_retag_q  <= 1'b0;
    end else begin
      s2_replayed_intent_q <= s1_valid_i && s1_bypassed_i && s2_intent_dropped;
      s2_replayed_retag_q  <= s1_valid_i && s1_bypassed_i && s2_retag_dropped;
    end
  end

  // Keep the way of every tag intent. The flag above says whether it was dropped, which keeps the
  // late allocation outcome off this enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_replayed_retag_way_q <= '0;
    end else if (s2_tag_intent) begin
      s2_replayed_retag_way_q <= s2_look.victim_way;
    end
  end

  // Write the tag row to both copies at allocation
  always_comb begin
    tp_sp_tag_wr_o.valid = s2_alloc;
    tp_sp_tag_wr_o.set   = s2_set;
    tp_sp_tag_wr_o.row   = s2_look.new_tag_row;
  end

  // Allocate the MSHR and hand over a dirty victim
  always_comb begin
    tp_mf_alloc_s2_o = '0;
    tp_mf_alloc_s2_o.valid = s2_alloc || s2_upgrade || s2_merge || s2_cbo_alloc;
    tp_mf_alloc_s2_o.merge = s2_merge;
    tp_mf_alloc_s2_o.mshr_idx = s2_look.mshr_idx;
    tp_mf_alloc_s2_o.line = s2_line;
    tp_mf_alloc_s2_o.way = s2_upgrade ? s2_look.hit_way : s2_look.victim_way;
    tp_mf_alloc_s2_o.req           = s2_cbo ? s2_cbo_req
                                   : s2_upgrade ? MREQ_UPGRADE
                                   : (s2_pass_i.kind == PASS_LOAD) ? MREQ_SHARED : MREQ_UNIQUE;
    unique case (s2_pass_i.op)
      OP_STORE: tp_mf_alloc_s2_o.target.kind = TGT_STORE;
      OP_AMO: tp_mf_alloc_s2_o.target.kind = TGT_AMO;
      OP_LR: tp_mf_alloc_s2_o.target.kind = TGT_LR;
      OP_SC: tp_mf_alloc_s2_o.target.kind = TGT_SC;
      OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL, OP_CBO_ZERO: tp_mf_alloc_s2_o.target.kind = TGT_CBO;
      default: tp_mf_alloc_s2_o.target.kind = TGT_LOAD;
    endcase
    if (s2_maint) begin
      tp_mf_alloc_s2_o.target.kind = TGT_MAINT;
    end
    tp_mf_alloc_s2_o.target.thread = s2_pass_i.thread;
    tp_mf_alloc_s2_o.target.tag    = s2_pass_i.tag;
    tp_mf_alloc_s2_o.target.word   = s2_pass_i.word[WordSelW-1:0];
    tp_mf_alloc_s2_o.target.be     = s2_pass_i.be;
    tp_mf_alloc_s2_o.target.data   = s2_pass_i.data;
    tp_mf_alloc_s2_o.target.amo_fn = s2_pass_i.amo_fn;
    tp_mf_alloc_s2_o.target.sb_idx = s2_pass_i.sbidx;

    // Carry a clean victim as the miss's notice, and clear the notices of this line that are
    // not yet on the bus
    tp_mf_alloc_s2_o.notice_valid  = s2_alloc && s2_victim_clean;
    tp_mf_alloc_s2_o.notice_line   = s2_look.victim_line;
    tp_mf_alloc_s2_o.notice_clear  = s2_alloc ? s2_look.notice_hit : '0;

    tp_wb_victim_s2_o              = '0;
    tp_wb_victim_s2_o.valid        = s2_alloc && s2_victim_dirty;
    tp_wb_victim_s2_o.line         = s2_look.victim_line;
    tp_wb_victim_s2_o.way          = s2_look.victim_way;
    tp_wb_victim_s2_o.state        = s2_look.victim_state;
  end

  // Report the outcome to the source of the pass
  always_comb begin
    tp_cp_result_s2_o.valid   = s2_pass_i.valid && (s2_pass_i.kind != PASS_DRAIN) && !s2_maint;
    tp_cp_result_s2_o.thread  = s2_pass_i.thread;
    tp_cp_result_s2_o.idx     = s2_pass_i.qidx;
    tp_cp_result_s2_o.outcome = s2_outcome;
    tp_cp_result_s2_o.wait_on = s2_wait;
    tp_sb_result_s2_o.valid   = s2_pass_i.valid && (s2_pass_i.kind == PASS_DRAIN);
    tp_sb_result_s2_o.idx     = s2_pass_i.sbidx;
    tp_sb_result_s2_o.outcome = s2_outcome;
    tp_sb_result_s2_o.wait_on = s2_wait;
    tp_wt_held_off_s2_o       = s2_held_off;
    tp_mt_result_valid_o      = s2_pass_i.valid && s2_maint;
    tp_mt_result_replay_o     = s2_outcome == OUT_REPLAY;
    tp_mt_result_mshr_o       = s2_wait == WAIT_MSHR_FREE;
    tp_mt_result_target_o     = s2_cbo_alloc;
    tp_mt_result_pos_o        = {s2_set, s2_pass_i.way};
  end

  // Forward the youngest older buffered byte over the array word
  always_comb begin
    s2_load_data = da_tp_out_s2_i.word;
    s2_fwd_bytes = '0;
    for (int unsigned b = 0; b < ByteEnW; b++) begin
      for (int unsigned e = 0; e < SbEntries; e++) begin
        logic youngest;
        youngest = s2_look.fwd[e] && sb_tp_entry_i[e].valid && sb_tp_entry_i[e].be[b];
        for (int unsigned f = 0; f < SbEntries; f++) begin
          if (s2_look.fwd[f] && sb_tp_entry_i[f].valid && sb_tp_entry_i[f].be[b]
              && sb_tp_older_i[f][e]) begin
            youngest = 1'b0;
          end
        end
        if (youngest) begin
          s2_load_data[8*b+:8] = sb_tp_entry_i[e].data[8*b+:8];
          s2_fwd_bytes[b]      = 1'b1;
        end
      end
    end
  end

  assign s2_look_o          = s2_look;
  assign s2_state_intent_o  = s2_state_intent;
  assign s2_tag_intent_o    = s2_tag_intent;
  assign s2_state_wr_o      = s2_state_wr;
  assign s2_alloc_o         = s2_alloc;
  assign s2_upgrade_o       = s2_upgrade;
  assign s2_perform_o       = s2_perform;
  assign s2_respond_o       = s2_respond;
  assign s2_load_data_o     = s2_load_data;
  assign s2_atomic_go_o     = s2_atomic_go;
  assign s2_sc_fail_o       = s2_sc_fail;
  assign s2_window_replay_o = s2_window_replay;
  assign s2_fwd_bytes_o     = s2_fwd_bytes;

  // Hand the atomic to the atomics unit with its word and row
  always_comb begin
    tp_au_op_s2_o = '0;
    tp_au_op_s2_o.valid = s2_atomic_go;
    tp_au_op_s2_o.kind = (s2_pass_i.op == OP_LR) ? AU_LR : (s2_pass_i.op == OP_SC) ? AU_SC : AU_AMO;
    tp_au_op_s2_o.amo_fn = s2_pass_i.amo_fn;
    tp_au_op_s2_o.sc_fail = s2_sc_fail;
    tp_au_op_s2_o.thread = s2_pass_i.thread;
    tp_au_op_s2_o.qidx = s2_pass_i.qidx;
    tp_au_op_s2_o.tag = s2_pass_i.tag;
    tp_au_op_s2_o.word = s2_pass_i.word;
    tp_au_op_s2_o.way = s2_look.hit_way;
    tp_au_op_s2_o.be = s2_pass_i.be;
    tp_au_op_s2_o.operand = s2_pass_i.data;
    tp_au_op_s2_o.old_word = da_tp_out_s2_i.word;
    tp_au_op_s2_o.old_poison = da_tp_out_s2_i.uncorrectable && !s2_sc_fail;
    tp_au_op_s2_o.row = da_tp_out_s2_i.row;
  end

  // Write the corrected row back when a load hit a correctable error on a stable line. A line in
  // transition is left alone, since its entry may be reading the row.
  assign s2_scrub_o = s2_respond && da_tp_out_s2_i.corrected && is_stable_valid(s2_look.hit_state);

endmodule
