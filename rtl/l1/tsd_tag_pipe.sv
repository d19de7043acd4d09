// L1 tag and state pipeline

module tsd_tag_pipe
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Thread queues
    input  cp_cand_t      [ThreadsPerCore-1:0]                cp_tp_cand_i,
    input  cp_bypass_t                                        cp_tp_bypass_i,
    output tp_issue_t                                         tp_cp_issue_o,
    output tp_cp_result_t                                     tp_cp_result_s2_o,
    input  logic          [    QueueSlots-1:0]                cp_tp_blocked_i,
    input  logic          [    QueueSlots-1:0][SbEntries-1:0] cp_tp_sb_older_i,
    output logic          [    QueueSlots-1:0]                tp_cp_claim_wake_o,
    output tp_cp_rsp_t                                        tp_cp_rsp_s3_o,
    input  logic                                              cp_tp_rsp_urgent_i,

    // Store buffer
    input  sb_drain_t                                    sb_tp_drain_i,
    input  logic                                         sb_tp_drain_urgent_i,
    output logic                                         tp_sb_issue_o,
    output logic                                         tp_sb_queued_pick_o,
    output tp_sb_result_t                                tp_sb_result_s2_o,
    output logic                                         tp_sb_perform_valid_s3_o,
    output logic          [      SbW-1:0]                tp_sb_perform_idx_s3_o,
    input  sb_view_t      [SbEntries-1:0]                sb_tp_entry_i,
    input  logic          [SbEntries-1:0][SbEntries-1:0] sb_tp_older_i,
    output logic          [SbEntries-1:0]                tp_sb_claim_wake_o,

    // Data array pipeline port
    output da_rd_t  tp_da_rd_s0_o,
    output da_sel_t tp_da_sel_s1_o,
    input  da_out_t da_tp_out_s2_i,
    output da_wr_t  tp_da_wr_s3_o,

    // MSHR file and writeback buffer
    output logic                         tp_h4_lookup_valid_s1_o,
    output logic        [ LineAddrW-1:0] tp_h4_lookup_line_s1_o,
    input  l1_lookup_t                   mf_tp_lookup_s1_i,
    input  logic                         wb_tp_lookup_hit_s1_i,
    output l1_alloc_t                    tp_mf_alloc_s2_o,
    input  logic                         mf_tp_alloc_ready_i,
    input  logic        [     Mshrs-1:0] mf_tp_notice_bcast_i = '0,
    input  logic                         wt_tp_alloc_open_i = 1'b1,
    input  logic        [QueueSlots-1:0] wt_tp_cp_grant_i = '0,
    input  logic        [ SbEntries-1:0] wt_tp_sb_grant_i = '0,
    input  logic                         wt_tp_mt_grant_i = 1'b0,
    output l1_victim_t                   tp_wb_victim_s2_o,
    input  logic                         wb_tp_victim_ready_i,
    input  logic                         mf_tp_rsp_urgent_i,
    input  logic        [     Banks-1:0] h4_tp_bank_urgent_i,
    output l1_pend_wr_t [PendWrites-1:0] tp_h4_pend_wr_o,

    // Snoop pipeline and fills
    output l1_tag_wr_t                     tp_sp_tag_wr_o,
    input  logic         [     IndexW-1:0] sp_tp_state_rd_set_i,
    output line_state_e  [       Ways-1:0] tp_sp_state_rd_row_o,
    input  l1_state_wr_t                   sp_tp_state_wr_i,
    input  l1_state_wr_t                   mf_tp_state_wr_i,
    input  l1_install_t                    mf_tp_install_i = '0,
    input  l1_mshr_line_t [Mshrs-1:0]      mf_tp_cbo_line_i = '0,
    input  l1_window_t   [SnoopWindow-1:0] sp_tp_window_i,

    // Perform events (load bound, store performed) and error log
    output perf_event_t [1:0] tp_perf_o,
    output err_event_t        tp_regs_err_o,
    input  logic              l1_tp_err_busy_i,

    // Atomics unit
    output logic                                tp_au_claim_s2_o,
    output au_op_t                              tp_au_op_s2_o,
    output au_lookup_t                          tp_au_lookup_s2_o,
    input  au_lookup_rsp_t                      au_tp_lookup_s2_i = '0,
    output logic           [ThreadsPerCore-1:0] tp_au_sc_pending_o,
    output au_write_t                           tp_au_write_o,
    output au_write_t                           tp_au_replay_o,
    output au_line_t                            tp_au_evict_o,
    input  au_protect_t    [ThreadsPerCore-1:0] au_tp_protect_i = '0,
    input  l1_pend_wr_t    [  AtomicStages-1:0] au_tp_pend_wr_i = '0,
    input  logic                                au_tp_rsp_next_i = 1'b0,

    // Maintenance walker
    input  tp_pass_t                   mt_tp_pass_i = '0,
    input  logic                       mt_tp_urgent_i = 1'b0,
    output logic                       tp_mt_issue_o,
    output logic                       tp_wt_held_off_s2_o,
    output logic                       tp_mt_result_valid_o,
    output logic                       tp_mt_result_replay_o,
    output logic                       tp_mt_result_mshr_o,
    output logic                       tp_mt_result_target_o,
    output logic     [IndexW+WayW-1:0] tp_mt_result_pos_o
);

  // Some stage signals are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  tp_pass_t                     s1_pass;
  tp_pass_t                     s2_pass;
  tp_look_t                     s2_look_q;
  tp_look_t                     s2_look_plain_q;
  tp_s3_t                       s3;

  // S1 lookup
  line_state_e  [     Ways-1:0] ls_row;
  logic         [     Ways-2:0] s1_plru;
  line_state_e  [     Ways-1:0] s1_states;
  logic         [  TagRowW-1:0] s1_tag_row;
  logic                         s1_bypassed;
  tp_look_t                     s1_look_plain;
  logic         [   IndexW-1:0] s1_set;

  // S2 decision
  tp_look_t                     s2_look;
  logic         [LineAddrW-1:0] s2_line;
  logic         [   IndexW-1:0] s2_set;
  l1_state_wr_t                 s2_state_intent;
  logic                         s2_tag_intent;
  l1_state_wr_t                 s2_state_wr;
  logic                         s2_alloc;
  logic                         s2_upgrade;
  logic                         s2_perform;
  logic                         s2_respond;
  logic                         s2_scrub;
  logic         [    WordW-1:0] s2_load_data;
  logic         [  ByteEnW-1:0] s2_fwd_bytes;
  logic                         s2_atomic_go;
  logic                         s2_sc_fail;
  logic                         s2_window_replay;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s1_set  = set_of_word(s1_pass.word);
  assign s2_line = line_of_word(s2_pass.word);
  assign s2_set  = set_of_word(s2_pass.word);

  // S0 pass selection
  tsd_tag_pipe_select u_select (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cp_tp_cand_i        (cp_tp_cand_i),
      .cp_tp_bypass_i      (cp_tp_bypass_i),
      .sb_tp_drain_i       (sb_tp_drain_i),
      .sb_tp_drain_urgent_i(sb_tp_drain_urgent_i),
      .tp_cp_issue_o       (tp_cp_issue_o),
      .tp_sb_issue_o       (tp_sb_issue_o),
      .tp_sb_queued_pick_o (tp_sb_queued_pick_o),
      .mt_tp_pass_i        (mt_tp_pass_i),
      .mt_tp_urgent_i      (mt_tp_urgent_i),
      .tp_mt_issue_o       (tp_mt_issue_o),
      .cp_tp_rsp_urgent_i  (cp_tp_rsp_urgent_i),
      .mf_tp_rsp_urgent_i  (mf_tp_rsp_urgent_i),
      .h4_tp_bank_urgent_i (h4_tp_bank_urgent_i),
      .l1_tp_err_busy_i    (l1_tp_err_busy_i),
      .s2_pass_i           (s2_pass),
      .s3_wr_valid_i       (s3.wr_valid),
      .s3_word_i           (s3.word),
      .au_tp_pend_wr_i     (au_tp_pend_wr_i),
      .tp_da_rd_s0_o       (tp_da_rd_s0_o),
      .s1_pass_o           (s1_pass)
  );

  // Line states and replacement
  tsd_line_state u_line_state (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tp_ls_rd_set_i      (s1_set),
      .ls_tp_rd_row_o      (ls_row),
      .ls_tp_rd_plru_o     (s1_plru),
      .sp_tp_state_rd_set_i(sp_tp_state_rd_set_i),
      .tp_sp_state_rd_row_o(tp_sp_state_rd_row_o),
      .sp_tp_state_wr_i    (sp_tp_state_wr_i),
      .mf_tp_state_wr_i    (mf_tp_state_wr_i),
      .tp_ls_state_wr_i    (s2_state_wr),
      .tp_ls_touch_valid_i (s2_respond || s2_perform || s2_alloc || s2_atomic_go),
      .tp_ls_touch_set_i   (s2_set),
      .tp_ls_touch_way_i   (s2_alloc ? s2_look.victim_way : s2_look.hit_way)
  );

  // S1 tag and state lookup
  tsd_tag_pipe_lookup u_lookup (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .s0_read_i              (tp_da_rd_s0_o),
      .s1_pass_i              (s1_pass),
      .tag_wr_i               (tp_sp_tag_wr_o),
      .ls_row_i               (ls_row),
      .ls_plru_i              (s1_plru),
      .s2_valid_i             (s2_pass.valid),
      .s2_set_i               (s2_set),
      .s2_tag_intent_i        (s2_tag_intent),
      .s2_new_tag_row_i       (s2_look.new_tag_row),
      .s2_state_intent_i      (s2_state_intent),
      .tp_h4_lookup_valid_s1_o(tp_h4_lookup_valid_s1_o),
      .tp_h4_lookup_line_s1_o (tp_h4_lookup_line_s1_o),
      .mf_tp_lookup_s1_i      (mf_tp_lookup_s1_i),
      .wb_tp_lookup_hit_s1_i  (wb_tp_lookup_hit_s1_i),
      .sp_tp_state_wr_i       (sp_tp_state_wr_i),
      .mf_tp_state_wr_i       (mf_tp_state_wr_i),
      .sb_tp_entry_i          (sb_tp_entry_i),
      .cp_tp_sb_older_i       (cp_tp_sb_older_i),
      .au_tp_protect_i        (au_tp_protect_i),
      .mf_tp_cbo_line_i       (mf_tp_cbo_line_i),
      .tp_da_sel_s1_o         (tp_da_sel_s1_o),
      .s1_states_o            (s1_states),
      .s1_tag_row_o           (s1_tag_row),
      .s1_bypassed_o          (s1_bypassed),
      .s1_look_plain_o        (s1_look_plain),
      .s2_pass_o              (s2_pass),
      .s2_look_o              (s2_look_q),
      .s2_look_plain_o        (s2_look_plain_q)
  );

  // S2 outcome and state decision
  tsd_tag_pipe_decide u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s2_pass_i           (s2_pass),
      .s2_look_i           (s2_look_q),
      .s2_look_plain_i     (s2_look_plain_q),
      .s1_valid_i          (s1_pass.valid),
      .s1_bypassed_i       (s1_bypassed),
      .cp_tp_blocked_i     (cp_tp_blocked_i),
      .tp_cp_result_s2_o   (tp_cp_result_s2_o),
      .tp_sb_result_s2_o   (tp_sb_result_s2_o),
      .sb_tp_entry_i       (sb_tp_entry_i),
      .sb_tp_older_i       (sb_tp_older_i),
      .tp_cp_claim_wake_o  (tp_cp_claim_wake_o),
      .tp_sb_claim_wake_o  (tp_sb_claim_wake_o),
      .da_tp_out_s2_i      (da_tp_out_s2_i),
      .tp_mf_alloc_s2_o    (tp_mf_alloc_s2_o),
      .mf_tp_alloc_ready_i (mf_tp_alloc_ready_i),
      .mf_tp_notice_bcast_i(mf_tp_notice_bcast_i),
      .wt_tp_alloc_open_i  (wt_tp_alloc_open_i),
      .wt_tp_cp_grant_i    (wt_tp_cp_grant_i),
      .wt_tp_sb_grant_i    (wt_tp_sb_grant_i),
      .wt_tp_mt_grant_i    (wt_tp_mt_grant_i),
      .tp_wb_victim_s2_o   (tp_wb_victim_s2_o),
      .wb_tp_victim_ready_i(wb_tp_victim_ready_i),
      .tp_sp_tag_wr_o      (tp_sp_tag_wr_o),
      .mf_tp_state_wr_i    (mf_tp_state_wr_i),
      .mf_tp_install_i     (mf_tp_install_i),
      .sp_tp_window_i      (sp_tp_window_i),
      .au_tp_lookup_s2_i   (au_tp_lookup_s2_i),
      .au_tp_rsp_next_i    (au_tp_rsp_next_i),
      .tp_au_op_s2_o       (tp_au_op_s2_o),
      .s2_atomic_go_o      (s2_atomic_go),
      .s2_sc_fail_o        (s2_sc_fail),
      .s2_window_replay_o  (s2_window_replay),
      .tp_wt_held_off_s2_o  (tp_wt_held_off_s2_o),
      .tp_mt_result_valid_o (tp_mt_result_valid_o),
      .tp_mt_result_replay_o(tp_mt_result_replay_o),
      .tp_mt_result_mshr_o  (tp_mt_result_mshr_o),
      .tp_mt_result_target_o(tp_mt_result_target_o),
      .tp_mt_result_pos_o   (tp_mt_result_pos_o),
      .s2_look_o           (s2_look),
      .s2_state_intent_o   (s2_state_intent),
      .s2_tag_intent_o     (s2_tag_intent),
      .s2_state_wr_o       (s2_state_wr),
      .s2_alloc_o          (s2_alloc),
      .s2_upgrade_o        (s2_upgrade),
      .s2_perform_o        (s2_perform),
      .s2_respond_o        (s2_respond),
      .s2_scrub_o          (s2_scrub),
      .s2_load_data_o      (s2_load_data),
      .s2_fwd_bytes_o      (s2_fwd_bytes)
  );

  // S3 row write and response
  tsd_tag_pipe_respond #(
      .AgentId(AgentId)
  ) u_respond (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .s2_pass_i               (s2_pass),
      .s2_hit_way_i            (s2_look.hit_way),
      .s2_respond_i            (s2_respond),
      .s2_perform_i            (s2_perform),
      .s2_scrub_i              (s2_scrub),
      .s2_load_data_i          (s2_load_data),
      .s2_fwd_bytes_i          (s2_fwd_bytes),
      .da_tp_out_s2_i          (da_tp_out_s2_i),
      .tp_da_wr_s3_o           (tp_da_wr_s3_o),
      .tp_cp_rsp_s3_o          (tp_cp_rsp_s3_o),
      .tp_sb_perform_valid_s3_o(tp_sb_perform_valid_s3_o),
      .tp_sb_perform_idx_s3_o  (tp_sb_perform_idx_s3_o),
      .s3_o                    (s3),
      .tp_perf_o               (tp_perf_o),
      .tp_regs_err_o           (tp_regs_err_o)
  );

  // Publish row writes pending in S1 to S3 and in the atomic stages. Maintenance passes write no
  // row and are left out, because a walk replaying on a line that is being copied out would
  // otherwise hold off the copy-out's row read for good.
  always_comb begin
    tp_h4_pend_wr_o          = '0;
    tp_h4_pend_wr_o[0].valid = s1_pass.valid && (s1_pass.kind != PASS_LOAD)
                            && (s1_pass.kind != PASS_MAINT) && s1_look_plain.hit;
    tp_h4_pend_wr_o[0].bank  = bank_of_word(s1_pass.word);
    tp_h4_pend_wr_o[0].set   = s1_set;
    tp_h4_pend_wr_o[0].way   = s1_look_plain.hit_way;
    tp_h4_pend_wr_o[1].valid = s2_pass.valid && (s2_pass.kind != PASS_LOAD)
                            && (s2_pass.kind != PASS_MAINT) && s2_look.hit;
    tp_h4_pend_wr_o[1].bank  = bank_of_word(s2_pass.word);
    tp_h4_pend_wr_o[1].set   = s2_set;
    tp_h4_pend_wr_o[1].way   = s2_look.hit_way;
    tp_h4_pend_wr_o[2].valid = s3.wr_valid;
    tp_h4_pend_wr_o[2].bank  = bank_of_word(s3.word);
    tp_h4_pend_wr_o[2].set   = set_of_word(s3.word);
    tp_h4_pend_wr_o[2].way   = s3.wr_way;
    tp_h4_pend_wr_o[3]       = au_tp_pend_wr_i[StageA1];
    tp_h4_pend_wr_o[4]       = au_tp_pend_wr_i[StageA2];
  end

  // Claim the atomics unit from the S2 registers alone, and ask for the pass's reservation
  assign tp_au_claim_s2_o         = s2_pass.valid && (s2_pass.kind == PASS_ATOMIC);
  assign tp_au_lookup_s2_o.thread = s2_pass.thread;
  assign tp_au_lookup_s2_o.line   = s2_line;

  // Report stores, evictions and window replays to the reservations, and keep the window of a
  // thread whose SC is on its way
  always_comb begin
    tp_au_write_o         = '0;
    tp_au_write_o.valid   = s3.store;
    tp_au_write_o.thread  = s3.thread;
    tp_au_write_o.wrote   = 1'b1;
    tp_au_write_o.line    = line_of_word(s3.word);

    tp_au_replay_o        = '0;
    tp_au_replay_o.valid  = s2_window_replay;
    tp_au_replay_o.thread = s2_pass.thread;
    tp_au_replay_o.line   = s2_line;

    tp_au_evict_o         = '0;
    tp_au_evict_o.valid   = s2_alloc && (s2_look.victim_state != LS_I);
    tp_au_evict_o.line    = s2_look.victim_line;

    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      tp_au_sc_pending_o[t] = (s1_pass.valid && (s1_pass.kind == PASS_ATOMIC)
                               && (s1_pass.op == OP_SC) && (s1_pass.thread == ThreadW'(t)))
                           || (s2_pass.valid && (s2_pass.kind == PASS_ATOMIC)
                               && (s2_pass.op == OP_SC) && (s2_pass.thread == ThreadW'(t)));
    end
  end

endmodule
