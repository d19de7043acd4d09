// Wait monitor binds, bus-only build

bind tsd_mem_port tsd_rsv_mon #(
    .Source(tsd_wait_pkg::RsvMemRead)
) u_rd_rsv_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (rd_want_t),
    .hold_kill_i(rd_want_t && (rd_free_q != '0)),
    .set_i      (rd_rsv_set_t),
    .set_tag_i  (bus_mem_snoop_i.src_tag),
    .set_line_i (bus_mem_snoop_i.line),
    .set_agent_i(bus_mem_snoop_i.src),
    .done_i     (u_rd_rsv.done != '0),
    .done_agent_i(bus_mem_commit_i.src),
    .snoop_i    (snoop_rd_t),
    .blocked_i  (rd_want_t && !rd_rsv_match_t && !rd_rsv_set_t),
    .expire_i   (rd_rsv_expire),
    .gone_i     (rd_rsv_gone),
    .ended_i    (u_rd_rsv.ended),
    .hand_i     (u_rd_rsv.hand),
    .hand_head_i(u_rd_rsv.head_q),
    .seen_i      (bus_mem_snoop_i.valid),
    .seen_agent_i(bus_mem_snoop_i.src),
    .seen_tag_i  (bus_mem_snoop_i.src_tag),
    .commit_i    (bus_mem_commit_i),
    .defer_i     (rd_want_t && rd_rsv_own_t && (rd_free_count != '0))
);

bind tsd_mem_port tsd_rsv_mon #(
    .Source(tsd_wait_pkg::RsvMemWrite)
) u_wr_rsv_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (wr_want_t),
    .hold_kill_i(wr_want_t && (wr_free_q != '0)),
    .set_i      (wr_rsv_set_t),
    .set_tag_i  (bus_mem_snoop_i.src_tag),
    .set_line_i (bus_mem_snoop_i.line),
    .set_agent_i(bus_mem_snoop_i.src),
    .done_i     (u_wr_rsv.done != '0),
    .done_agent_i(bus_mem_commit_i.src),
    .snoop_i    (snoop_wr_t),
    .blocked_i  (wr_want_t && !wr_rsv_match_t && !wr_rsv_set_t),
    .expire_i   (wr_rsv_expire),
    .gone_i     (wr_rsv_gone),
    .ended_i    (u_wr_rsv.ended),
    .hand_i     (u_wr_rsv.hand),
    .hand_head_i(u_wr_rsv.head_q),
    .seen_i      (bus_mem_snoop_i.valid),
    .seen_agent_i(bus_mem_snoop_i.src),
    .seen_tag_i  (bus_mem_snoop_i.src_tag),
    .commit_i    (bus_mem_commit_i),
    .defer_i     (wr_want_t && wr_rsv_own_t && (wr_free_count != '0))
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

bind tsd_mem_port tsd_rsv_trace #(
    .Agents(RsvAgents),
    .SlotW (SlotW),
    .FreeW (FreeW),
    .HoldsW(HoldsW)
) u_rd_rsv_trace (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .snoop_i        (snoop_rd_t),
    .snoop_agent_i  (bus_mem_snoop_i.src),
    .snoop_tid_i    (bus_mem_snoop_i.tid),
    .snoop_tag_i    (bus_mem_snoop_i.src_tag),
    .snoop_line_i   (bus_mem_snoop_i.line),
    .set_i          (rd_rsv_set_t),
    .take_i         (rd_take_t),
    .take_slot_i    (rd_pick_t),
    .want_i         (rd_want_t),
    .match_i        (rd_rsv_match_t),
    .own_i          (rd_rsv_own_t),
    .free_i         (rd_free_count),
    .holds_i        (rd_rsv_holds),
    .drop_i         (rd_drop_c),
    .drop_slot_i    (stage_c.slot),
    .done_i         (rd_done),
    .done_slot_i    (send_slot_q),
    .rsv_done_i     (u_rd_rsv.done != '0),
    .commit_i       (bus_mem_commit_i.valid),
    .commit_killed_i(bus_mem_commit_i.killed),
    .commit_rd_i    (stage_c.rd),
    .commit_agent_i (bus_mem_commit_i.src),
    .held_i         (u_rd_rsv.hold),
    .expire_i       (rd_rsv_expire),
    .gone_i         (rd_rsv_gone)
);
