// Round-robin arbiter test

module tb_rr_arb;
  import tsd_stim_pkg::*;

  localparam int unsigned N      = 5;
  localparam int unsigned Phases = 16;
  localparam int unsigned Cycles = 500;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] req;
  logic [N-1:0] prio;
  logic [N-1:0] gnt;
  logic         accept;

  int unsigned  last_granted;
  int unsigned  req_percent;
  int unsigned  accept_percent;
  int unsigned  prio_percent;
  int unsigned  passed;
  int unsigned  failed;
  int unsigned  accepted_count[N];

  tsd_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .req_i   (req),
    .prio_i  (prio),
    .gnt_o   (gnt),
    .accept_i(accept)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record one check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("tb_rr_arb: %s", what);
      end
    end
  endfunction

  // Reference choice: the first candidate after the last accepted grant, priority first
  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] requests,
                                                  input logic [N-1:0] priority_mask,
                                                  input int unsigned last);
    logic [N-1:0] candidates;
    int unsigned  index;
    candidates = ((requests & priority_mask) != '0) ? (requests & priority_mask) : requests;
    for (int unsigned step = 1; step <= N; step++) begin
      index = (last + step) % N;
      if (candidates[index]) begin
        return N'(1) << index;
      end
    end
    return '0;
  endfunction

  // Compare the grant with the reference at each edge
  always @(posedge clk) begin
    if (rst_n) begin
      check(gnt == expected_grant(req, prio, last_granted),
            $sformatf("req %b prio %b after %0d granted %b, expected %b", req, prio,
                      last_granted, gnt, expected_grant(req, prio, last_granted)));
      if (accept && (gnt != '0)) begin
        for (int unsigned i = 0; i < N; i++) begin
          if (gnt[i]) begin
            last_granted = i;
            accepted_count[i]++;
          end
        end
      end
    end else begin
      last_granted = N - 1;
    end
  end

  // Drive requests after each edge. A requester holds until its grant is accepted, then
  // drops or asks again at random.
  always @(posedge clk) begin
    logic [N-1:0] served;
    served = (accept && rst_n) ? gnt : '0;
    #1;
    if (!rst_n) begin
      req    <= '0;
      prio   <= '0;
      accept <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i] || served[i]) begin
          req[i] <= (stim_range(StreamBench, 99) < req_percent);
        end
      end
      prio   <= (stim_range(StreamBench, 99) < prio_percent) ? N'(stim_word(StreamBench)) : '0;
      accept <= (stim_range(StreamBench, 99) < accept_percent);
    end
  end

  initial begin
    passed       = 0;
    failed       = 0;
    last_granted = N - 1;
    req          = '0;
    prio         = '0;
    accept       = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      accepted_count[i] = 0;
    end

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    // Run phases of random load, each ending in a reset in the middle of traffic
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      req_percent    = stim_range(StreamTest, 100, 20);
      accept_percent = stim_range(StreamTest, 100, 20);
      prio_percent   = (phase % 2 == 0) ? 0 : stim_range(StreamTest, 60, 5);
      $display("tb_rr_arb: phase %0d, request %0d%%, accept %0d%%, priority %0d%%", phase,
               req_percent, accept_percent, prio_percent);
      repeat (stim_range(StreamTest, Cycles, Cycles / 2)) @(posedge clk);
      #3 rst_n = 1'b0;
      repeat (stim_range(StreamTest, 3, 1)) @(posedge clk);
      #3 rst_n = 1'b1;
    end
    repeat (10) @(posedge clk);

    for (int unsigned i = 0; i < N; i++) begin
      $display("tb_rr_arb: requester %0d accepted %0d grants", i, accepted_count[i]);
      check(accepted_count[i] > 100, $sformatf("requester %0d starved", i));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_rr_arb: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
