// Register block checker binds

bind tsd_apb_regs tsd_apb_regs_chk u_apb_regs_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .apb_psel_i   (apb_psel_i),
  .apb_penable_i(apb_penable_i),
  .apb_pwrite_i (apb_pwrite_i),
  .apb_paddr_i  (apb_paddr_i),
  .apb_pwdata_i (apb_pwdata_i),
  .apb_pstrb_i  (apb_pstrb_i),
  .apb_prdata_o (apb_prdata_o),
  .apb_pready_o (apb_pready_o),
  .apb_pslverr_o(apb_pslverr_o),
  .regs_irq_o   (regs_irq_o),
  .status_q     (status_q),
  .irq_en_q     (irq_en_q),
  .count_q      (count_q),
  .write_count  (write_count)
);

bind tsd_err_log tsd_err_log_chk u_err_log_chk (
  .clk_i                         (clk_i),
  .rst_ni                        (rst_ni),
  .err_log_event_i               (err_log_event_i),
  .regs_log_clear_valid_i        (regs_log_clear_valid_i),
  .regs_log_clear_overflow_i     (regs_log_clear_overflow_i),
  .regs_log_clear_corrected_i    (regs_log_clear_corrected_i),
  .regs_log_clear_uncorrectable_i(regs_log_clear_uncorrectable_i),
  .valid_q                       (valid_q),
  .overflow_q                    (overflow_q),
  .corrected_q                   (corrected_q),
  .uncorrectable_q               (uncorrectable_q),
  .addr_q                        (addr_q)
);

bind tsd_maint tsd_maint_chk #(
  .NumCores(NumCores)
) u_maint_chk (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .regs_maint_start_i(regs_maint_start_i),
  .maint_regs_busy_o (maint_regs_busy_o),
  .maint_regs_done_o (maint_regs_done_o),
  .maint_l1_req_o    (maint_l1_req_o),
  .l1_maint_done_i   (l1_maint_done_i),
  .maint_l2_req_o    (maint_l2_req_o),
  .l2_maint_done_i   (l2_maint_done_i),
  .l1_pending_q      (l1_pending_q),
  .l2_pending_q      (l2_pending_q)
);
