// RAM wrapper and reset synchronizer test

module tb_ram;
  import tsd_stim_pkg::*;

  localparam int unsigned Cycles = 6000;

  logic        clk;
  logic        run;
  logic        rst_n;
  logic        rst_sync_n;
  int unsigned passed[7];
  int unsigned failed[7];
  int unsigned same_row[2];
  int unsigned sync_passed;
  int unsigned sync_failed;

  // Flop array, one macro column, padded columns, and stacked macros
  tb_ram_sp_lane #(
    .Depth(16),
    .Width(20)
  ) u_sp_flops (
    .clk_i   (clk),
    .run_i   (run),
    .passed_o(passed[0]),
    .failed_o(failed[0])
  );

  tb_ram_sp_lane #(
    .Depth(128),
    .Width(288)
  ) u_sp_data (
    .clk_i   (clk),
    .run_i   (run),
    .passed_o(passed[1]),
    .failed_o(failed[1])
  );

  tb_ram_sp_lane #(
    .Depth(64),
    .Width(100)
  ) u_sp_64 (
    .clk_i   (clk),
    .run_i   (run),
    .passed_o(passed[2]),
    .failed_o(failed[2])
  );

  tb_ram_sp_lane #(
    .Depth(512),
    .Width(40)
  ) u_sp_stack (
    .clk_i   (clk),
    .run_i   (run),
    .passed_o(passed[3]),
    .failed_o(failed[3])
  );

  tb_ram_sp_lane #(
    .Depth(128),
    .Width(64)
  ) u_sp_one (
    .clk_i   (clk),
    .run_i   (run),
    .passed_o(passed[4]),
    .failed_o(failed[4])
  );

  // Tag copy shape in macros, and a small one in flops
  tb_ram_1r1w_lane #(
    .Depth(128),
    .Width(108)
  ) u_1r1w_tags (
    .clk_i     (clk),
    .run_i     (run),
    .passed_o  (passed[5]),
    .failed_o  (failed[5]),
    .same_row_o(same_row[0])
  );

  tb_ram_1r1w_lane #(
    .Depth(16),
    .Width(12)
  ) u_1r1w_flops (
    .clk_i     (clk),
    .run_i     (run),
    .passed_o  (passed[6]),
    .failed_o  (failed[6]),
    .same_row_o(same_row[1])
  );

  tsd_reset_sync u_reset_sync (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record one synchronizer check
  function automatic void check_sync(input bit ok, input string what);
    if (ok) begin
      sync_passed++;
    end else begin
      sync_failed++;
      $error("tb_ram: %s", what);
    end
  endfunction

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    sync_passed = 0;
    sync_failed = 0;
    run         = 1'b0;

    // Assert the reset between edges and release it between edges. The reset starts high and
    // falls, because a synchronizer that starts random sees no edge from a reset low at time 0.
    $display("tb_ram: reset synchronizer");
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1;
    check_sync(rst_sync_n === 1'b0, "synchronized reset not asserted at once");
    for (int unsigned round = 0; round < 4; round++) begin
      repeat (2) @(posedge clk);
      #2 rst_n = 1'b1;
      @(posedge clk);
      #1 check_sync(rst_sync_n === 1'b0, "released after one edge");
      @(posedge clk);
      #1 check_sync(rst_sync_n === 1'b1, "not released after two edges");
      repeat (stim_range(StreamTest, 5)) @(posedge clk);
      #3 rst_n = 1'b0;
      #1 check_sync(rst_sync_n === 1'b0, "not asserted between edges");
    end
    rst_n = 1'b1;

    // Random traffic on every RAM shape
    $display("tb_ram: RAM wrappers, %0d cycles", Cycles);
    @(posedge clk);
    #1 run = 1'b1;
    repeat (Cycles) @(posedge clk);
    #1 run = 1'b0;
    repeat (3) @(posedge clk);

    total_passed = sync_passed;
    total_failed = sync_failed;
    for (int unsigned i = 0; i < 7; i++) begin
      $display("tb_ram: lane %0d checked %0d reads", i, passed[i] + failed[i]);
      total_passed += passed[i];
      total_failed += failed[i];
      if (passed[i] < 1000) begin
        total_failed++;
        $error("tb_ram: lane %0d checked too few reads", i);
      end
    end
    $display("tb_ram: reads of a row written on the same edge: %0d and %0d", same_row[0],
             same_row[1]);
    if ((same_row[0] == 0) || (same_row[1] == 0)) begin
      total_failed++;
      $error("tb_ram: read-during-write was not exercised");
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "tb_ram: %0d checks failed", total_failed);
    end
    $finish;
  end

endmodule
