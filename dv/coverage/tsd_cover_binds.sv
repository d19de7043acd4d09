// Cover point bindings

bind tsd_tag_pipe_decide tsd_tag_pipe_cover u_cover (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .s2_pass_i         (s2_pass_i),
  .s2_look_i         (s2_look),
  .s2_changed_now_i  (s2_changed_now),
  .s2_window_line_i  (s2_window_line),
  .s2_window_commit_i(s2_window_commit),
  .s2_blocked_i      ((s2_pass_i.kind != tsd_pipe_pkg::PASS_DRAIN)
                      && (s2_pass_i.kind != tsd_pipe_pkg::PASS_MAINT)
                      && cp_tp_blocked_i[{s2_pass_i.thread, s2_pass_i.qidx}]),
  .s2_outcome_i      (s2_outcome),
  .s2_alloc_i        (s2_alloc),
  .s2_merge_i        (s2_merge),
  .s2_window_replay_i(s2_window_replay),
  .s2_notice_replay_i(s2_notice_replay),
  .s1_valid_i        (s1_valid_i),
  .s1_bypassed_i     (s1_bypassed_i)
);

bind tsd_snoop_pipe tsd_snoop_pipe_cover u_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .snoop_s1_i      (snoop_s1_q),
  .own_s1_i        (own_s1),
  .hit_s1_i        (hit_s1),
  .hit_state_s1_i  (hit_state_s1),
  .mshr_kill_s1_i  (mf_sp_match_s1_i.kill),
  .wb_kill_s1_i    (wb_sp_match_s1_i.kill),
  .window_kill_s1_i(window_kill_s1),
  .s2_valid_i      (s2_q.valid),
  .s2_kill_i       (s2_q.kill),
  .s2_supply_i     (s2_q.supply),
  .supply_busy_s2_i(supply_busy_s2),
  .bus_l1_commit_i (bus_l1_commit_i),
  .commit_hit_s4_i (commit_hit_s4),
  .l1_bus_sresp_o  (l1_bus_sresp_o)
);

bind tsd_mshr_file tsd_mshr_file_cover #(
  .CountW($clog2(tsd_pkg::MshrTargets) + 1)
) u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .entry_i       (entry),
  .count_i       (count_q),
  .target_i      (target_q),
  .merge_i       (merge),
  .alloc_i       (tp_mf_alloc_s2_i),
  .notice_clear_i(notice_clear)
);

bind tsd_wb_buffer tsd_wb_buffer_cover #(
  .AgentId(AgentId)
) u_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .ent_q_i         (ent_q),
  .bus_l1_commit_i (bus_l1_commit_i),
  .sp_h4_snoop_s1_i(sp_h4_snoop_s1_i),
  .wb_sp_match_s1_o(wb_sp_match_s1_o)
);

bind tsd_core_port tsd_core_port_cover u_cover (
  .clk_i                 (clk_i),
  .rst_ni                (rst_ni),
  .accept_i              (accept),
  .core_l1_req_i         (core_l1_req_i),
  .req_well_formed_i     (req_well_formed),
  .sb_cp_empty_i         (sb_cp_empty_i),
  .sb_cp_sync_pending_i  (sb_cp_sync_pending_i),
  .store_held_i          ((core_l1_req_i.op == tsd_pkg::OP_STORE) && (|req_line_dep)),
  .fence_sticky_error_i  (u_rsp.local_take && u_rsp.local_q.clear_sticky
                          && u_rsp.sticky_err_q[u_rsp.local_q.thread]),
  .release_sticky_error_i(u_rsp.rsp_sticky),
  .bypass_held_i         (accept && bypass_ready[req_thread]
                          && (core_l1_req_i.op == tsd_pkg::OP_LOAD) && !core_l1_req_i.rl
                          && (|same_line[req_thread]))
);

bind tsd_atomics tsd_atomics_cover #(
  .WindowBits(1 + tsd_pkg::LineAddrW + tsd_pkg::WayW + tsd_atomics_pkg::WindowCountW)
) u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .a2_valid_i    (a2_valid_q),
  .a2_kind_i     (a2_q.kind),
  .a2_from_mshr_i(a2_q.from_mshr),
  .a2_sc_ok_i    (a2_q.sc_ok),
  .a1_drop_i     (a1_drop),
  .a2_drop_i     (a2_drop),
  .window_i      (u_window.window_q),
  .sc_busy_i     (u_window.sc_busy_i),
  .block_kill_i  ({u_window.block_q[3].kill, u_window.block_q[2].kill, u_window.block_q[1].kill,
                   u_window.block_q[0].kill}),
  .resv_i        (u_window.resv_q),
  .resv_clear_i  (u_window.resv_clear),
  .done_i        (u_window.done_i),
  .cp_au_req_i   (u_window.cp_au_req_i),
  .reopen_any_i  (u_window.done_i.valid && u_window.done_i.open && u_window.done_i.set_resv
                  && (u_window.cfg_au_i.lrsc_window != '0))
);

bind tsd_l1 tsd_l1_cover #(
  .WaitW(tsd_l1_bus_pkg::WaitW)
) u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .cand_i           (u_tag_pipe.u_select.cand),
  .s1_pass_i        (u_tag_pipe.u_select.s1_q),
  .s2_pass_i        (u_tag_pipe.s2_pass),
  .pend_wr_i        (u_tag_pipe.u_select.au_tp_pend_wr_i),
  .fill_state_wr_i  (u_tag_pipe.mf_tp_state_wr_i),
  .pass_state_wr_i  (u_tag_pipe.s2_state_wr),
  .snoop_state_wr_i (u_tag_pipe.sp_tp_state_wr_i),
  .bank_wait_i      (u_bus_port.wait_q),
  .response_wait_i  (u_mshr_file.u_respond.rsp_wait_q),
  .maint_wait_i     (u_maint.wait_q),
  .da_out_s2_i      (da_tp_out_s2),
  .load_respond_s2_i(u_tag_pipe.s2_respond),
  .snoop_s1_i       (u_snoop_pipe.snoop_s1_q),
  .snoop_kill_s1_i  (u_snoop_pipe.kill_s1),
  .snoop_valid_s2_i (u_snoop_pipe.s2_q.valid),
  .snoop_line_s2_i  (u_snoop_pipe.s2_q.line),
  .snoop_kill_s2_i  (u_snoop_pipe.s2_q.kill),
  .snoop_supply_s2_i(u_snoop_pipe.s2_q.supply),
  .supply_busy_s2_i (u_snoop_pipe.supply_busy_s2),
  .snoop_valid_s3_i (u_snoop_pipe.s3_q.valid),
  .snoop_line_s3_i  (u_snoop_pipe.s3_q.line),
  .snoop_kill_s3_i  (u_snoop_pipe.s3_q.held_kill),
  .snoop_valid_s4_i (u_snoop_pipe.s4_q.valid),
  .snoop_line_s4_i  (u_snoop_pipe.s4_q.line),
  .snoop_kill_s4_i  (u_snoop_pipe.s4_q.held_kill),
  .protect_i        (au_sp_protect),
  .mshr_i           (u_mshr_file.entry),
  .pass_changes_s2_i(u_tag_pipe.s2_state_wr.valid || u_tag_pipe.s2_perform
                     || (u_tag_pipe.s2_atomic_go && !u_tag_pipe.s2_sc_fail)),
  .pass_replay_s2_i (u_tag_pipe.s2_pass.valid
                     && (u_tag_pipe.u_decide.s2_outcome == tsd_pipe_pkg::OUT_REPLAY)),
  .sb_entry_i       (u_tag_pipe.sb_tp_entry_i),
  .load_older_i     (u_tag_pipe.cp_tp_sb_older_i)
);

bind tsd_bus_fabric tsd_bus_fabric_cover #(
  .NumCores(NumCores)
) u_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .l1_bus_beat_i  (l1_bus_beat_i),
  .mem_bus_beat_i (mem_bus_beat_i),
  .l1_bus_sresp_i (l1_bus_sresp_i),
  .mem_bus_sresp_i(mem_bus_sresp_i),
  .bus_snoop_o    (bus_snoop_o),
  .bus_commit_o   (bus_commit_o),
  .bus_cmpl_o     (bus_cmpl_o),
  .ids_avail_i    (ids_avail),
  .granted_i      (u_arbiter.granted_a2),
  .aged_i         (u_arbiter.aged_q)
);

bind tsd_axi_read tsd_axi_cover u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .read_beat_i (axi_read_rsp_i.r_valid && read_axi_req_o.r_ready),
  .read_resp_i (axi_read_rsp_i.r.resp),
  .read_user_i (axi_read_rsp_i.r.user),
  .write_beat_i(1'b0),
  .write_user_i('0),
  .write_done_i(1'b0),
  .write_resp_i(2'b00),
  .apb_select_i(1'b0)
);

bind tsd_axi_write tsd_axi_cover u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .read_beat_i (1'b0),
  .read_resp_i (2'b00),
  .read_user_i ('0),
  .write_beat_i(write_axi_req_o.w_valid && axi_write_rsp_i.w_ready),
  .write_user_i(write_axi_req_o.w.user),
  .write_done_i(axi_write_rsp_i.b_valid && write_axi_req_o.b_ready),
  .write_resp_i(axi_write_rsp_i.b.resp),
  .apb_select_i(1'b0)
);

bind tsd_apb_regs tsd_axi_cover u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .read_beat_i (1'b0),
  .read_resp_i (2'b00),
  .read_user_i ('0),
  .write_beat_i(1'b0),
  .write_user_i('0),
  .write_done_i(1'b0),
  .write_resp_i(2'b00),
  .apb_select_i(apb_psel_i)
);
