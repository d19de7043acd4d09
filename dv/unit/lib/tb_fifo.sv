// FIFO test

module tb_fifo;
  import tsd_stim_pkg::*;

  localparam int unsigned Lanes  = 3;
  localparam int unsigned Phases = 12;
  localparam int unsigned Cycles = 400;

  logic                          clk;
  logic                          rst_n;
  int unsigned                   in_percent;
  int unsigned                   out_percent;
  int unsigned                   lane_passed[Lanes];
  int unsigned                   lane_failed[Lanes];
  int unsigned                   lane_popped[Lanes];

  tb_fifo_lane #(
    .Depth(4),
    .Width(16)
  ) u_lane_4x16 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .in_percent_i (in_percent),
    .out_percent_i(out_percent),
    .passed_o     (lane_passed[0]),
    .failed_o     (lane_failed[0]),
    .popped_o     (lane_popped[0])
  );

  tb_fifo_lane #(
    .Depth(1),
    .Width(8)
  ) u_lane_1x8 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .in_percent_i (in_percent),
    .out_percent_i(out_percent),
    .passed_o     (lane_passed[1]),
    .failed_o     (lane_failed[1]),
    .popped_o     (lane_popped[1])
  );

  tb_fifo_lane #(
    .Depth(5),
    .Width(33)
  ) u_lane_5x33 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .in_percent_i (in_percent),
    .out_percent_i(out_percent),
    .passed_o     (lane_passed[2]),
    .failed_o     (lane_failed[2]),
    .popped_o     (lane_popped[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run phases of random load, each ending in a reset in the middle of traffic
  initial begin
    int unsigned passed;
    int unsigned failed;

    rst_n       = 1'b1;
    #1 rst_n    = 1'b0;
    in_percent  = 50;
    out_percent = 50;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    for (int unsigned phase = 0; phase < Phases; phase++) begin
      in_percent  = stim_range(StreamTest, 100, 10);
      out_percent = stim_range(StreamTest, 100, 10);
      $display("tb_fifo: phase %0d, push %0d%%, pop %0d%%", phase, in_percent, out_percent);
      repeat (stim_range(StreamTest, Cycles, Cycles / 2)) @(posedge clk);
      #3 rst_n = 1'b0;
      repeat (stim_range(StreamTest, 3, 1)) @(posedge clk);
      #3 rst_n = 1'b1;
    end
    repeat (20) @(posedge clk);

    passed = 0;
    failed = 0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      $display("tb_fifo: lane %0d popped %0d entries", l, lane_popped[l]);
      passed += lane_passed[l];
      failed += lane_failed[l];
      if (lane_popped[l] < 500) begin
        failed++;
        $error("tb_fifo: lane %0d moved only %0d entries", l, lane_popped[l]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fifo: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
