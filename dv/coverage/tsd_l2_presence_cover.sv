// L2 presence cover points

module tsd_l2_presence_cover
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     notice_applied_i,
  input logic                     notice_cancelled_i,
  input logic                     notice_dropped_i,
  input l2_notice_t               mshr_notice_i,
  input l2_hold_t   [L2Mshrs-1:0] mshr_hold_i,
  input logic                     commit_acts_i,
  input bus_commit_t              commit_i,
  input logic                     victim_sel_two_i,
  input logic                     victim_empty_two_i,
  input l2_alloc_t                alloc_i
);

  logic notice_on_victim;
  logic notice_on_fill;

  // Sort the notices that an MSHR takes by the line they name
  always_comb begin
    notice_on_victim = 1'b0;
    notice_on_fill   = 1'b0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (mshr_notice_i.valid && mshr_hold_i[m].valid && mshr_hold_i[m].open) begin
        if (mshr_hold_i[m].victim_valid && (mshr_hold_i[m].victim_line == mshr_notice_i.line))
          notice_on_victim = 1'b1;
        if (mshr_hold_i[m].line == mshr_notice_i.line) notice_on_fill = 1'b1;
      end
    end
  end

  notice_applied: cover property (@(posedge clk_i) rst_ni && notice_applied_i);
  notice_cancelled: cover property (@(posedge clk_i) rst_ni && notice_cancelled_i);
  notice_dropped: cover property (@(posedge clk_i) rst_ni && notice_dropped_i);
  notice_on_mshr_victim: cover property (@(posedge clk_i) rst_ni && notice_on_victim);
  notice_on_line_filled: cover property (@(posedge clk_i) rst_ni && notice_on_fill);
  snarf_set_at_commit: cover property (@(posedge clk_i) rst_ni && commit_acts_i && commit_i.valid
                                       && !commit_i.killed && (commit_i.cmd == CMD_READ_SHARED)
                                       && (commit_i.snarf != '0));
  victim_empty_presence: cover property (@(posedge clk_i) rst_ni && victim_sel_two_i
                                         && victim_empty_two_i);
  back_invalidate_skipped: cover property (@(posedge clk_i) rst_ni && alloc_i.valid
                                           && (alloc_i.kind == L2_MSHR_MISS) && alloc_i.entry.valid
                                           && (alloc_i.entry.presence == '0));

endmodule
