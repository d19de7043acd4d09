// Slot reservation order checker

module tsd_slot_rsv_chk
  import tsd_pkg::*;
#(
  parameter int unsigned Agents = MaxCores
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic [       Agents-1:0]         valid_q,
  input logic [       Agents-1:0]         hand,
  input logic [       Agents-1:0]         seen,
  input logic [       Agents-1:0]         set,
  input logic [       Agents-1:0][SrcTagW:0] head_q,
  input logic [       Agents-1:0][(1 << SrcTagW)-1:0] queued_q,
  input logic [       Agents-1:0][Agents-1:0] before_q,
  input logic                             rsv_client_wait_o,
  input logic                             rsv_client_match_o
);

  for (genvar a = 0; a < Agents; a++) begin : g_agent
    // Keep the oldest recorded request in the head register
    a_head_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q[a][SrcTagW] == (queued_q[a] != '0));

    a_head_queued: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q[a][SrcTagW] |-> queued_q[a][head_q[a][SrcTagW-1:0]]);

    // Hand a reservation on only when it is free, and never beside a new one
    a_hand_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
      hand[a] |-> head_q[a][SrcTagW] && !set[a]);

    a_hand_taken: assert property (@(posedge clk_i) disable iff (!rst_ni)
      hand[a] |=> valid_q[a] && !queued_q[a][$past(head_q[a][SrcTagW-1:0])]);

    // Never hand a reservation on while its requester is broadcast, whose tag would win
    a_hand_not_seen: assert property (@(posedge clk_i) disable iff (!rst_ni)
      hand[a] |-> !seen[a]);

    // Never order a reservation before itself
    a_before_self: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !before_q[a][a]);
  end

  // Never hold a request back for the order while it holds the reservation
  a_wait_not_own: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsv_client_wait_o |-> !rsv_client_match_o);

endmodule
