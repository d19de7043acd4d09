// Wait monitor binds, bus-only build

bind tsd_mem_port tsd_rsv_mon #(
    .Source(tsd_wait_pkg::RsvMemRead)
) u_rd_rsv_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (rd_want_t),
    .hold_kill_i(rd_want_t && (rd_free_q != '0)),
    .set_i      (rd_rsv_set_t),
    .set_agent_i(bus_mem_snoop_i.src),
    .done_i     (rd_rsv_done_c),
    .done_agent_i(bus_mem_commit_i.src),
    .expire_i   (4'($countones(rd_rsv_expire))),
    .gone_i     (4'($countones(u_rd_rsv.gone)))
);

bind tsd_mem_port tsd_rsv_mon #(
    .Source(tsd_wait_pkg::RsvMemWrite)
) u_wr_rsv_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .want_i     (wr_want_t),
    .hold_kill_i(wr_want_t && (wr_free_q != '0)),
    .set_i      (wr_rsv_set_t),
    .set_agent_i(bus_mem_snoop_i.src),
    .done_i     (wr_rsv_done_c),
    .done_agent_i(bus_mem_commit_i.src),
    .expire_i   (4'($countones(wr_rsv_expire))),
    .gone_i     (4'($countones(u_wr_rsv.gone)))
);

bind tsd_bus_fabric tsd_id_mon #(
    .NumReq(NumReq)
) u_id_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .waiting_i  (u_arbiter.req_valid_a2_q & ~u_arbiter.grant_t_q),
    .granted_i  (u_arbiter.granted_a2),
    .ids_avail_i(ids_avail)
);
