// L2 bank load monitor

module tsd_l2_bank_mon
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      acts_i,
    input logic      kill_i,
    input logic      mshr_short_i,
    input l2_alloc_t alloc_i
);

  longint unsigned lookups;
  longint unsigned kills;
  longint unsigned mshr_kills;
  longint unsigned misses;
  longint unsigned victims_in_l1;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (acts_i) lookups++;
      if (acts_i && kill_i) kills++;
      if (acts_i && kill_i && mshr_short_i) mshr_kills++;
      if (alloc_i.valid && (alloc_i.kind == L2_MSHR_MISS)) begin
        misses++;
        if (alloc_i.entry.valid && alloc_i.entry.inl1) victims_in_l1++;
      end
    end
  end

  final begin
    $display("%s", $sformatf({"l2 load: bank %0d: %0d lookups, %0d killed, %0d of them for want ",
                              "of an MSHR, %0d misses, %0d with a victim marked in an L1"},
                             BankId, lookups, kills, mshr_kills, misses, victims_in_l1));
  end

endmodule
