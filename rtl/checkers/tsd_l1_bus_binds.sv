// L1 bus-side checker bindings

bind tsd_mshr_file tsd_mshr_file_chk #(
  .AgentId                (AgentId)
) u_chk (
  .clk_i                  (clk_i),
  .rst_ni                 (rst_ni),
  .mf_tp_lookup_s1_o      (mf_tp_lookup_s1_o),
  .tp_h4_lookup_store_s1_i(tp_h4_lookup_store_s1_i),
  .tp_mf_alloc_s2_i       (tp_mf_alloc_s2_i),
  .mf_tp_alloc_ready_o    (mf_tp_alloc_ready_o),
  .mf_cp_rsp_valid_o      (mf_cp_rsp_valid_o),
  .cp_mf_rsp_ready_i      (cp_mf_rsp_ready_i),
  .bus_l1_beat_i          (bus_l1_beat_i),
  .sp_h4_snoop_s1_i       (sp_h4_snoop_s1_i),
  .mf_sp_match_s1_o       (mf_sp_match_s1_o),
  .wb_mf_copy_pend_i      (wb_mf_copy_pend_i),
  .mf_h4_side_req_o       (mf_h4_side_req_o),
  .entry_i                (entry),
  .alloc_i                (alloc),
  .free_i                 (free),
  .rearm_i                (rearm),
  .count_i                (count_q),
  .base_i                 (base_q),
  .target_i               (target_q),
  .srv_valid_i            (srv_valid_q),
  .inst_valid_i           (u_install.inst_valid),
  .inst_idx_i             (u_install.inst_idx),
  .inst_state_i           (u_install.inst_state),
  .srv_step_i             (srv_step),
  .srv_merge_i            (srv_merge),
  .srv_idx_i              (srv_idx_q),
  .srv_pos_i              (srv_pos_q),
  .mf_au_op_o             (mf_au_op_o),
  .au_mf_ready_i          (au_mf_ready_i),
  .au_mf_result_a2_i      (au_mf_result_a2_i)
);

bind tsd_snoop_pipe tsd_snoop_pipe_chk u_chk (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .bus_l1_snoop_i     (bus_l1_snoop_i),
  .bus_l1_commit_i    (bus_l1_commit_i),
  .l1_bus_sresp_o     (l1_bus_sresp_o),
  .sp_wb_supply_o     (sp_wb_supply_o),
  .wb_sp_supply_busy_i(wb_sp_supply_busy_i),
  .final_valid_i      (final_q.valid),
  .s4_valid_i         (s4_q.valid),
  .s4_tid_i           (s4_q.tid),
  .window_kill_s1_i   (window_kill_s1)
);

bind tsd_wb_buffer tsd_wb_buffer_chk #(
  .AgentId(AgentId)
) u_chk (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .tp_wb_victim_s2_i   (tp_wb_victim_s2_i),
  .wb_tp_victim_ready_o(wb_tp_victim_ready_o),
  .sp_h4_snoop_s1_i    (sp_h4_snoop_s1_i),
  .wb_sp_match_s1_o    (wb_sp_match_s1_o),
  .sp_wb_supply_i      (sp_wb_supply_i),
  .wb_sp_supply_busy_o (wb_sp_supply_busy_o),
  .wb_h4_beat_o        (wb_h4_beat_o),
  .h4_wb_beat_ready_i  (h4_wb_beat_ready_i),
  .ent_q_i             (ent_q),
  .ent_d_i             (ent_d)
);

bind tsd_l1 tsd_l1_write_chk #(
  .AgentId(AgentId)
) u_write_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .bus_l1_commit_i(bus_l1_commit_i),
  .bus_l1_cmpl_i  (bus_l1_cmpl_i)
);

bind tsd_l1 tsd_l1_notice_chk #(
  .AgentId(AgentId)
) u_notice_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .l1_bus_req_o    (l1_bus_req_o),
  .l1_bus_sresp_o  (l1_bus_sresp_o),
  .bus_l1_commit_i (bus_l1_commit_i),
  .entry_i         (u_mshr_file.entry),
  .alloc_i         (u_mshr_file.alloc),
  .notice_bcast_i  (mf_tp_notice_bcast),
  .tp_mf_alloc_s2_i(tp_mf_alloc_s2),
  .mf_tp_install_i (mf_tp_install)
);

bind tsd_l1_bus_port tsd_l1_bus_port_chk u_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .entry_req_i   (entry_req),
  .bus_l1_grant_i(bus_l1_grant_i),
  .bus_l1_snoop_i(bus_l1_snoop_i),
  .l1_bus_req_i  (l1_bus_req_o),
  .ahead_q_i     (ahead_q),
  .asked_q_i     (asked_q),
  .retry_q_i     (retry_q),
  .cur_valid_q_i (cur_valid_q),
  .cur_idx_q_i   (cur_idx_q)
);

bind tsd_mshr_claims tsd_mshr_claims_chk #(
  .ClaimLimit(ClaimLimit)
) u_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .holder_i        (holder_q),
  .timer_i         (timer_q),
  .line_i          (line_q),
  .kept_i          (kept_q),
  .kept_line_i     (kept_line_q),
  .holder_d_i      (holder_d),
  .member_i        (member_q),
  .older_i         (older_q),
  .older_d_i       (older_d),
  .install_i       (mf_cl_install_i),
  .result_slot_i   (result_slot),
  .result_done_i   (result_done),
  .cp_result_i     (tp_cp_result_s2_i),
  .sb_result_i     (tp_sb_result_s2_i),
  .blocked_i       (cp_cl_blocked_i)
);
