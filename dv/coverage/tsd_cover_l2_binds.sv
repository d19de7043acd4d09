// L2 cover point bindings

bind tsd_l2_bank tsd_l2_presence_cover u_presence_cover (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .notice_applied_i  (u_lookup.u_commit.notice_to_array),
  .notice_cancelled_i(((u_lookup.notice_cancel & u_lookup.notice_slot) != '0)
                      || (u_lookup.notice_one_q && u_lookup.cancel_one)
                      || (u_lookup.stage_two_q.notice && u_lookup.cancel_two)
                      || (u_lookup.stage_three_q.notice && u_lookup.cancel_three)),
  .notice_dropped_i  (u_lookup.notice_drop),
  .mshr_notice_i     (mshr_notice),
  .mshr_hold_i       (mshr_hold),
  .commit_acts_i     (u_lookup.u_commit.acts_four),
  .commit_i          (bus_bank_commit_i),
  .victim_sel_two_i  (u_lookup.victim_sel_two),
  .victim_empty_two_i((u_lookup.class_free == '0) && (u_lookup.class_outside != '0)),
  .alloc_i           (alloc)
);
