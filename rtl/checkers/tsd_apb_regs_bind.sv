// Register block checker bind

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
