// MSHR waiter order checker

module tsd_mshr_waiters_chk #(
    parameter int unsigned Waiters = 24
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [Waiters-1:0]              waiting_i,
    input logic [Waiters-1:0]              waiting_d_i,
    input logic [Waiters-1:0]              passed_i,
    input logic [Waiters-1:0][Waiters-1:0] older_i,
    input logic [Waiters-1:0]              oldest_i,
    input logic                            result_gone_i,
    input logic [Waiters-1:0]              result_slot_i
);

  logic [Waiters-1:0] self_older;
  logic [Waiters-1:0] eligible;
  logic [Waiters-1:0] oldest_expected;
  logic [Waiters-1:0] leaving;

  // Collect the diagonal of the age matrix
  always_comb begin
    for (int unsigned i = 0; i < Waiters; i++) begin
      self_older[i] = older_i[i][i];
    end
  end

  // Work out the oldest waiter not passed over from the registered order
  assign eligible = waiting_i & ~passed_i;

  always_comb begin
    for (int unsigned i = 0; i < Waiters; i++) begin
      oldest_expected[i] = eligible[i] && !(|(older_i[i] & eligible));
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

  // Pass over only waiters, and never every one of them
  a_passed_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (passed_i & ~waiting_i) == '0);

  a_one_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_i != '0) |-> (eligible != '0));

  // Remove a waiter only with a result of its own pass, never for lack of one
  assign leaving = waiting_i & ~waiting_d_i;

  a_leave_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (leaving != '0) |-> result_gone_i && (leaving == (result_slot_i & waiting_i)));

endmodule
