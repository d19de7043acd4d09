// L2 monitor binds

bind tsd_l2 tsd_l2_load_mon u_load_mon (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mem_bus_req_i   (mem_bus_req_o),
    .mem_bus_next_i  (mem_bus_next_o),
    .bus_mem_grant_i (bus_mem_grant_i),
    .bus_mem_snoop_i (bus_mem_snoop_i),
    .bus_mem_commit_i(bus_mem_commit_i),
    .bank_req_valid_i(u_mem.bank_req_valid),
    .bank_req_taken_i(bank_req_ready)
);

bind tsd_l2_bank tsd_l2_bank_mon #(
    .BankId(BankId)
) u_load_mon (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .acts_i      (u_lookup.acts_two),
    .kill_i      (u_lookup.kill_two),
    .mshr_short_i(u_lookup.needs_mshr_two && !u_lookup.mshr_avail_two),
    .alloc_i     (alloc),
    .mshr_free_i (u_mshr.free),
    .mshr_bi_go_i(u_mshr.entry_bi_go),
    .mshr_rd_go_i(u_mshr.entry_rd_go),
    .mshr_done_i (u_mshr.entry_done),
    .held_i      (u_lookup.held_two),
    .victim_taken_i(u_lookup.victim_taken_two),
    .mshr_want_i (u_lookup.mshr_want_two),
    .rsv_own_i   (u_lookup.rsv_own_two)
);
