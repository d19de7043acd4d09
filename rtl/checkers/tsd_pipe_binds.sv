// L1 pipeline-side checker bindings

bind tsd_tag_pipe tsd_tag_pipe_chk u_chk (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .tp_da_rd_s0_i       (tp_da_rd_s0_o),
  .tp_da_wr_s3_i       (tp_da_wr_s3_o),
  .tp_mf_alloc_s2_i    (tp_mf_alloc_s2_o),
  .mf_tp_alloc_ready_i (mf_tp_alloc_ready_i),
  .tp_wb_victim_s2_i   (tp_wb_victim_s2_o),
  .wb_tp_victim_ready_i(wb_tp_victim_ready_i),
  .tp_sp_tag_wr_i      (tp_sp_tag_wr_o),
  .sp_tp_state_wr_i    (sp_tp_state_wr_i),
  .mf_tp_state_wr_i    (mf_tp_state_wr_i),
  .pass_state_wr_i     (s2_state_wr),
  .sp_tp_window_i      (sp_tp_window_i),
  .s1_valid_i          (s1_pass.valid),
  .s1_drain_i          ((s1_pass.kind != tsd_pipe_pkg::PASS_LOAD)
                        && (s1_pass.kind != tsd_pipe_pkg::PASS_MAINT)),
  .s1_bank_i           (s1_pass.word[tsd_pkg::WordSelW-1]),
  .s1_set_i            (s1_set),
  .s1_states_i         (s1_states),
  .s1_tag_row_i        (s1_tag_row),
  .s2_valid_i          (s2_pass.valid),
  .s2_drain_i          ((s2_pass.kind != tsd_pipe_pkg::PASS_LOAD)
                        && (s2_pass.kind != tsd_pipe_pkg::PASS_MAINT)),
  .s2_bank_i           (s2_pass.word[tsd_pkg::WordSelW-1]),
  .s2_set_i            (s2_set),
  .s2_line_i           (s2_line),
  .s2_victim_line_i    (s2_look.victim_line),
  .s2_victim_state_i   (s2_look.victim_state),
  .s2_alloc_i          (s2_alloc),
  .s2_upgrade_i        (s2_upgrade),
  .s2_perform_i        (s2_perform || (s2_atomic_go && !s2_sc_fail)),
  .s3_write_i          (s3.wr_valid),
  .s3_store_i          (s3.store),
  .s3_bank_i           (s3.word[tsd_pkg::WordSelW-1]),
  .s3_set_i            (s3.word[tsd_pkg::WordSelW+:tsd_pkg::IndexW]),
  .tp_cp_rsp_s3_i      (tp_cp_rsp_s3_o),
  .l1_tp_err_busy_i    (l1_tp_err_busy_i)
);

bind tsd_core_port tsd_core_port_chk u_chk (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .core_l1_req_valid_i(core_l1_req_valid_i),
  .core_l1_req_i      (core_l1_req_i),
  .l1_core_req_ready_o(l1_core_req_ready_o),
  .l1_core_rsp_valid_o(l1_core_rsp_valid_o),
  .l1_core_rsp_o      (l1_core_rsp_o),
  .mf_cp_rsp_valid_i  (mf_cp_rsp_valid_i),
  .mf_cp_rsp_i        (mf_cp_rsp_i),
  .cp_mf_rsp_ready_o  (cp_mf_rsp_ready_o),
  .tp_cp_rsp_s3_i     (tp_cp_rsp_s3_i),
  .init_i             (init_q),
  .q_i                (q_q),
  .tp_cp_issue_i      (tp_cp_issue_i),
  .tp_cp_result_s2_i  (tp_cp_result_s2_i),
  .bypass_i           (tp_cp_issue_i.bypass),
  .local_ok_i         (local_ok),
  .freed_i            (freed),
  .au_staged_i        (au_cp_rsp_a2_i.staged)
);

bind tsd_store_buffer tsd_store_buffer_chk u_chk (
  .clk_i                   (clk_i),
  .rst_ni                  (rst_ni),
  .cp_sb_write_i           (cp_sb_write_i),
  .coalesce_i              (coalesce),
  .alloc_found_i           (alloc_found),
  .thread_none_i           (thread_none),
  .free_count_i            (free_count),
  .entry_i                 (entry_q),
  .mf_sb_done_i            (mf_sb_done_i),
  .tp_sb_perform_valid_s3_i(tp_sb_perform_valid_s3_i),
  .tp_sb_perform_idx_s3_i  (tp_sb_perform_idx_s3_i),
  .tp_sb_result_s2_i       (tp_sb_result_s2_i),
  .tp_sb_issue_i           (tp_sb_issue_i),
  .tp_sb_queued_pick_i     (tp_sb_queued_pick_i),
  .cp_sb_release_i         (cp_sb_release_i)
);

bind tsd_mshr_waiters tsd_mshr_waiters_chk #(
  .Waiters(Waiters)
) u_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .waiting_i    (waiting_q),
  .waiting_d_i  (waiting_d),
  .passed_i     (passed_q),
  .older_i      (older_q),
  .oldest_i     (oldest_q),
  .result_gone_i(result_gone),
  .result_slot_i(result_slot)
);
