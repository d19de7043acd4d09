// Shared L2 agent checker

module tsd_l2_chk
  import tsd_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input bus_req_t  mem_bus_req_o,
    input bus_req_t  mem_bus_next_o,
    input logic      bus_mem_grant_i,
    input bus_beat_t mem_bus_beat_o,
    input logic      bus_mem_beat_ready_i,
    input logic      l2_top_sweep_o
);

  // Hold the request until its grant
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_req_o.valid && !bus_mem_grant_i |=> $stable(
      mem_bus_req_o
  ));

  // Queue the next request behind the head, and move it up at the head's grant
  a_next_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_next_o.valid |-> mem_bus_req_o.valid);

  a_next_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_next_o.valid && !bus_mem_grant_i |=> $stable(
      mem_bus_next_o
  ));

  a_next_moves_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_next_o.valid && bus_mem_grant_i |=> mem_bus_req_o == $past(
      mem_bus_next_o
  ));

  a_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_mem_grant_i |-> mem_bus_req_o.valid);

  // Hold a beat until taken, and send a line's two beats back to back
  a_beat_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_beat_o.valid && !bus_mem_beat_ready_i |=> $stable(
      mem_bus_beat_o
  ));

  a_beat_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_beat_o.valid && bus_mem_beat_ready_i && !mem_bus_beat_o.beat |=>
      mem_bus_beat_o.valid && mem_bus_beat_o.beat &&
      (mem_bus_beat_o.tid == $past(
      mem_bus_beat_o.tid
  )));

  // End the sweep once and for all
  a_sweep_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !l2_top_sweep_o |=> !l2_top_sweep_o);

endmodule
