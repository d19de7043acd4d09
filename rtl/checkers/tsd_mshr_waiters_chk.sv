// MSHR waiter order checker

module tsd_mshr_waiters_chk #(
    parameter int unsigned Waiters = 24
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [Waiters-1:0]              waiting_i,
    input logic [Waiters-1:0][Waiters-1:0] older_i,
    input logic [Waiters-1:0]              oldest_i
);

  logic [Waiters-1:0] self_older;
  logic [Waiters-1:0] oldest_expected;

  // Collect the diagonal of the age matrix
  always_comb begin
    for (int unsigned i = 0; i < Waiters; i++) begin
      self_older[i] = older_i[i][i];
    end
  end

  // Work out the oldest waiter from the registered order
  always_comb begin
    for (int unsigned i = 0; i < Waiters; i++) begin
      oldest_expected[i] = waiting_i[i] && !(|(older_i[i] & waiting_i));
    end
  end

  a_oldest_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_i == oldest_expected);

  // Check the order names exactly one oldest waiter
  a_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest_i));

  a_oldest_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest_i & ~waiting_i) == '0);

  a_oldest_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_i != '0) |-> (oldest_i != '0));

  a_not_own_elder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (self_older & waiting_i) == '0);

endmodule
