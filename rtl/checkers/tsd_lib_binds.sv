// Library and data array checker binds

bind tsd_fifo tsd_fifo_chk #(
  .Depth(Depth),
  .Width(Width)
) u_fifo_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .in_valid_i (in_valid_i),
  .in_ready_o (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_o(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_o (out_data_o)
);

bind tsd_rr_arb tsd_rr_arb_chk #(
  .N(N)
) u_rr_arb_chk (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .req_i   (req_i),
  .prio_i  (prio_i),
  .gnt_o   (gnt_o),
  .accept_i(accept_i)
);

bind tsd_data_array tsd_data_array_chk u_data_array_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .tp_da_rd_s0_i   (tp_da_rd_s0_i),
  .tp_da_sel_s1_i  (tp_da_sel_s1_i),
  .da_tp_out_s2_o  (da_tp_out_s2_o),
  .tp_da_wr_s3_i   (tp_da_wr_s3_i),
  .h4_da_side_req_i(h4_da_side_req_i),
  .da_h4_side_gnt_o(da_h4_side_gnt_o),
  .da_h4_side_rsp_o(da_h4_side_rsp_o),
  .da_l1_err_o       (da_l1_err_o),
  .l1_da_err_ready_i (l1_da_err_ready_i),
  .regs_da_inj_i     (regs_da_inj_i),
  .da_regs_inj_done_o(da_regs_inj_done_o)
);
