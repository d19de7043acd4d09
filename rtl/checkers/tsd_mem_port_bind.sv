// Memory port checker bind

bind tsd_mem_port tsd_mem_port_chk u_mem_port_chk (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .mem_bus_req_o       (mem_bus_req_o),
  .bus_mem_snoop_i     (bus_mem_snoop_i),
  .mem_bus_sresp_o     (mem_bus_sresp_o),
  .bus_mem_commit_i    (bus_mem_commit_i),
  .mem_bus_beat_o      (mem_bus_beat_o),
  .bus_mem_beat_ready_i(bus_mem_beat_ready_i),
  .mem_bus_cmpl_o      (mem_bus_cmpl_o),
  .mem_axi_req_o       (mem_axi_req_o),
  .axi_mem_rsp_i       (axi_mem_rsp_i),
  .ar_push             (ar_push),
  .ar_queue_ready      (ar_queue_ready),
  .wq_push             (wq_push),
  .wq_ready            (wq_ready),
  .rd_take_t           (rd_take_t),
  .rd_want_t           (rd_want_t),
  .rd_rsv_own_t        (rd_rsv_own_t),
  .rd_free_count       (rd_free_count),
  .rd_rsv_holds        (rd_rsv_holds),
  .rd_rsv_ahead        (rd_rsv_ahead),
  .wr_take_t           (wr_take_t),
  .wr_want_t           (wr_want_t),
  .wr_rsv_own_t        (wr_rsv_own_t),
  .wr_free_count       (wr_free_count),
  .wr_rsv_holds        (wr_rsv_holds),
  .wr_rsv_ahead        (wr_rsv_ahead)
);

bind tsd_axi_write tsd_axi_write_chk u_axi_write_chk (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .w_beat_push (w_beat_push),
  .w_fifo_ready(w_fifo_ready)
);

bind tsd_mem_send tsd_mem_send_chk u_mem_send_chk (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .mem_bus_beat_o      (mem_bus_beat_o),
  .bus_mem_beat_ready_i(bus_mem_beat_ready_i),
  .send_queue_push     (send_queue_push),
  .send_queue_ready    (send_queue_ready),
  .out_push            (out_push),
  .out_ready           (out_ready),
  .send_used_q         (send_used_q)
);

bind tsd_slot_rsv tsd_slot_rsv_chk #(
  .Agents(Agents)
) u_slot_rsv_chk (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .valid_q           (valid_q),
  .hand              (hand),
  .seen              (seen),
  .set               (set),
  .head_q            (head_q),
  .queued_q          (queued_q),
  .before_q          (before_q),
  .rsv_client_wait_o (rsv_client_wait_o),
  .rsv_client_match_o(rsv_client_match_o)
);
