// L1 maintenance walker checker binding

bind tsd_l1 tsd_l1_maint_chk #(
    .Waiters(QueueSlots + SbEntries + 1)
) u_maint_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .regs_mt_req_i(regs_l1_maint_i),
    .mt_regs_done_o(l1_regs_maint_done_o),
    .mt_tp_pass_o(mt_tp_pass),
    .tp_mt_issue_i(tp_mt_issue),
    .tp_mt_result_valid_i(tp_mt_result_valid),
    .tp_mt_result_replay_i(tp_mt_result_replay),
    .tp_mt_result_target_i(tp_mt_result_target),
    .tp_mt_result_pos_i(tp_mt_result_pos),
    .s2_hit_i(u_tag_pipe.s2_look.hit),
    .s2_hit_way_i(u_tag_pipe.s2_look.hit_way),
    .mf_mt_done_i(mf_mt_done),
    .busy_q(u_maint.busy_q),
    .one_line_q(u_maint.one_line_q),
    .flight_q(u_maint.flight_q),
    .open_q(u_maint.open_q),
    .stale_q(u_maint.stale_q),
    .walk_waiting_i(u_mshr_waiters.waiting_q[QueueSlots+SbEntries]
                    && !u_mshr_waiters.passed_q[QueueSlots+SbEntries]),
    .tp_mf_alloc_s2_i(tp_mf_alloc_s2),
    .cp_tp_cand_i(cp_tp_cand),
    .cp_tp_bypass_i(cp_tp_bypass),
    .sb_tp_drain_i(sb_tp_drain)
);

bind tsd_l1 tsd_l1_walk_hold_chk u_walk_hold_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_l1_i),
    .s1_pass_i(u_tag_pipe.u_lookup.s1_pass_i),
    .s1_tag_row_plain_i(u_tag_pipe.u_lookup.s1_tag_row_plain),
    .s1_states_i(u_tag_pipe.u_lookup.s1_states),
    .s2_pass_i(u_tag_pipe.u_lookup.s2_q),
    .s2_cbo_i(u_tag_pipe.u_lookup.s2_cbo),
    .s2_look_i(u_tag_pipe.s2_look),
    .s2_line_lost_i(u_tag_pipe.u_decide.s2_walk_line_lost),
    .result_valid_i(tp_mt_result_valid),
    .result_replay_i(tp_mt_result_replay),
    .stale_i(u_maint.stale_q),
    .protect_i(au_tp_protect),
    .window_open_i(u_atomics.u_window.window_open),
    .cp_tp_cand_i(cp_tp_cand),
    .cp_tp_bypass_i(cp_tp_bypass),
    .sb_tp_drain_i(sb_tp_drain)
);
