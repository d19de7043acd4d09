// Read line send checker

module tsd_mem_send_chk
  import tsd_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input bus_beat_t mem_bus_beat_o,
  input logic      bus_mem_beat_ready_i,
  input logic      send_queue_push,
  input logic      send_queue_ready,
  input logic      out_push,
  input logic      out_ready,
  input logic [2:0] send_used_q
);

  logic       beat_take;
  logic [2:0] beats_held_q;

  assign beat_take = mem_bus_beat_o.valid && bus_mem_beat_ready_i;

  // Never push into a full queue, because each is sized for every slot
  a_send_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_queue_push |-> send_queue_ready);

  a_send_beats: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> out_ready);

  // Count the beats held for the response channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_held_q <= '0;
    end else if (out_push || beat_take) begin
      beats_held_q <= beats_held_q + 3'(out_push) - 3'(beat_take);
    end
  end

  // Reserve output entries only for the beats on their way
  a_send_used: assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_used_q == beats_held_q + 3'(out_push));

endmodule
