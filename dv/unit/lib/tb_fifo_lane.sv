// FIFO test lane

module tb_fifo_lane #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Width = 16
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  int unsigned in_percent_i,
  input  int unsigned out_percent_i,
  output int unsigned passed_o,
  output int unsigned failed_o,
  output int unsigned popped_o
);
  import tsd_stim_pkg::*;
  localparam int unsigned StimStream = StreamLane + (Depth << 12) + (Width << 1);

  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;
  logic [Width-1:0] next_data;
  logic [Width-1:0] expected_q[$];
  logic             was_in_reset;
  logic             in_taken;

  tsd_fifo #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data)
  );

  // Record one check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed_o++;
    end else begin
      failed_o++;
      if (failed_o <= 10) begin
        $error("tb_fifo_lane %0dx%0d: %s", Depth, Width, what);
      end
    end
  endfunction

  initial begin
    passed_o     = 0;
    failed_o     = 0;
    popped_o     = 0;
    in_valid     = 1'b0;
    in_data      = '0;
    out_ready    = 1'b0;
    next_data    = Width'(stim_word(StimStream));
    was_in_reset = 1'b1;
  end

  // Score the handshakes at each edge
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q.delete();
      check(!in_ready && !out_valid, "port open in reset");
    end else begin
      if (out_valid && out_ready) begin
        if (expected_q.size() == 0) begin
          check(1'b0, "pop from an empty FIFO");
        end else begin
          check(out_data == expected_q[0],
                $sformatf("popped %h, expected %h", out_data, expected_q[0]));
          void'(expected_q.pop_front());
          popped_o++;
        end
      end
      if (in_valid && in_ready) begin
        check(expected_q.size() < Depth, "push into a full FIFO");
        expected_q.push_back(in_data);
      end
    end
  end

  // Drive the source and the sink after each edge. A refused push is held, and the first
  // cycle after reset always offers one.
  always @(posedge clk_i) begin
    in_taken = in_valid && in_ready;
    #1;
    if (!rst_ni) begin
      in_valid     <= 1'b0;
      out_ready    <= 1'b0;
      was_in_reset <= 1'b1;
    end else begin
      if (!in_valid || in_taken) begin
        if (was_in_reset || (stim_range(StimStream, 99) < in_percent_i)) begin
          in_valid  <= 1'b1;
          in_data   <= next_data;
          next_data <= next_data + 1'b1;
        end else begin
          in_valid <= 1'b0;
        end
      end
      out_ready    <= (stim_range(StimStream, 99) < out_percent_i);
      was_in_reset <= 1'b0;
    end
  end

endmodule
