// Maintenance walk wait monitor

module tsd_walk_mon
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic      [AgentW-1:0] agent_i,
    input logic                   walk_busy_i,
    input logic      [      10:0] walk_position_i,
    input logic                   walk_waiting_i,
    input logic                   waiters_i,
    input l1_alloc_t              tp_mf_alloc_s2_i,
    input logic                   s1_same_set_i,
    input tp_pass_t               s1_pass_i,
    input tp_pass_t               s2_pass_i,
    input logic                   s2_hit_i
);

  bit                          waiting;
  longint                      started;
  int unsigned                 overtaken;
  logic        [LineAddrW-1:0] s1_line;
  logic        [LineAddrW-1:0] s2_line;
  logic                        stale_meet;

  assign s1_line = line_of_word(s1_pass_i.word);
  assign s2_line = line_of_word(s2_pass_i.word);
  assign stale_meet = s1_pass_i.valid && s1_pass_i.walk && s2_pass_i.valid && s2_pass_i.walk &&
      !s2_hit_i && (s1_line == s2_line);

  // Count the walk's cycles, and those in which some pass waits for an MSHR
  always @(posedge clk_i) begin
    if (rst_ni && walk_busy_i) begin
      walk_busy_cycles[agent_i]++;
      if (waiters_i) walk_crowded_cycles[agent_i]++;
    end
  end

  // Publish the walk position and the way of every line the walk cleans. Count a core pass that
  // is in S1 while a walk pass of its set takes an MSHR in S2, and a walk pass in S1 whose line
  // is the stale tag of the way that the walk pass in S2 missed.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      walk_position[agent_i] = walk_position_i;
      walk_busy[agent_i] = walk_busy_i;
      if (tp_mf_alloc_s2_i.valid && (tp_mf_alloc_s2_i.target.kind == TGT_MAINT)) begin
        walk_clean_way[(longint'(agent_i)<<LineAddrW)|tp_mf_alloc_s2_i.line] = tp_mf_alloc_s2_i.way;
        if (s1_same_set_i) walk_miss_meets++;
      end
      if (stale_meet) walk_stale_meets++;
    end
  end

  // Time each stay of the walk in the waiter order and count the MSHRs others take meanwhile
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting = 1'b0;
    end else if (walk_waiting_i) begin
      if (!waiting) begin
        started   = cycle;
        overtaken = 0;
      end
      if (tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge
          && (tp_mf_alloc_s2_i.target.kind != TGT_MAINT)) begin
        overtaken++;
      end
      waiting = 1'b1;
    end else if (waiting) begin
      walk_waits[agent_i]++;
      if (cycle - started > walk_wait_longest[agent_i])
        walk_wait_longest[agent_i] = cycle - started;
      if (overtaken > walk_overtaken_most[agent_i]) walk_overtaken_most[agent_i] = overtaken;
      waiting = 1'b0;
    end
  end

endmodule
