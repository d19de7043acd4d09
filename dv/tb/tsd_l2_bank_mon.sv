// L2 bank load monitor

module tsd_l2_bank_mon
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
  import tsd_dv_pkg::cycle;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      acts_i,
    input logic      kill_i,
    input logic      mshr_short_i,
    input l2_alloc_t alloc_i,
    input logic [L2Mshrs-1:0] mshr_free_i,
    input logic [L2Mshrs-1:0] mshr_bi_go_i,
    input logic [L2Mshrs-1:0] mshr_rd_go_i,
    input logic [L2Mshrs-1:0] mshr_done_i,
    input logic held_i,
    input logic victim_taken_i,
    input logic mshr_want_i,
    input logic rsv_own_i
);

  longint unsigned lookups;
  longint unsigned kills;
  longint unsigned mshr_kills;
  longint unsigned misses;
  longint unsigned victims_in_l1;

  // The same over the measured window, with the life of each MSHR in steps
  longint unsigned window_cycles;
  longint unsigned window_lookups;
  longint unsigned window_mshr_kills;
  longint unsigned window_busy;
  longint unsigned window_done;
  longint unsigned window_to_bi;
  longint unsigned window_bis;
  longint unsigned window_to_rd;
  longint unsigned window_rds;
  longint unsigned window_life;
  longint          born[L2Mshrs];
  longint unsigned window_kills;
  longint unsigned window_held_kills;
  longint unsigned window_victim_kills;
  longint unsigned window_want_kills;
  longint unsigned window_spare_kills;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (acts_i) lookups++;
      if (acts_i && kill_i) kills++;
      if (acts_i && kill_i && mshr_short_i) mshr_kills++;
      if (alloc_i.valid && (alloc_i.kind == L2_MSHR_MISS)) begin
        misses++;
        if (alloc_i.entry.valid && (alloc_i.entry.presence != '0)) victims_in_l1++;
      end
      for (int m = 0; m < L2Mshrs; m++) begin
        if (mshr_free_i[m]) born[m] = -1;
        else if (born[m] < 0) born[m] = cycle;
      end
      if (tsd_dv_pkg::perf_window) begin
        window_cycles++;
        if (acts_i) window_lookups++;
        if (acts_i && kill_i && mshr_short_i) window_mshr_kills++;
        if (acts_i && kill_i) window_kills++;
        if (acts_i && kill_i && held_i) window_held_kills++;
        if (acts_i && kill_i && victim_taken_i) window_victim_kills++;
        if (acts_i && kill_i && mshr_want_i) window_want_kills++;
        if (acts_i && kill_i && mshr_want_i && !mshr_short_i && !rsv_own_i) window_spare_kills++;
        for (int m = 0; m < L2Mshrs; m++) begin
          if (!mshr_free_i[m]) window_busy++;
          if (born[m] >= 0 && mshr_bi_go_i[m]) begin
            window_to_bi += cycle - born[m];
            window_bis++;
          end
          if (born[m] >= 0 && mshr_rd_go_i[m]) begin
            window_to_rd += cycle - born[m];
            window_rds++;
          end
          if (born[m] >= 0 && mshr_done_i[m]) begin
            window_life += cycle - born[m];
            window_done++;
          end
        end
      end
    end
  end

  initial begin
    for (int m = 0; m < L2Mshrs; m++) born[m] = -1;
  end

  final begin
    if (window_cycles != 0) begin
      $display("%s", $sformatf({"l2 window: bank %0d: %0d cycles, %0d lookups, %0d killed for ",
                                "want of an MSHR, %0.1f MSHRs busy, %0d done, mean life %0.1f, ",
                                "BackInvalidate handed on at %0.1f, AXI read at %0.1f"},
                               BankId, window_cycles, window_lookups, window_mshr_kills,
                               real'(window_busy) / real'(window_cycles), window_done,
                               real'(window_life) / real'((window_done != 0) ? window_done : 1),
                               real'(window_to_bi) / real'((window_bis != 0) ? window_bis : 1),
                               real'(window_to_rd) / real'((window_rds != 0) ? window_rds : 1)));
      $display("l2 window: bank %0d: %0d kills, %0d on a held line, %0d on a taken victim, %0d wanting an MSHR, %0d of them kept for a reservation",
               BankId, window_kills, window_held_kills, window_victim_kills, window_want_kills,
               window_spare_kills);
    end
    $display("%s", $sformatf({"l2 load: bank %0d: %0d lookups, %0d killed, %0d of them for want ",
                              "of an MSHR, %0d misses, %0d with a victim marked in an L1"},
                             BankId, lookups, kills, mshr_kills, misses, victims_in_l1));
  end

endmodule
