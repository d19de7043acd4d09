// Round-robin arbiter with a priority class

module tsd_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  input  logic [N-1:0] req_i,
  input  logic [N-1:0] prio_i,
  output logic [N-1:0] gnt_o,
  input  logic         accept_i
);

  logic [N-1:0] above_q;
  logic [N-1:0] prio_req;
  logic [N-1:0] candidates;
  logic [N-1:0] candidates_above;
  logic [N-1:0] pick_from;
  logic [N-1:0] gnt;

  // Let priority requesters win first
  assign prio_req   = req_i & prio_i;
  assign candidates = (prio_req != '0) ? prio_req : req_i;

  // Take the lowest candidate above the last accepted grant, else the lowest of all
  assign candidates_above = candidates & above_q;
  assign pick_from        = (candidates_above != '0) ? candidates_above : candidates;
  assign gnt              = pick_from & (~pick_from + 1'b1);
  assign gnt_o            = gnt;

  // Move the pointer past an accepted grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (accept_i && (gnt != '0)) begin
      above_q <= ~(gnt | (gnt - 1'b1));
    end
  end

endmodule
