// Bus fabric checker binding

bind tsd_bus_fabric tsd_bus_fabric_chk #(
  .NumCores(NumCores)
) u_chk (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .l1_bus_req_i        (l1_bus_req_i),
  .bus_l1_grant_o      (bus_l1_grant_o),
  .l1_bus_sresp_i      (l1_bus_sresp_i),
  .l1_bus_beat_i       (l1_bus_beat_i),
  .bus_l1_beat_ready_o (bus_l1_beat_ready_o),
  .mem_bus_req_i       (mem_bus_req_i),
  .mem_bus_next_i      (mem_bus_next_i),
  .bus_mem_grant_o     (bus_mem_grant_o),
  .mem_bus_sresp_i     (mem_bus_sresp_i),
  .mem_bus_beat_i      (mem_bus_beat_i),
  .bus_mem_beat_ready_o(bus_mem_beat_ready_o),
  .mem_bus_cmpl_i      (mem_bus_cmpl_i),
  .bus_snoop_o         (bus_snoop_o),
  .bus_commit_o        (bus_commit_o),
  .bus_beat_o          (bus_beat_o),
  .bus_cmpl_o          (bus_cmpl_o),
  .ids_free_i          (u_ids.free_q),
  .ids_next_valid_i    (u_ids.next_valid_q),
  .arb_aged_i          (u_arbiter.aged_q),
  .arb_older_i         (u_arbiter.older_q),
  .order_kill_t3_i     (u_order.order_window_kill_t3_o)
);
