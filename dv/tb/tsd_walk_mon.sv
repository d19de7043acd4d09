// Maintenance walk wait monitor

module tsd_walk_mon
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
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
    input logic                   s1_same_set_i
);

  bit          waiting;
  bit          walk_ahead;
  longint      started;
  int unsigned overtaken;

  // Count the walk's cycles, and those in which some pass waits for an MSHR
  always @(posedge clk_i) begin
    if (rst_ni && walk_busy_i) begin
      walk_busy_cycles[agent_i]++;
      if (waiters_i) walk_crowded_cycles[agent_i]++;
    end
  end

  // Publish the walk position, and count a miss that allocates in the cycle after a walk pass of
  // its set took an MSHR, so that it was in S1 while the walk pass was in S2
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_ahead = 1'b0;
    end else begin
      walk_position[agent_i] = walk_position_i;
      walk_busy[agent_i] = walk_busy_i;
      if (walk_ahead && tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge
          && (tp_mf_alloc_s2_i.req inside {MREQ_SHARED, MREQ_UNIQUE})) begin
        walk_miss_meets++;
      end
      if (tp_mf_alloc_s2_i.valid && (tp_mf_alloc_s2_i.target.kind == TGT_MAINT)) begin
        walk_clean_way[(longint'(agent_i)<<LineAddrW)|tp_mf_alloc_s2_i.line] = tp_mf_alloc_s2_i.way;
      end
      walk_ahead = tp_mf_alloc_s2_i.valid && (tp_mf_alloc_s2_i.target.kind == TGT_MAINT)
                && s1_same_set_i;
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
