// Bus fabric reset from unknown state

module tb_fabric_reset_x;
  import tsd_pkg::*;

  localparam int unsigned NumCores = 8;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned WatchCycles = 64;

  logic                       clk;
  logic                       rst_n;

  bus_req_t    [NumCores-1:0] l1_bus_req;
  logic        [NumCores-1:0] bus_l1_grant;
  bus_sresp_t  [NumCores-1:0] l1_bus_sresp;
  bus_beat_t   [NumCores-1:0] l1_bus_beat;
  logic        [NumCores-1:0] bus_l1_beat_ready;
  bus_req_t                   mem_bus_req;
  bus_req_t                   mem_bus_next;
  logic                       bus_mem_grant;
  bus_sresp_t                 mem_bus_sresp;
  bus_beat_t                  mem_bus_beat;
  logic                       bus_mem_beat_ready;
  bus_cmpl_t                  mem_bus_cmpl;
  bus_snoop_t                 bus_snoop;
  bus_commit_t                bus_commit;
  bus_beat_t                  bus_beat;
  bus_cmpl_t                  bus_cmpl;

  int unsigned                passed;
  int unsigned                failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Keep the default size, so the same instance takes the RTL or the netlist
  tsd_bus_fabric u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .l1_bus_req_i        (l1_bus_req),
      .bus_l1_grant_o      (bus_l1_grant),
      .l1_bus_sresp_i      (l1_bus_sresp),
      .l1_bus_beat_i       (l1_bus_beat),
      .bus_l1_beat_ready_o (bus_l1_beat_ready),
      .mem_bus_req_i       (mem_bus_req),
      .mem_bus_next_i      (mem_bus_next),
      .bus_mem_grant_o     (bus_mem_grant),
      .mem_bus_sresp_i     (mem_bus_sresp),
      .mem_bus_beat_i      (mem_bus_beat),
      .bus_mem_beat_ready_o(bus_mem_beat_ready),
      .mem_bus_cmpl_i      (mem_bus_cmpl),
      .bus_snoop_o         (bus_snoop),
      .bus_commit_o        (bus_commit),
      .bus_beat_o          (bus_beat),
      .bus_cmpl_o          (bus_cmpl)
  );

  // Gather the control outputs. The kill flag counts only with its valid, because the RTL leaves
  // it unknown on an idle cycle after reset.
  function automatic logic [2*NumCores+6:0] control_outputs();
    return {
      bus_l1_grant,
      bus_l1_beat_ready,
      bus_mem_grant,
      bus_mem_beat_ready,
      bus_snoop.valid,
      bus_commit.valid,
      bus_commit.valid & bus_commit.killed,
      bus_beat.valid,
      bus_cmpl.valid
    };
  endfunction

  // Count one check
  task automatic check(input string name, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_fabric_reset_x: %s", name);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;

    // Hold every valid low and leave the payloads unknown
    l1_bus_req = 'x;
    l1_bus_sresp = 'x;
    l1_bus_beat = 'x;
    mem_bus_req = 'x;
    mem_bus_next = 'x;
    mem_bus_sresp = 'x;
    mem_bus_beat = 'x;
    mem_bus_cmpl = 'x;
    for (int unsigned a = 0; a < NumCores; a++) begin
      l1_bus_req[a].valid   = 1'b0;
      l1_bus_sresp[a].valid = 1'b0;
      l1_bus_beat[a].valid  = 1'b0;
    end
    mem_bus_req.valid = 1'b0;
    mem_bus_next.valid = 1'b0;
    mem_bus_sresp.valid = 1'b0;
    mem_bus_beat.valid = 1'b0;
    mem_bus_cmpl.valid = 1'b0;

    // Start with the reset unknown, then assert it
    rst_n = 1'bx;
    $display("tb_fabric_reset_x: registers and reset start unknown");
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    $display("tb_fabric_reset_x: %0d cycles in reset, control outputs %b", ResetCycles,
             control_outputs());
    check("a control output is unknown in reset", !$isunknown(control_outputs()));

    // Release the reset and watch the control outputs
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < WatchCycles; c++) begin
      @(negedge clk);
      if ($isunknown(control_outputs())) begin
        check($sformatf(
              "a control output is unknown %0d cycles after reset: %b", c + 1, control_outputs()),
              1'b0);
      end else if (c == WatchCycles - 1) begin
        check("control outputs known after reset", 1'b1);
      end
    end
    $display("tb_fabric_reset_x: watched %0d cycles after reset", WatchCycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fabric_reset_x: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
