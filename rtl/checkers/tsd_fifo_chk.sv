// FIFO checker

module tsd_fifo_chk #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Width = 8
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic             in_ready_o,
  input logic [Width-1:0] in_data_i,
  input logic             out_valid_o,
  input logic             out_ready_i,
  input logic [Width-1:0] out_data_o
);

  logic [Width-1:0]  expected_q[$];
  logic [Width-1:0]  expected_head;
  int unsigned       expected_count;
  logic              push;
  logic              pop;
  logic              after_reset_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Mark the cycles after the first edge out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset_q <= 1'b0;
    end else begin
      after_reset_q <= 1'b1;
    end
  end

  // Keep a reference queue of accepted entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (pop && (expected_q.size() != 0)) begin
        void'(expected_q.pop_front());
      end
      if (push) begin
        expected_q.push_back(in_data_i);
      end
    end
  end

  always_comb begin
    expected_count = expected_q.size();
    expected_head  = (expected_q.size() != 0) ? expected_q[0] : '0;
  end

  // Refused pushes are held by the source
  a_push_held : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i)
  ) else $error("tsd_fifo_chk: refused push was dropped or changed");

  // No push is taken when full
  a_no_push_full : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    in_ready_o |-> (expected_count < Depth)
  ) else $error("tsd_fifo_chk: ready with %0d entries", expected_count);

  // A push is refused only when full or in the first cycle after reset
  a_ready_unless_full : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    after_reset_q && (expected_count < Depth) |-> in_ready_o
  ) else $error("tsd_fifo_chk: not ready with %0d entries", expected_count);

  // No pop when empty
  a_valid_unless_empty : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == (expected_count != 0)
  ) else $error("tsd_fifo_chk: out_valid_o %0b with %0d entries", out_valid_o, expected_count);

  // Entries leave in push order
  a_order : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (out_data_o == expected_head)
  ) else $error("tsd_fifo_chk: out_data_o %0h, expected %0h", out_data_o, expected_head);

  // An offered entry stays until taken
  a_pop_held : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o)
  ) else $error("tsd_fifo_chk: offered entry was withdrawn or changed");

endmodule
