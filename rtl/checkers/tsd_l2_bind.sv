// Shared L2 checker binds

bind tsd_l2 tsd_l2_chk u_l2_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .mem_bus_req_o       (mem_bus_req_o),
    .mem_bus_next_o      (mem_bus_next_o),
    .bus_mem_grant_i     (bus_mem_grant_i),
    .mem_bus_beat_o      (mem_bus_beat_o),
    .bus_mem_beat_ready_i(bus_mem_beat_ready_i),
    .l2_top_sweep_o      (l2_top_sweep_o)
);

bind tsd_l2_axi tsd_axi_ready_chk u_axi_ready_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .r_ready_i(l2_axi_req_o.r_ready),
  .b_ready_i(l2_axi_req_o.b_ready)
);

bind tsd_l2_bank tsd_l2_bank_chk #(
    .BankId(BankId)
) u_bank_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .bus_bank_snoop_i     (bus_bank_snoop_i),
    .bank_bus_sresp_o     (bank_bus_sresp_o),
    .bus_bank_commit_i    (bus_bank_commit_i),
    .bank_bus_req_o       (bank_bus_req_o),
    .bus_bank_req_ready_i (bus_bank_req_ready_i),
    .bank_bus_beat_o      (bank_bus_beat_o),
    .bus_bank_beat_ready_i(bus_bank_beat_ready_i),
    .bank_bus_cmpl_o      (bank_bus_cmpl_o),
    .bus_bank_cmpl_ready_i(bus_bank_cmpl_ready_i),
    .bank_mem_rd_o        (bank_mem_rd_o),
    .mem_bank_rd_ready_i  (mem_bank_rd_ready_i),
    .bank_mem_wr_o        (bank_mem_wr_o),
    .mem_bank_wr_ready_i  (mem_bank_wr_ready_i),
    .sweep                (sweep),
    .tag_wr_q             (tag_wr_q),
    .mshr_hold            (mshr_hold),
    .mshr_alloc           (alloc),
    .hitq_count           (hitq_count),
    .data_rd              (data_rd),
    .data_wr_fire         (data_wr_fire),
    .data_wr_way          (data_wr_way),
    .commit_acts          (u_lookup.u_commit.acts_four),
    .commit_hit           (u_lookup.stage_four_q.hit),
    .commit_cmd           (u_lookup.u_commit.info_four.cmd),
    .pick_three           (u_lookup.stage_three_q),
    .pick_way_three       (u_lookup.victim_way_three),
    .pass_four            (u_lookup.stage_four_q)
);

bind tsd_l2_bank tsd_l2_walk_chk u_walk_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .regs_bank_maint_i     (regs_bank_maint_i),
    .bank_regs_maint_done_o(bank_regs_maint_done_o),
    .bank_mem_wr_o         (bank_mem_wr_o),
    .mem_bank_wr_ready_i   (mem_bank_wr_ready_i),
    .mem_bank_wrsp_i       (mem_bank_wrsp_i),
    .sweep                 (sweep),
    .walk_slot_busy        (walk_slot_busy),
    .walk_pass             (walk_pass),
    .walk_retry            (walk_retry),
    .walk_active           (u_walk.active_q),
    .walk_decide           (u_lookup.stage_two_q.walk && !u_lookup.walk_retry_two),
    .walk_decide_set       (u_lookup.set_two),
    .walk_decide_way       (u_lookup.stage_two_q.way),
    .mshr_hold             (mshr_hold)
);

bind tsd_l2_bank tsd_inclusion_l2_chk #(
    .BankId(BankId)
) u_inclusion_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sweep_i    (sweep),
    .sweep_set_i(u_tags.sweep_set_q),
    .tag_wr_i   (tag_wr_q),
    .mshr_hold_i(mshr_hold)
);

bind tsd_l1 tsd_inclusion_l1_chk #(
    .AgentId(AgentId)
) u_inclusion_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tag_wr_i(tp_sp_tag_wr),
    .state_i (u_tag_pipe.u_line_state.state_q)
);
