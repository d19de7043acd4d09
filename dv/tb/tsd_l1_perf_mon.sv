// L1 perform record monitor

module tsd_l1_perf_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic        [   AgentW-1:0] agent_i,
    input perf_event_t [PerfSlots-1:0] l1_perf_i
);

  // Queue every valid slot of the cycle for the checker
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (l1_perf_i[slot].valid) begin
          perf_rec_t record;
          record.cycle = cycle;
          record.core  = agent_i;
          record.slot  = slot;
          record.perf  = l1_perf_i[slot];
          perf_queue.push_back(record);
        end
      end
    end
  end

endmodule
