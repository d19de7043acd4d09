// AXI4 write engine checker

module tsd_axi_write_chk (
  input logic clk_i,
  input logic rst_ni,
  input logic w_beat_push,
  input logic w_fifo_ready
);

  // Never push into a full beat queue, because output entries are reserved first
  a_w_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_beat_push |-> w_fifo_ready);

endmodule
