// L1 maintenance walker checker binding

bind tsd_l1_maint tsd_l1_maint_chk u_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .regs_mt_req_i        (regs_mt_req_i),
    .mt_regs_done_o       (mt_regs_done_o),
    .mt_tp_pass_o         (mt_tp_pass_o),
    .tp_mt_issue_i        (tp_mt_issue_i),
    .tp_mt_result_valid_i (tp_mt_result_valid_i),
    .tp_mt_result_target_i(tp_mt_result_target_i),
    .mf_mt_done_i         (mf_mt_done_i),
    .busy_q               (busy_q),
    .flight_q             (flight_q),
    .open_q               (open_q)
);
