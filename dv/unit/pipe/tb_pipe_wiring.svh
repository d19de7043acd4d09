// Pipeline-side units and bus-side models of tb_pipe

  // Core port and store buffer
  sb_write_t                                  cp_sb_write;
  logic          [ThreadsPerCore-1:0]         sb_cp_can_alloc;
  logic          [ThreadsPerCore-1:0]         sb_cp_empty;
  logic          [ThreadsPerCore-1:0]         sb_cp_sync_pending;
  logic          [ThreadsPerCore-1:0]         sb_cp_sync_only;
  logic          [SbW-1:0]                    sb_cp_write_idx;
  logic          [SbEntries-1:0]              cp_sb_release;
  logic          [ThreadsPerCore-1:0]         cp_sb_flush;
  logic          [ThreadsPerCore-1:0][SbEntries-1:0] sb_cp_thread_mask;
  logic          [SbEntries-1:0]              sb_cp_freed;
  logic          [ThreadsPerCore-1:0]         sb_cp_progress;

  // Core port and pipeline
  cp_cand_t      [ThreadsPerCore-1:0]         cp_tp_cand;
  cp_bypass_t                                 cp_tp_bypass;
  tp_issue_t                                  tp_cp_issue;
  tp_cp_result_t                              tp_cp_result_s2;
  logic          [QueueSlots-1:0]             cp_tp_blocked;
  logic          [QueueSlots-1:0][SbEntries-1:0] cp_tp_sb_older;
  tp_cp_rsp_t                                 tp_cp_rsp_s3;
  logic                                       cp_tp_rsp_urgent;

  // Store buffer and pipeline
  sb_drain_t                                  sb_tp_drain;
  logic                                       sb_tp_drain_urgent;
  logic                                       tp_sb_issue;
  logic                                       tp_sb_queued_pick;
  tp_sb_result_t                              tp_sb_result_s2;
  logic                                       tp_sb_perform_valid_s3;
  logic          [SbW-1:0]                    tp_sb_perform_idx_s3;
  sb_view_t      [SbEntries-1:0]              sb_tp_entry;
  logic          [SbEntries-1:0][SbEntries-1:0] sb_tp_older;

  // Pipeline and data array
  da_rd_t                                     tp_da_rd_s0;
  da_sel_t                                    tp_da_sel_s1;
  da_out_t                                    da_tp_out_s2;
  da_wr_t                                     tp_da_wr_s3;

  // Pipeline and bus side
  logic                                       tp_h4_lookup_valid_s1;
  logic          [LineAddrW-1:0]              tp_h4_lookup_line_s1;
  l1_lookup_t                                 mf_tp_lookup_s1;
  logic                                       wb_tp_lookup_hit_s1;
  l1_alloc_t                                  tp_mf_alloc_s2;
  logic                                       mf_tp_alloc_ready;
  l1_victim_t                                 tp_wb_victim_s2;
  logic                                       wb_tp_victim_ready;
  l1_tag_wr_t                                 tp_sp_tag_wr;
  logic          [IndexW-1:0]                 sp_tp_state_rd_set;
  line_state_e   [Ways-1:0]                   tp_sp_state_rd_row;
  l1_state_wr_t                               sp_tp_state_wr;
  l1_state_wr_t                               mf_tp_state_wr;
  l1_window_t    [SnoopWindow-1:0]            sp_tp_window;
  int                                         snoop_commits;
  l1_pend_wr_t   [PendWrites-1:0]             tp_h4_pend_wr;
  logic          [Banks-1:0]                  h4_tp_bank_urgent;
  logic                                       mf_cp_rsp_valid;
  core_rsp_t                                  mf_cp_rsp;
  logic                                       cp_mf_rsp_ready;
  logic                                       mf_tp_rsp_urgent;
  l1_sb_done_t                                mf_sb_done;
  l1_wake_t                                   mf_l1_wake;
  l1_wake_t                                   wb_l1_wake;
  perf_event_t   [1:0]                        mf_perf;
  perf_event_t   [1:0]                        tp_perf;
  err_event_t                                 mf_regs_err;
  err_event_t                                 tp_regs_err;

  // Data array side ports
  da_side_req_t  [Banks-1:0]                  h4_da_side_req;
  logic          [Banks-1:0]                  da_h4_side_gnt;
  da_side_rsp_t  [Banks-1:0]                  da_h4_side_rsp;

  // Bus side internal
  bus_snoop_t                                 sp_h4_snoop_s1;
  mshr_snoop_t                                mf_sp_match_s1;
  wb_snoop_t                                  wb_sp_match_s1;
  supply_start_t                              sp_wb_supply;
  logic                                       wb_sp_supply_busy;
  logic                                       wb_sp_supply_done;
  copy_pend_t    [WbEntries-1:0]              wb_mf_copy_pend;
  entry_req_t    [Mshrs-1:0]                  mf_h4_req;
  entry_req_t    [WbVictims-1:0]              wb_h4_req;
  bus_beat_t                                  wb_h4_beat;
  logic                                       h4_wb_beat_ready;
  da_side_req_t  [Banks-1:0]                  mf_h4_side_req;
  da_side_req_t  [Banks-1:0]                  wb_h4_side_req;
  logic          [Banks-1:0]                  h4_mf_side_gnt;
  logic          [Banks-1:0]                  h4_wb_side_gnt;

  bus_req_t                                   bus_req;
  bus_beat_t                                  bus_beat;
  logic          [WbEntries-1:0]              copy_pend;
  logic          [IndexW-1:0]                 copy_set;
  logic          [WayW-1:0]                   copy_way;

  tsd_core_port u_core_port (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .core_l1_req_valid_i (req_valid),
    .core_l1_req_i       (req),
    .l1_core_req_ready_o (ready),
    .l1_core_rsp_valid_o (rsp_valid),
    .l1_core_rsp_o       (rsp),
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
    .wb_tp_victim_ready_i(wb_tp_victim_ready)
  );

  tsd_store_buffer u_store_buffer (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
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
    .tp_sb_queued_pick_i(tp_sb_queued_pick),
    .tp_sb_result_s2_i       (tp_sb_result_s2),
    .tp_sb_perform_valid_s3_i(tp_sb_perform_valid_s3),
    .tp_sb_perform_idx_s3_i  (tp_sb_perform_idx_s3),
    .sb_tp_entry_o           (sb_tp_entry),
    .sb_tp_older_o           (sb_tp_older),
    .mf_sb_done_i            (mf_sb_done),
    .mf_l1_wake_i            (mf_l1_wake),
    .wb_l1_wake_i            (wb_l1_wake),
    .mf_tp_alloc_ready_i     (mf_tp_alloc_ready),
    .wb_tp_victim_ready_i    (wb_tp_victim_ready)
  );

  tsd_tag_pipe #(
    .AgentId('0)
  ) u_tag_pipe (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .cp_tp_cand_i            (cp_tp_cand),
    .cp_tp_bypass_i          (cp_tp_bypass),
    .tp_cp_issue_o           (tp_cp_issue),
    .tp_cp_result_s2_o       (tp_cp_result_s2),
    .cp_tp_blocked_i         (cp_tp_blocked),
    .cp_tp_sb_older_i        (cp_tp_sb_older),
    .tp_cp_rsp_s3_o          (tp_cp_rsp_s3),
    .cp_tp_rsp_urgent_i      (cp_tp_rsp_urgent),
    .sb_tp_drain_i           (sb_tp_drain),
    .sb_tp_drain_urgent_i    (sb_tp_drain_urgent),
    .tp_sb_issue_o           (tp_sb_issue),
    .tp_sb_queued_pick_o(tp_sb_queued_pick),
    .tp_sb_result_s2_o       (tp_sb_result_s2),
    .tp_sb_perform_valid_s3_o(tp_sb_perform_valid_s3),
    .tp_sb_perform_idx_s3_o  (tp_sb_perform_idx_s3),
    .sb_tp_entry_i           (sb_tp_entry),
    .sb_tp_older_i           (sb_tp_older),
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
    .sp_tp_window_i          (sp_tp_window),
    .tp_perf_o               (tp_perf),
    .tp_regs_err_o           (tp_regs_err),
    .l1_tp_err_busy_i        (err_busy)
  );

  tsd_data_array u_data_array (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .tp_da_rd_s0_i   (tp_da_rd_s0),
    .tp_da_sel_s1_i  (tp_da_sel_s1),
    .da_tp_out_s2_o  (da_tp_out_s2),
    .tp_da_wr_s3_i   (tp_da_wr_s3),
    .h4_da_side_req_i(h4_da_side_req),
    .da_h4_side_gnt_o(da_h4_side_gnt),
    .da_h4_side_rsp_o(da_h4_side_rsp),
    .da_l1_err_o       (),
    .l1_da_err_ready_i (1'b1),
    .regs_da_inj_i     ('0),
    .da_regs_inj_done_o()
  );

  pipe_side_mux u_side_mux (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .mf_h4_side_req_i   (mf_h4_side_req),
    .h4_mf_side_gnt_o   (h4_mf_side_gnt),
    .wb_h4_side_req_i   (wb_h4_side_req),
    .h4_wb_side_gnt_o   (h4_wb_side_gnt),
    .h4_da_side_req_o   (h4_da_side_req),
    .da_h4_side_gnt_i   (da_h4_side_gnt),
    .h4_tp_bank_urgent_o(h4_tp_bank_urgent)
  );

  pipe_mshr_bfm u_mshr (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .latency_i              (latency),
    .shared_pct_i           (shared_pct),
    .ready_stall_i          (mshr_ready_stall),
    .tp_h4_lookup_valid_s1_i(tp_h4_lookup_valid_s1),
    .tp_h4_lookup_line_s1_i (tp_h4_lookup_line_s1),
    .mf_tp_lookup_s1_o      (mf_tp_lookup_s1),
    .tp_mf_alloc_s2_i       (tp_mf_alloc_s2),
    .mf_tp_alloc_ready_o    (mf_tp_alloc_ready),
    .mf_tp_state_wr_o       (mf_tp_state_wr),
    .mf_cp_rsp_valid_o      (mf_cp_rsp_valid),
    .mf_cp_rsp_o            (mf_cp_rsp),
    .cp_mf_rsp_ready_i      (cp_mf_rsp_ready),
    .mf_tp_rsp_urgent_o     (mf_tp_rsp_urgent),
    .mf_sb_done_o           (mf_sb_done),
    .mf_l1_wake_o           (mf_l1_wake),
    .copy_pend_i            (copy_pend),
    .copy_set_i             (copy_set),
    .copy_way_i             (copy_way),
    .mf_h4_side_req_o       (mf_h4_side_req),
    .h4_mf_side_gnt_i       (h4_mf_side_gnt),
    .da_h4_side_rsp_i       (da_h4_side_rsp)
  );

  pipe_wb_bfm u_wb (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .copy_hold_i            (wb_copy_hold),
    .tp_h4_lookup_valid_s1_i(tp_h4_lookup_valid_s1),
    .tp_h4_lookup_line_s1_i (tp_h4_lookup_line_s1),
    .wb_tp_lookup_hit_s1_o  (wb_tp_lookup_hit_s1),
    .tp_wb_victim_s2_i      (tp_wb_victim_s2),
    .wb_tp_victim_ready_o   (wb_tp_victim_ready),
    .wb_l1_wake_o           (wb_l1_wake),
    .tp_h4_pend_wr_i        (tp_h4_pend_wr),
    .copy_pend_o            (copy_pend),
    .copy_set_o             (copy_set),
    .copy_way_o             (copy_way),
    .wb_h4_side_req_o       (wb_h4_side_req),
    .h4_wb_side_gnt_i       (h4_wb_side_gnt),
    .da_h4_side_rsp_i       (da_h4_side_rsp)
  );

  pipe_snoop_bfm u_snoop (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .rate_pct_i          (snoop_pct),
    .window_line_i       (window_line),
    .tp_sp_tag_wr_i      (tp_sp_tag_wr),
    .sp_tp_state_rd_set_o(sp_tp_state_rd_set),
    .tp_sp_state_rd_row_i(tp_sp_state_rd_row),
    .sp_tp_state_wr_o    (sp_tp_state_wr),
    .sp_tp_window_o      (sp_tp_window),
    .commits_o           (snoop_commits)
  );
