// Wait monitor binds, L2 build

bind tsd_l2_lookup tsd_rsv_mon #(
    .Source(tsd_wait_pkg::RsvL2Base + BankId)
) u_rsv_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (mshr_want_two),
    .hold_kill_i(mshr_want_two && mshr_avail_two),
    .set_i      (rsv_set_two),
    .set_tag_i  (info_two.src_tag),
    .set_line_i (info_two.line),
    .set_agent_i(info_two.src),
    .done_i     (u_rsv.done != '0),
    .done_agent_i(stage_four_q.info.src),
    .snoop_i    (acts_two),
    .blocked_i  (mshr_want_two && !rsv_match_two && !rsv_set_two),
    .expire_i   (rsv_expire),
    .gone_i     (rsv_gone),
    .ended_i    (u_rsv.ended),
    .hand_i     (u_rsv.hand),
    .hand_head_i(u_rsv.head_q),
    .seen_i      (info_two.valid),
    .seen_agent_i(info_two.src),
    .seen_tag_i  (info_two.src_tag),
    .commit_i    (bus_lookup_commit_i),
    .defer_i     (mshr_want_two && rsv_own_two && mshr_avail_two)
);

bind tsd_bus_fabric tsd_id_mon #(
    .NumReq(NumReq)
) u_id_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .waiting_i  (u_arbiter.req_valid_a2_q & ~u_arbiter.grant_t_q),
    .granted_i  (u_arbiter.granted_a2),
    .ids_avail_i(ids_avail),
    .ids_busy_i (TxnIds - $countones(u_ids.free_q))
);
