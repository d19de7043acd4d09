// Monitor binds

module tsd_tb_binds;

  bind tsd_l1 tsd_l1_perf_mon u_perf_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .agent_i  (AgentId),
      .l1_perf_i(l1_perf_o)
  );

  bind tsd_l1 tsd_merge_mon u_merge_mon (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .agent_i        (AgentId),
      .l1_bus_req_i   (l1_bus_req_o),
      .bus_l1_snoop_i (bus_l1_snoop_i),
      .l1_bus_sresp_i (l1_bus_sresp_o),
      .bus_l1_commit_i(bus_l1_commit_i),
      .bus_l1_cmpl_i  (bus_l1_cmpl_i),
      .l1_perf_i      (l1_perf_o)
  );

  bind tsd_l1 tsd_walk_mon u_walk_mon (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .agent_i         (AgentId),
      .walk_busy_i     (u_maint.busy_q),
      .walk_position_i (11'(u_maint.pos_q)),
      .walk_waiting_i  (u_mshr_waiters.waiting_q[QueueSlots+SbEntries]
                        && !u_mshr_waiters.passed_q[QueueSlots+SbEntries]),
      .waiters_i       (|u_mshr_waiters.waiting_q),
      .tp_mf_alloc_s2_i(tp_mf_alloc_s2),
      .s1_same_set_i   (u_tag_pipe.s1_pass.valid && (u_tag_pipe.s1_pass.kind != PASS_MAINT)
                        && (u_tag_pipe.s1_set == u_tag_pipe.s2_set)),
      .s1_pass_i       (u_tag_pipe.u_lookup.s1_pass),
      .s2_pass_i       (u_tag_pipe.u_lookup.s2_q),
      .s2_hit_i        (u_tag_pipe.u_lookup.s2_look_q.hit)
  );

  bind tsd_l1 tsd_walk_trace u_walk_trace (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .agent_i             (AgentId),
      .result_valid_i      (u_tag_pipe.u_decide.tp_mt_result_valid_o),
      .result_replay_i     (u_tag_pipe.u_decide.tp_mt_result_replay_o),
      .result_pos_i        (u_tag_pipe.u_decide.tp_mt_result_pos_o),
      .s2_pass_i           (u_tag_pipe.u_decide.s2_pass_i),
      .s2_look_i           (u_tag_pipe.u_decide.s2_look),
      .s2_wait_i           (u_tag_pipe.u_decide.s2_wait),
      .s2_window_line_i    (u_tag_pipe.u_decide.s2_window_line),
      .s2_replayed_intent_i(u_tag_pipe.u_decide.s2_replayed_intent_q),
      .s2_changed_i        (u_tag_pipe.u_decide.s2_look.changed
                            || u_tag_pipe.u_decide.s2_changed_now),
      .s1_pass_i           (u_tag_pipe.u_lookup.s1_pass),
      .s1_held_i           (u_tag_pipe.u_lookup.s1_held),
      .s1_protected_i      (u_tag_pipe.u_lookup.s1_protected),
      .s1_cbo_tag_i        (u_tag_pipe.u_lookup.s1_cbo_tag),
      .s2_cbo_i            (u_tag_pipe.u_lookup.s2_cbo),
      .cbo_line_i          (u_mshr_file.mf_tp_cbo_line_o)
  );

  bind tsd_l1 tsd_bound_mon u_bound_mon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .agent_i          (AgentId),
      .tp_cp_result_s2_i(tp_cp_result_s2),
      .tp_sb_result_s2_i(tp_sb_result_s2),
      .held_off_s2_i    (u_tag_pipe.u_decide.s2_held_off),
      .install_i        (mf_tp_install),
      .s2_mshr_idx_i    (u_tag_pipe.u_decide.s2_look.mshr_idx),
      .claim_holder_i   (u_tag_pipe.u_decide.u_claims.holder_d),
      .claim_kept_i     (u_tag_pipe.u_decide.u_claims.kept_q),
      .claim_wake_i     (u_tag_pipe.u_decide.u_claims.wake_q),
      .bus_l1_commit_i  (bus_l1_commit_i),
      .entry_waiting_i  (u_bus_port.entry_want),
      .entry_granted_i  ({BusEntries{bus_l1_grant_i}}
                         & (BusEntries'(1) << bus_l1_snoop_i.src_tag)),
      .waiting_i        (u_mshr_waiters.waiting_q),
      .passed_i         (u_mshr_waiters.passed_q),
      .lapse_end_i      (u_mshr_waiters.lapse_end),
      .tp_mf_alloc_s2_i (tp_mf_alloc_s2)
  );

  bind tsd_l1 tsd_line_trace_mon u_line_trace_mon (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .agent_i            (AgentId),
      .s2_pass_i          (u_tag_pipe.u_lookup.s2_q),
      .s2_look_i          (u_tag_pipe.u_decide.s2_look),
      .s2_outcome_i       (u_tag_pipe.u_decide.s2_outcome),
      .s2_wait_i          (u_tag_pipe.u_decide.s2_wait),
      .s2_alloc_i         (u_tag_pipe.u_decide.s2_alloc),
      .s2_merge_i         (u_tag_pipe.u_decide.s2_merge),
      .s2_upgrade_i       (u_tag_pipe.u_decide.s2_upgrade),
      .s2_cbo_alloc_i     (u_tag_pipe.u_decide.s2_cbo_alloc),
      .s2_held_off_i      (u_tag_pipe.u_decide.s2_held_off),
      .tp_state_wr_i      (u_tag_pipe.s2_state_wr),
      .sp_state_wr_i      (sp_tp_state_wr),
      .mf_state_wr_i      (mf_tp_state_wr),
      .tp_wb_victim_s2_i  (tp_wb_victim_s2),
      .l1_bus_req_i       (l1_bus_req_o),
      .bus_l1_snoop_i     (bus_l1_snoop_i),
      .l1_bus_sresp_i     (l1_bus_sresp_o),
      .bus_l1_commit_i    (bus_l1_commit_i),
      .l1_bus_beat_i      (l1_bus_beat_o),
      .bus_l1_beat_ready_i(bus_l1_beat_ready_i),
      .bus_l1_beat_i      (bus_l1_beat_i),
      .l1_perf_i          (l1_perf_o)
  );

  bind tsd_l1 tsd_cbo_notice_mon u_cbo_notice_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .agent_i  (AgentId),
      .entry_i  (u_mshr_file.entry),
      .install_i(mf_tp_install)
  );

  bind tsd_atomics tsd_lr_passed_mon u_lr_passed_mon (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cp_req_i        (cp_au_req_i),
      .done_i          (done),
      .done_from_mshr_i(a2_q.from_mshr),
      .done_tag_i      (a2_q.tag),
      .window_open_i   (u_window.window_open)
  );

  bind tsd_l1 tsd_amo_drop_mon u_amo_drop_mon (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .agent_i   (AgentId),
      .a2_valid_i(u_atomics.a2_valid_q),
      .a2_drop_i (u_atomics.a2_drop)
  );

  bind tsd_bus_fabric tsd_hot_line_mon #(
      .NumCores(NumCores)
  ) u_hot_line_mon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .answer_valid_t3_i(u_window.stage_valid_q[2]),
      .answer_src_t3_i  (u_window.entry_t3.src),
      .agent_sresp_i    (agent_sresp),
      .order_kill_t3_i  (u_order.order_window_kill_t3_o),
      .bus_commit_i     (bus_commit_o)
  );

  bind tsd_bus_fabric tsd_fabric_mon u_fabric_mon (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bus_commit_i(bus_commit_o),
      .bus_beat_i  (bus_beat_o)
  );

endmodule
