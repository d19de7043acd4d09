// AXI response ready checker

module tsd_axi_ready_chk (
  input logic clk_i,
  input logic rst_ni,
  input logic r_ready_i,
  input logic b_ready_i
);

  logic [2:0] r_stall_q;
  logic [2:0] b_stall_q;

  // Count the cycles each ready has been low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stall_q <= '0;
      b_stall_q <= '0;
    end else begin
      r_stall_q <= r_ready_i ? '0 : ((r_stall_q == 3'd7) ? r_stall_q : r_stall_q + 3'd1);
      b_stall_q <= b_ready_i ? '0 : ((b_stall_q == 3'd7) ? b_stall_q : b_stall_q + 3'd1);
    end
  end

  // Refuse AXI responses for at most three cycles in a row
  a_l2_r_stall: assert property (@(posedge clk_i) disable iff (!rst_ni) r_stall_q <= 3'd3);

  a_l2_b_stall: assert property (@(posedge clk_i) disable iff (!rst_ni) b_stall_q <= 3'd3);

endmodule
