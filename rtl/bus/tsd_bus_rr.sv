// Round-robin picker

module tsd_bus_rr #(
  parameter int unsigned Width = 9
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] req_i,
  input  logic             advance_i,
  input  logic [Width-1:0] winner_i,
  output logic [Width-1:0] grant_o
);

  logic [Width-1:0] above_last_q;
  logic [Width-1:0] above_last_d;
  logic [Width-1:0] masked_req;
  logic [Width-1:0] masked_below;
  logic [Width-1:0] plain_below;
  logic [Width-1:0] masked_pick;
  logic [Width-1:0] plain_pick;

  // Find the lowest request, first among those above the last winner
  assign masked_req = req_i & above_last_q;

  always_comb begin
    masked_below = '0;
    plain_below  = '0;
    for (int unsigned i = 1; i < Width; i++) begin
      masked_below[i] = masked_below[i-1] | masked_req[i-1];
      plain_below[i]  = plain_below[i-1] | req_i[i-1];
    end
  end

  assign masked_pick = masked_req & ~masked_below;
  assign plain_pick  = req_i & ~plain_below;
  assign grant_o     = (|masked_req) ? masked_pick : plain_pick;

  // Move the priority past the winner
  always_comb begin
    above_last_d = '0;
    for (int unsigned i = 1; i < Width; i++) begin
      above_last_d[i] = above_last_d[i-1] | winner_i[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_last_q <= '0;
    end else if (advance_i) begin
      above_last_q <= above_last_d;
    end
  end

endmodule
