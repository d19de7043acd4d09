// Round-robin pick that holds its choice until the transfer ends

module tsd_l2_pick #(
    parameter int unsigned N = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] req_i,
    input  logic         ready_i,
    input  logic         keep_i,
    output logic [N-1:0] gnt_o
);

  logic         held_q;
  logic [N-1:0] owner_q;
  logic [N-1:0] pick;
  logic         moves;

  assign moves = (pick != '0) && (pick == gnt_o) && ready_i && !keep_i;

  tsd_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .prio_i  ('0),
      .gnt_o   (pick),
      .accept_i(moves)
  );

  assign gnt_o = held_q ? owner_q : pick;

  // Hold an offer that was not taken, or a transfer that continues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      owner_q <= '0;
    end else begin
      held_q  <= (gnt_o != '0) && (!ready_i || keep_i);
      owner_q <= gnt_o;
    end
  end

endmodule
