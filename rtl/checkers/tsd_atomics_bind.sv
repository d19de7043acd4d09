// Atomics unit checker binding

bind tsd_atomics tsd_atomics_chk u_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .tp_au_claim_s2_i(tp_au_claim_s2_i),
  .tp_au_op_s2_i   (tp_au_op_s2_i),
  .entry_valid_i   (entry_valid),
  .entry_sc_ok_i   (entry.sc_ok),
  .entry_open_i    (entry.open),
  .entry_thread_i  (entry_op.thread),
  .entry_line_i    (entry_line),
  .resv_i          (resv),
  .opening_i       (opening),
  .protect_i       (protect),
  .block_i         (au_tp_block_o),
  .pend_wr_i       (au_tp_pend_wr_o),
  .da_wr_i         (au_da_wr_a2_o),
  .entry_from_mshr_i(entry_from_mshr),
  .a2_mshr_i       (au_mf_result_a2_o.valid),
  .cp_req_i        (cp_au_req_i),
  .done_tag_i      (a2_q.tag),
  .window_open_i   (u_window.window_open)
);
