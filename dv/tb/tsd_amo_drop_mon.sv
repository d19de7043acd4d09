// Atomic drop monitor

module tsd_amo_drop_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [AgentW-1:0] agent_i,
    input logic              a2_valid_i,
    input logic              a2_drop_i
);

  // Count the cycles in which the pass in A2 is dropped to be replayed
  always @(posedge clk_i) begin
    if (rst_ni && a2_valid_i && a2_drop_i) a2_drop_cycles[agent_i]++;
  end

endmodule
