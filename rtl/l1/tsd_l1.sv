// L1 data cache

module tsd_l1
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Core request and response
    input  logic                           core_l1_req_valid_i,
    input  core_req_t                      core_l1_req_i,
    output logic      [ThreadsPerCore-1:0] l1_core_req_ready_o,
    output logic                           l1_core_rsp_valid_o,
    output core_rsp_t                      l1_core_rsp_o,

    // Bus agent
    output bus_req_t    l1_bus_req_o,
    input  logic        bus_l1_grant_i,
    input  bus_snoop_t  bus_l1_snoop_i,
    output bus_sresp_t  l1_bus_sresp_o,
    input  bus_commit_t bus_l1_commit_i,
    output bus_beat_t   l1_bus_beat_o,
    input  logic        bus_l1_beat_ready_i,
    input  bus_beat_t   bus_l1_beat_i,
    input  bus_cmpl_t   bus_l1_cmpl_i,

    // Configuration and error log
    input  tsd_cfg_t   cfg_l1_i,
    output err_event_t l1_regs_err_o,

    // Error injection into the data array
    input  inj_ctrl_t regs_l1_inj_i,
    output inj_done_t l1_regs_inj_done_o,

    // Maintenance
    input  maint_req_t regs_l1_maint_i,
    output logic       l1_regs_maint_done_o,

    // Perform record for the testbench
    output perf_event_t [PerfSlots-1:0] l1_perf_o
);

  // Core port and store buffer
  sb_write_t                                          cp_sb_write;
  logic           [ThreadsPerCore-1:0]                sb_cp_can_alloc;
  logic           [ThreadsPerCore-1:0]                sb_cp_empty;
  logic           [ThreadsPerCore-1:0]                sb_cp_sync_pending;
  logic           [ThreadsPerCore-1:0]                sb_cp_sync_only;
  logic           [           SbW-1:0]                sb_cp_write_idx;
  logic           [     SbEntries-1:0]                cp_sb_release;
  logic           [ThreadsPerCore-1:0]                cp_sb_flush;
  logic           [ThreadsPerCore-1:0][SbEntries-1:0] sb_cp_thread_mask;
  logic           [     SbEntries-1:0]                sb_cp_freed;
  logic           [ThreadsPerCore-1:0]                sb_cp_progress;

  // Core port and pipeline
  cp_cand_t       [ThreadsPerCore-1:0]                cp_tp_cand;
  cp_bypass_t                                         cp_tp_bypass;
  tp_issue_t                                          tp_cp_issue;
  tp_cp_result_t                                      tp_cp_result_s2;
  logic           [    QueueSlots-1:0]                cp_tp_blocked;
  logic           [    QueueSlots-1:0][SbEntries-1:0] cp_tp_sb_older;
  tp_cp_rsp_t                                         tp_cp_rsp_s3;
  logic                                               cp_tp_rsp_urgent;

  // Store buffer and pipeline
  sb_drain_t                                          sb_tp_drain;
  logic                                               sb_tp_drain_urgent;
  logic                                               tp_sb_issue;
  logic                                               tp_sb_queued_pick;
  tp_sb_result_t                                      tp_sb_result_s2;
  logic                                               tp_sb_perform_valid_s3;
  logic           [           SbW-1:0]                tp_sb_perform_idx_s3;
  sb_view_t       [     SbEntries-1:0]                sb_tp_entry;
  logic           [     SbEntries-1:0][SbEntries-1:0] sb_tp_older;

  // Pipeline and data array
  da_rd_t                                             tp_da_rd_s0;
  da_sel_t                                            tp_da_sel_s1;
  da_out_t                                            da_tp_out_s2;
  da_wr_t                                             tp_da_wr_s3;
  da_wr_t                                             da_wr;

  // Pipeline and bus side
  logic                                               tp_h4_lookup_valid_s1;
  logic           [     LineAddrW-1:0]                tp_h4_lookup_line_s1;
  l1_lookup_t                                         mf_tp_lookup_s1;
  logic                                               wb_tp_lookup_hit_s1;
  l1_alloc_t                                          tp_mf_alloc_s2;
  logic                                               mf_tp_alloc_ready;
  logic                                               wt_alloc_open;
  logic           [    QueueSlots-1:0]                wt_cp_grant;
  logic           [     SbEntries-1:0]                wt_sb_grant;
  logic           [    QueueSlots-1:0]                tp_cp_claim_wake;
  logic           [     SbEntries-1:0]                tp_sb_claim_wake;
  logic                                               wt_mt_grant;
  l1_victim_t                                         tp_wb_victim_s2;
  logic                                               wb_tp_victim_ready;
  l1_tag_wr_t                                         tp_sp_tag_wr;
  logic           [        IndexW-1:0]                sp_tp_state_rd_set;
  line_state_e    [          Ways-1:0]                tp_sp_state_rd_row;
  l1_state_wr_t                                       sp_tp_state_wr;
  l1_state_wr_t                                       mf_tp_state_wr;
  l1_install_t                                        mf_tp_install;
  l1_mshr_line_t  [         Mshrs-1:0]                mf_tp_cbo_line;
  logic           [         Mshrs-1:0]                mf_tp_notice_bcast;
  l1_window_t     [   SnoopWindow-1:0]                sp_tp_window;
  l1_pend_wr_t    [    PendWrites-1:0]                tp_h4_pend_wr;
  logic           [         Banks-1:0]                h4_tp_bank_urgent;
  logic                                               mf_cp_rsp_valid;
  core_rsp_t                                          mf_cp_rsp;
  logic                                               cp_mf_rsp_ready;
  logic                                               mf_tp_rsp_urgent;
  l1_sb_done_t                                        mf_sb_done;
  l1_wake_t                                           mf_l1_wake;
  l1_wake_t                                           wb_l1_wake;
  // The line-buffer service records one event a cycle, in the first slot
  /* verilator lint_off UNUSEDSIGNAL */
  perf_event_t    [               1:0]                mf_perf;
  /* verilator lint_on UNUSEDSIGNAL */
  perf_event_t    [               1:0]                tp_perf;
  err_event_t                                         mf_regs_err;
  err_event_t                                         tp_regs_err;

  // Maintenance walker and pipeline
  tp_pass_t                                           mt_tp_pass;
  logic                                               mt_tp_urgent;
  logic                                               tp_mt_issue;
  logic                                               tp_wt_held_off_s2;
  logic                                               tp_mt_result_valid;
  logic                                               tp_mt_result_replay;
  logic                                               tp_mt_result_mshr;
  logic                                               mt_wt_result_valid;
  logic                                               mt_wt_result_refused;
  logic                                               mt_wt_result_finished;
  logic                                               tp_mt_result_target;
  logic           [   IndexW+WayW-1:0]                tp_mt_result_pos;
  logic                                               mf_mt_done;

  // Data array side ports
  da_side_req_t   [         Banks-1:0]                h4_da_side_req;
  logic           [         Banks-1:0]                da_h4_side_gnt;
  da_side_rsp_t   [         Banks-1:0]                da_h4_side_rsp;

  // Bus side internal
  bus_snoop_t                                         sp_h4_snoop_s1;
  mshr_snoop_t                                        mf_sp_match_s1;
  wb_snoop_t                                          wb_sp_match_s1;
  supply_start_t                                      sp_wb_supply;
  logic                                               wb_sp_supply_busy;
  logic                                               wb_sp_supply_done;
  copy_pend_t     [     WbEntries-1:0]                wb_mf_copy_pend;
  entry_req_t     [         Mshrs-1:0]                mf_h4_req;
  entry_req_t     [     WbVictims-1:0]                wb_h4_req;
  bus_beat_t                                          wb_h4_beat;
  logic                                               h4_wb_beat_ready;
  da_side_req_t   [         Banks-1:0]                mf_h4_side_req;
  da_side_req_t   [         Banks-1:0]                wb_h4_side_req;
  logic           [         Banks-1:0]                h4_mf_side_gnt;
  logic           [         Banks-1:0]                h4_wb_side_gnt;

  // Atomics unit
  au_req_t                                            cp_au_req;
  logic           [ThreadsPerCore-1:0]                cp_au_lr_passed;
  au_rsp_t                                            au_cp_rsp_a2;
  au_replay_t     [  AtomicStages-1:0]                au_cp_replay;
  da_wr_t                                             au_da_wr_a2;
  perf_event_t                                        au_perf_a2;
  logic                                               au_mf_ready;
  au_mf_result_t                                      au_mf_result_a2;
  au_lookup_rsp_t                                     au_tp_lookup_s2;
  au_protect_t    [ThreadsPerCore-1:0]                au_tp_protect;
  // The pipeline does not need the blocked lines, which only stop new windows
  /* verilator lint_off UNUSEDSIGNAL */
  au_line_t       [ThreadsPerCore-1:0]                au_tp_block;
  /* verilator lint_on UNUSEDSIGNAL */
  l1_pend_wr_t    [  AtomicStages-1:0]                au_tp_pend_wr;
  logic                                               au_tp_rsp_next;
  logic                                               tp_au_claim_s2;
  au_op_t                                             tp_au_op_s2;
  au_lookup_t                                         tp_au_lookup_s2;
  logic           [ThreadsPerCore-1:0]                tp_au_sc_pending;
  au_write_t                                          tp_au_write;
  au_write_t                                          tp_au_replay;
  au_line_t                                           tp_au_evict;
  au_op_t                                             mf_au_op;
  au_write_t                                          mf_au_write;
  au_lr_end_t                                         mf_au_lr_end;
  au_line_t                                           sp_au_kill;
  au_line_t                                           sp_au_commit;
  au_line_t                                           sp_au_inval;
  au_protect_t    [ThreadsPerCore-1:0]                au_sp_protect;

  // Pipeline error events waiting behind the MSHR file's
  localparam int unsigned ErrQueueDepth = 4;

  logic       tp_err_push;
  logic       l1_tp_err_busy;
  err_event_t tp_err_head;
  err_event_t da_l1_err;
  logic       l1_da_err_ready;

  bus_cmpl_t  bus_l1_cmpl_q;

  tsd_core_port u_core_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_l1_req_valid_i (core_l1_req_valid_i),
      .core_l1_req_i       (core_l1_req_i),
      .l1_core_req_ready_o (l1_core_req_ready_o),
      .l1_core_rsp_valid_o (l1_core_rsp_valid_o),
      .l1_core_rsp_o       (l1_core_rsp_o),
      .cp_sb_write_o       (cp_sb_write),
      .sb_cp_can_alloc_i   (sb_cp_can_alloc),
      .sb_cp_empty_i       (sb_cp_empty),
      .sb_cp_sync_pending_i(sb_cp_sync_pending),
      .sb_cp_sync_only_i   (sb_cp_sync_only),
      .sb_cp_write_idx_i   (sb_cp_write_idx),
      .cp_sb_release_o     (cp_sb_release),
      .cp_sb_flush_o       (cp_sb_flush),
      .sb_cp_thread_mask_i (sb_cp_thread_mask),
      .sb_cp_freed_i       (sb_cp_freed),
      .sb_cp_progress_i    (sb_cp_progress),
      .cp_tp_cand_o        (cp_tp_cand),
      .cp_tp_bypass_o      (cp_tp_bypass),
      .tp_cp_issue_i       (tp_cp_issue),
      .tp_cp_result_s2_i   (tp_cp_result_s2),
      .cp_tp_blocked_o     (cp_tp_blocked),
      .cp_tp_sb_older_o    (cp_tp_sb_older),
      .tp_cp_rsp_s3_i      (tp_cp_rsp_s3),
      .cp_tp_rsp_urgent_o  (cp_tp_rsp_urgent),
      .mf_cp_rsp_valid_i   (mf_cp_rsp_valid),
      .mf_cp_rsp_i         (mf_cp_rsp),
      .cp_mf_rsp_ready_o   (cp_mf_rsp_ready),
      .mf_tp_rsp_urgent_i  (mf_tp_rsp_urgent),
      .mf_sb_done_i        (mf_sb_done),
      .mf_l1_wake_i        (mf_l1_wake),
      .wb_l1_wake_i        (wb_l1_wake),
      .mf_tp_alloc_ready_i (mf_tp_alloc_ready),
      .wt_cp_alloc_open_i  (wt_alloc_open),
      .wt_cp_grant_i       (wt_cp_grant),
      .tp_cp_claim_wake_i  (tp_cp_claim_wake),
      .wb_tp_victim_ready_i(wb_tp_victim_ready),
      .au_cp_rsp_a2_i      (au_cp_rsp_a2),
      .au_cp_replay_i      (au_cp_replay),
      .cp_au_lr_passed_o   (cp_au_lr_passed)
  );

  tsd_store_buffer u_store_buffer (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cp_sb_write_i           (cp_sb_write),
      .sb_cp_can_alloc_o       (sb_cp_can_alloc),
      .sb_cp_empty_o           (sb_cp_empty),
      .sb_cp_sync_pending_o    (sb_cp_sync_pending),
      .sb_cp_sync_only_o       (sb_cp_sync_only),
      .sb_cp_write_idx_o       (sb_cp_write_idx),
      .cp_sb_release_i         (cp_sb_release),
      .cp_sb_flush_i           (cp_sb_flush),
      .sb_cp_thread_mask_o     (sb_cp_thread_mask),
      .sb_cp_freed_o           (sb_cp_freed),
      .sb_cp_progress_o        (sb_cp_progress),
      .sb_tp_drain_o           (sb_tp_drain),
      .sb_tp_drain_urgent_o    (sb_tp_drain_urgent),
      .tp_sb_issue_i           (tp_sb_issue),
      .tp_sb_queued_pick_i     (tp_sb_queued_pick),
      .tp_sb_result_s2_i       (tp_sb_result_s2),
      .tp_sb_perform_valid_s3_i(tp_sb_perform_valid_s3),
      .tp_sb_perform_idx_s3_i  (tp_sb_perform_idx_s3),
      .sb_tp_entry_o           (sb_tp_entry),
      .sb_tp_older_o           (sb_tp_older),
      .mf_sb_done_i            (mf_sb_done),
      .mf_l1_wake_i            (mf_l1_wake),
      .wb_l1_wake_i            (wb_l1_wake),
      .mf_tp_alloc_ready_i     (mf_tp_alloc_ready),
      .wt_sb_alloc_open_i      (wt_alloc_open),
      .wt_sb_grant_i           (wt_sb_grant),
      .tp_sb_claim_wake_i      (tp_sb_claim_wake),
      .wb_tp_victim_ready_i    (wb_tp_victim_ready)
  );

  tsd_tag_pipe #(
      .AgentId(AgentId)
  ) u_tag_pipe (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cp_tp_cand_i            (cp_tp_cand),
      .cp_tp_bypass_i          (cp_tp_bypass),
      .tp_cp_issue_o           (tp_cp_issue),
      .tp_cp_result_s2_o       (tp_cp_result_s2),
      .cp_tp_blocked_i         (cp_tp_blocked),
      .cp_tp_sb_older_i        (cp_tp_sb_older),
      .tp_cp_claim_wake_o      (tp_cp_claim_wake),
      .tp_cp_rsp_s3_o          (tp_cp_rsp_s3),
      .cp_tp_rsp_urgent_i      (cp_tp_rsp_urgent),
      .sb_tp_drain_i           (sb_tp_drain),
      .sb_tp_drain_urgent_i    (sb_tp_drain_urgent),
      .tp_sb_issue_o           (tp_sb_issue),
      .tp_sb_queued_pick_o     (tp_sb_queued_pick),
      .tp_sb_result_s2_o       (tp_sb_result_s2),
      .tp_sb_perform_valid_s3_o(tp_sb_perform_valid_s3),
      .tp_sb_perform_idx_s3_o  (tp_sb_perform_idx_s3),
      .sb_tp_entry_i           (sb_tp_entry),
      .sb_tp_older_i           (sb_tp_older),
      .tp_sb_claim_wake_o      (tp_sb_claim_wake),
      .tp_da_rd_s0_o           (tp_da_rd_s0),
      .tp_da_sel_s1_o          (tp_da_sel_s1),
      .da_tp_out_s2_i          (da_tp_out_s2),
      .tp_da_wr_s3_o           (tp_da_wr_s3),
      .tp_h4_lookup_valid_s1_o (tp_h4_lookup_valid_s1),
      .tp_h4_lookup_line_s1_o  (tp_h4_lookup_line_s1),
      .mf_tp_lookup_s1_i       (mf_tp_lookup_s1),
      .wb_tp_lookup_hit_s1_i   (wb_tp_lookup_hit_s1),
      .tp_mf_alloc_s2_o        (tp_mf_alloc_s2),
      .mf_tp_alloc_ready_i     (mf_tp_alloc_ready),
      .wt_tp_alloc_open_i      (wt_alloc_open),
      .wt_tp_cp_grant_i        (wt_cp_grant),
      .wt_tp_sb_grant_i        (wt_sb_grant),
      .wt_tp_mt_grant_i        (wt_mt_grant),
      .tp_wb_victim_s2_o       (tp_wb_victim_s2),
      .wb_tp_victim_ready_i    (wb_tp_victim_ready),
      .mf_tp_rsp_urgent_i      (mf_tp_rsp_urgent),
      .h4_tp_bank_urgent_i     (h4_tp_bank_urgent),
      .tp_h4_pend_wr_o         (tp_h4_pend_wr),
      .tp_sp_tag_wr_o          (tp_sp_tag_wr),
      .sp_tp_state_rd_set_i    (sp_tp_state_rd_set),
      .tp_sp_state_rd_row_o    (tp_sp_state_rd_row),
      .sp_tp_state_wr_i        (sp_tp_state_wr),
      .mf_tp_state_wr_i        (mf_tp_state_wr),
      .mf_tp_install_i         (mf_tp_install),
      .mf_tp_cbo_line_i        (mf_tp_cbo_line),
      .mf_tp_notice_bcast_i    (mf_tp_notice_bcast),
      .sp_tp_window_i          (sp_tp_window),
      .tp_perf_o               (tp_perf),
      .tp_regs_err_o           (tp_regs_err),
      .l1_tp_err_busy_i        (l1_tp_err_busy),
      .tp_au_claim_s2_o        (tp_au_claim_s2),
      .tp_au_op_s2_o           (tp_au_op_s2),
      .tp_au_lookup_s2_o       (tp_au_lookup_s2),
      .au_tp_lookup_s2_i       (au_tp_lookup_s2),
      .tp_au_sc_pending_o      (tp_au_sc_pending),
      .tp_au_write_o           (tp_au_write),
      .tp_au_replay_o          (tp_au_replay),
      .tp_au_evict_o           (tp_au_evict),
      .au_tp_protect_i         (au_tp_protect),
      .au_tp_pend_wr_i         (au_tp_pend_wr),
      .au_tp_rsp_next_i        (au_tp_rsp_next),
      .mt_tp_pass_i            (mt_tp_pass),
      .mt_tp_urgent_i          (mt_tp_urgent),
      .tp_mt_issue_o           (tp_mt_issue),
      .tp_wt_held_off_s2_o     (tp_wt_held_off_s2),
      .tp_mt_result_valid_o    (tp_mt_result_valid),
      .tp_mt_result_replay_o   (tp_mt_result_replay),
      .tp_mt_result_mshr_o     (tp_mt_result_mshr),
      .tp_mt_result_target_o   (tp_mt_result_target),
      .tp_mt_result_pos_o      (tp_mt_result_pos)
  );

  tsd_data_array u_data_array (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tp_da_rd_s0_i     (tp_da_rd_s0),
      .tp_da_sel_s1_i    (tp_da_sel_s1),
      .da_tp_out_s2_o    (da_tp_out_s2),
      .tp_da_wr_s3_i     (da_wr),
      .h4_da_side_req_i  (h4_da_side_req),
      .da_h4_side_gnt_o  (da_h4_side_gnt),
      .da_h4_side_rsp_o  (da_h4_side_rsp),
      .da_l1_err_o       (da_l1_err),
      .l1_da_err_ready_i (l1_da_err_ready),
      .regs_da_inj_i     (regs_l1_inj_i),
      .da_regs_inj_done_o(l1_regs_inj_done_o)
  );

  // Order the requests waiting for a free MSHR
  tsd_mshr_waiters u_mshr_waiters (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .mf_wt_ready_i          (mf_tp_alloc_ready),
      .tp_cp_result_s2_i      (tp_cp_result_s2),
      .tp_sb_result_s2_i      (tp_sb_result_s2),
      .tp_wt_held_off_s2_i    (tp_wt_held_off_s2),
      .mt_wt_result_valid_i   (mt_wt_result_valid),
      .mt_wt_result_refused_i (mt_wt_result_refused),
      .mt_wt_result_finished_i(mt_wt_result_finished),
      .wt_alloc_open_o        (wt_alloc_open),
      .wt_cp_grant_o          (wt_cp_grant),
      .wt_sb_grant_o          (wt_sb_grant),
      .wt_mt_grant_o          (wt_mt_grant)
  );

  // Walk the cache for the maintenance engine
  tsd_l1_maint u_maint (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .regs_mt_req_i          (regs_l1_maint_i),
      .mt_regs_done_o         (l1_regs_maint_done_o),
      .mt_tp_pass_o           (mt_tp_pass),
      .mt_tp_urgent_o         (mt_tp_urgent),
      .tp_mt_issue_i          (tp_mt_issue),
      .tp_mt_result_valid_i   (tp_mt_result_valid),
      .tp_mt_result_replay_i  (tp_mt_result_replay),
      .tp_mt_result_mshr_i    (tp_mt_result_mshr),
      .tp_mt_result_target_i  (tp_mt_result_target),
      .tp_mt_result_pos_i     (tp_mt_result_pos),
      .mf_mt_done_i           (mf_mt_done),
      .mt_wt_result_valid_o   (mt_wt_result_valid),
      .mt_wt_result_refused_o (mt_wt_result_refused),
      .mt_wt_result_finished_o(mt_wt_result_finished)
  );

  // Register the completion broadcast before it frees victim entries. Freeing a cycle later only
  // holds the line's kill a cycle longer, and it keeps the port off the wakeups. A CBO's MSHR
  // takes the completion at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_l1_cmpl_q <= '0;
    end else begin
      bus_l1_cmpl_q <= bus_l1_cmpl_i;
    end
  end

  tsd_mshr_file #(
      .AgentId(AgentId)
  ) u_mshr_file (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .tp_h4_lookup_valid_s1_i(tp_h4_lookup_valid_s1),
      .tp_h4_lookup_line_s1_i (tp_h4_lookup_line_s1),
      .mf_tp_lookup_s1_o      (mf_tp_lookup_s1),
      .tp_mf_alloc_s2_i       (tp_mf_alloc_s2),
      .mf_tp_alloc_ready_o    (mf_tp_alloc_ready),
      .mf_tp_state_wr_o       (mf_tp_state_wr),
      .mf_tp_install_o        (mf_tp_install),
      .mf_tp_cbo_line_o       (mf_tp_cbo_line),
      .mf_tp_notice_bcast_o   (mf_tp_notice_bcast),
      .tp_h4_pend_wr_i        (tp_h4_pend_wr),
      .mf_cp_rsp_valid_o      (mf_cp_rsp_valid),
      .mf_cp_rsp_o            (mf_cp_rsp),
      .cp_mf_rsp_ready_i      (cp_mf_rsp_ready),
      .mf_tp_rsp_urgent_o     (mf_tp_rsp_urgent),
      .mf_sb_done_o           (mf_sb_done),
      .mf_l1_wake_o           (mf_l1_wake),
      .mf_perf_o              (mf_perf),
      .mf_regs_err_o          (mf_regs_err),
      .mf_mt_done_o           (mf_mt_done),
      .mf_au_op_o             (mf_au_op),
      .au_mf_ready_i          (au_mf_ready),
      .au_mf_result_a2_i      (au_mf_result_a2),
      .mf_au_write_o          (mf_au_write),
      .mf_au_lr_end_o         (mf_au_lr_end),
      .bus_l1_grant_i         (bus_l1_grant_i),
      .bus_l1_snoop_i         (bus_l1_snoop_i),
      .bus_l1_commit_i        (bus_l1_commit_i),
      .bus_l1_beat_i          (bus_l1_beat_i),
      .bus_l1_cmpl_i          (bus_l1_cmpl_i),
      .sp_h4_snoop_s1_i       (sp_h4_snoop_s1),
      .mf_sp_match_s1_o       (mf_sp_match_s1),
      .mf_h4_req_o            (mf_h4_req),
      .wb_mf_copy_pend_i      (wb_mf_copy_pend),
      .mf_h4_side_req_o       (mf_h4_side_req),
      .h4_mf_side_gnt_i       (h4_mf_side_gnt),
      .da_h4_side_rsp_i       (da_h4_side_rsp)
  );

  tsd_snoop_pipe #(
      .AgentId(AgentId)
  ) u_snoop_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .bus_l1_snoop_i      (bus_l1_snoop_i),
      .bus_l1_commit_i     (bus_l1_commit_i),
      .l1_bus_sresp_o      (l1_bus_sresp_o),
      .tp_sp_tag_wr_i      (tp_sp_tag_wr),
      .sp_tp_state_rd_set_o(sp_tp_state_rd_set),
      .tp_sp_state_rd_row_i(tp_sp_state_rd_row),
      .sp_tp_state_wr_o    (sp_tp_state_wr),
      .sp_tp_window_o      (sp_tp_window),
      .sp_h4_snoop_s1_o    (sp_h4_snoop_s1),
      .mf_sp_match_s1_i    (mf_sp_match_s1),
      .wb_sp_match_s1_i    (wb_sp_match_s1),
      .sp_wb_supply_o      (sp_wb_supply),
      .wb_sp_supply_busy_i (wb_sp_supply_busy),
      .wb_sp_supply_done_i (wb_sp_supply_done),
      .au_sp_protect_i     (au_sp_protect),
      .sp_au_kill_o        (sp_au_kill),
      .sp_au_commit_o      (sp_au_commit),
      .sp_au_inval_o       (sp_au_inval)
  );

  tsd_wb_buffer #(
      .AgentId(AgentId)
  ) u_wb_buffer (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .tp_h4_lookup_valid_s1_i(tp_h4_lookup_valid_s1),
      .tp_h4_lookup_line_s1_i (tp_h4_lookup_line_s1),
      .wb_tp_lookup_hit_s1_o  (wb_tp_lookup_hit_s1),
      .tp_wb_victim_s2_i      (tp_wb_victim_s2),
      .wb_tp_victim_ready_o   (wb_tp_victim_ready),
      .wb_l1_wake_o           (wb_l1_wake),
      .tp_h4_pend_wr_i        (tp_h4_pend_wr),
      .bus_l1_grant_i         (bus_l1_grant_i),
      .bus_l1_snoop_i         (bus_l1_snoop_i),
      .bus_l1_commit_i        (bus_l1_commit_i),
      .bus_l1_cmpl_i          (bus_l1_cmpl_q),
      .sp_h4_snoop_s1_i       (sp_h4_snoop_s1),
      .wb_sp_match_s1_o       (wb_sp_match_s1),
      .sp_wb_supply_i         (sp_wb_supply),
      .wb_sp_supply_busy_o    (wb_sp_supply_busy),
      .wb_sp_supply_done_o    (wb_sp_supply_done),
      .wb_mf_copy_pend_o      (wb_mf_copy_pend),
      .wb_h4_req_o            (wb_h4_req),
      .wb_h4_beat_o           (wb_h4_beat),
      .h4_wb_beat_ready_i     (h4_wb_beat_ready),
      .wb_h4_side_req_o       (wb_h4_side_req),
      .h4_wb_side_gnt_i       (h4_wb_side_gnt),
      .da_h4_side_rsp_i       (da_h4_side_rsp)
  );

  tsd_atomics u_atomics (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_au_i          (cfg_l1_i),
      .cp_au_req_i       (cp_au_req),
      .cp_au_lr_passed_i (cp_au_lr_passed),
      .au_cp_rsp_a2_o    (au_cp_rsp_a2),
      .au_cp_replay_o    (au_cp_replay),
      .tp_au_claim_s2_i  (tp_au_claim_s2),
      .tp_au_op_s2_i     (tp_au_op_s2),
      .tp_au_lookup_s2_i (tp_au_lookup_s2),
      .au_tp_lookup_s2_o (au_tp_lookup_s2),
      .tp_au_sc_pending_i(tp_au_sc_pending),
      .tp_au_write_i     (tp_au_write),
      .tp_au_replay_i    (tp_au_replay),
      .tp_au_evict_i     (tp_au_evict),
      .au_tp_protect_o   (au_tp_protect),
      .au_tp_block_o     (au_tp_block),
      .au_tp_pend_wr_o   (au_tp_pend_wr),
      .au_tp_rsp_next_o  (au_tp_rsp_next),
      .au_da_wr_a2_o     (au_da_wr_a2),
      .au_perf_a2_o      (au_perf_a2),
      .mf_au_op_i        (mf_au_op),
      .au_mf_ready_o     (au_mf_ready),
      .au_mf_result_a2_o (au_mf_result_a2),
      .mf_au_write_i     (mf_au_write),
      .mf_au_lr_end_i    (mf_au_lr_end),
      .sp_au_window_i    (sp_tp_window),
      .sp_au_inval_i     (sp_au_inval),
      .sp_au_commit_i    (sp_au_commit),
      .sp_au_kill_i      (sp_au_kill),
      .au_sp_protect_o   (au_sp_protect)
  );

  tsd_l1_bus_port #(
      .AgentId(AgentId)
  ) u_bus_port (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mf_h4_req_i        (mf_h4_req),
      .wb_h4_req_i        (wb_h4_req),
      .l1_bus_req_o       (l1_bus_req_o),
      .bus_l1_grant_i     (bus_l1_grant_i),
      .bus_l1_snoop_i     (bus_l1_snoop_i),
      .bus_l1_commit_i    (bus_l1_commit_i),
      .wb_h4_beat_i       (wb_h4_beat),
      .h4_wb_beat_ready_o (h4_wb_beat_ready),
      .l1_bus_beat_o      (l1_bus_beat_o),
      .bus_l1_beat_ready_i(bus_l1_beat_ready_i),
      .mf_h4_side_req_i   (mf_h4_side_req),
      .h4_mf_side_gnt_o   (h4_mf_side_gnt),
      .wb_h4_side_req_i   (wb_h4_side_req),
      .h4_wb_side_gnt_o   (h4_wb_side_gnt),
      .h4_da_side_req_o   (h4_da_side_req),
      .da_h4_side_gnt_i   (da_h4_side_gnt),
      .h4_tp_bank_urgent_o(h4_tp_bank_urgent)
  );

  // Offer every accepted request to the window state, which closes a window at the next request
  always_comb begin
    cp_au_req        = '0;
    cp_au_req.valid  = core_l1_req_valid_i && l1_core_req_ready_o[core_l1_req_i.thread];
    cp_au_req.thread = core_l1_req_i.thread;
    cp_au_req.tag    = core_l1_req_i.tag;
    cp_au_req.op     = core_l1_req_i.op;
  end

  // Merge the atomic row write into the pipeline's write port, which S3 leaves free in that cycle
  assign da_wr = au_da_wr_a2.valid ? au_da_wr_a2 : tp_da_wr_s3;

  // Order perform events: line-buffer service first, then the atomic write stage, then the
  // pipeline. An atomic of the line-buffer service takes the service's second slot, since the
  // service waits for it. One run from the pipeline takes S3's load slot, which is empty in its
  // write stage's cycle because S0 issues nothing right behind an atomic.
  always_comb begin
    l1_perf_o = {tp_perf, perf_event_t'('0), mf_perf[0]};
    if (au_perf_a2.valid && au_cp_rsp_a2.from_mshr) begin
      l1_perf_o[1] = au_perf_a2;
    end else if (au_perf_a2.valid) begin
      l1_perf_o[2] = au_perf_a2;
    end
  end

  // Queue pipeline error events that meet an MSHR event or an older queued one. S0 issues no
  // pass while the queue holds an event, so the passes already in S1 to S3 always find room.
  assign tp_err_push = tp_regs_err.valid && (mf_regs_err.valid || l1_tp_err_busy);

  // Ready is left open because a push always finds room
  /* verilator lint_off PINCONNECTEMPTY */
  tsd_fifo #(
      .Depth(ErrQueueDepth),
      .Width($bits(err_event_t))
  ) u_err_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tp_err_push),
      .in_ready_o (),
      .in_data_i  (tp_regs_err),
      .out_valid_o(l1_tp_err_busy),
      .out_ready_i(!mf_regs_err.valid),
      .out_data_o (tp_err_head)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Send the MSHR event first, then the oldest pipeline event, then a side-read event
  assign l1_da_err_ready = !mf_regs_err.valid && !l1_tp_err_busy && !tp_regs_err.valid;

  always_comb begin
    if (mf_regs_err.valid) begin
      l1_regs_err_o        = mf_regs_err;
      l1_regs_err_o.origin = ERR_ORIGIN_MEM;
    end else if (l1_tp_err_busy) begin
      l1_regs_err_o = tp_err_head;
    end else if (tp_regs_err.valid) begin
      l1_regs_err_o = tp_regs_err;
    end else begin
      l1_regs_err_o     = da_l1_err;
      l1_regs_err_o.src = AgentId;
    end
  end

endmodule
