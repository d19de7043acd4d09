// Maintenance walk trace

module tsd_walk_trace
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic       [AgentW-1:0] agent_i,
    input logic                    result_valid_i,
    input logic                    result_replay_i,
    input logic [IndexW+WayW-1:0]  result_pos_i,
    input tp_pass_t                s2_pass_i,
    input tp_look_t                s2_look_i,
    input wait_e                   s2_wait_i,
    input logic                    s2_window_line_i,
    input logic                    s2_replayed_intent_i,
    input logic                    s2_changed_i,
    input tp_pass_t                s1_pass_i,
    input logic       [  Ways-1:0] s1_held_i,
    input logic       [  Ways-1:0] s1_protected_i,
    input logic       [  Ways-1:0] s1_cbo_tag_i,
    input logic                    s2_cbo_i,
    input l1_mshr_line_t [Mshrs-1:0] cbo_line_i
);

  bit                     enabled;
  bit                     streaks;
  int unsigned            agent;
  longint                 from;
  longint                 cycles;
  logic [Mshrs-1:0]       cbo_line_valid;

  int unsigned            streak;
  longint                 streak_seen;
  logic [IndexW+WayW-1:0] streak_pos;
  logic [Ways-1:0]        held_q;
  logic [Ways-1:0]        protected_q;
  logic [Ways-1:0]        cbo_tag_q;
  logic                   s2_cbo_q;
  logic [Mshrs-1:0]       cbo_line_valid_q;
  tp_pass_t               ahead_pass_q;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      cbo_line_valid[m] = cbo_line_i[m].valid;
    end
  end

  // Read the trace options once
  initial begin
    enabled = $value$plusargs("walk_trace=%d", agent);
    streaks = $test$plusargs("walk_streak");
    streak  = 0;
    if (!$value$plusargs("walk_trace_from=%d", from)) from = 0;
    cycles = 0;
  end

  // Print every maintenance pass in S2 and the hold terms of the pass in S1
  always @(posedge clk_i) begin
    cycles++;
    if (enabled && rst_ni && (agent_i == AgentW'(agent)) && (cycles >= from)) begin
      if (s2_pass_i.valid && (s2_pass_i.kind == PASS_MAINT)) begin
        $display("[%0d] walk %0d S2 line 0x%0x way %0d: hit %0b way %0d state %s held %0b mshr %0b window %0b intent %0b changed %0b wait %s result %0b replay %0b pos %0d",
                 cycles, agent_i, line_of_word(s2_pass_i.word), s2_pass_i.way, s2_look_i.hit,
                 s2_look_i.hit_way, s2_look_i.hit_state.name(), s2_look_i.hit_held,
                 s2_look_i.mshr_hit, s2_window_line_i, s2_replayed_intent_i, s2_changed_i,
                 s2_wait_i.name(), result_valid_i, result_replay_i, result_pos_i);
      end
      if (s1_pass_i.valid && (s1_pass_i.kind == PASS_MAINT)) begin
        $display("[%0d] walk %0d S1 line 0x%0x way %0d: held %b protected %b cbo tag %b s2 cbo %0b mshr cbo lines %b",
                 cycles, agent_i, line_of_word(s1_pass_i.word), s1_pass_i.way, s1_held_i,
                 s1_protected_i, s1_cbo_tag_i, s2_cbo_i, cbo_line_valid);
      end
    end
  end

  // Report a walk that replays on one position for long, in any L1
  always @(posedge clk_i) begin
    if (streaks && rst_ni && result_valid_i && s2_pass_i.walk) begin
      // Follow the lowest position that replays, since the walk only goes back to a lower one
      if ((streak != 0) && (cycles - streak_seen > 100)) begin
        streak = 0;
      end
      if (result_replay_i && (streak != 0) && (result_pos_i == streak_pos)) begin
        streak++;
        streak_seen = cycles;
      end else if (result_replay_i && ((streak == 0) || (result_pos_i < streak_pos))) begin
        streak_pos  = result_pos_i;
        streak      = 1;
        streak_seen = cycles;
      end else if (!result_replay_i && (result_pos_i == streak_pos)) begin
        streak = 0;
      end
      if ((streak == 300) || (streak == 3000)) begin
        $display("[%0d] walk %0d streak %0d at pos %0d line 0x%0x: hit %0b way %0d state %s held %0b mshr %0b window %0b intent %0b changed %0b wait %s",
                 cycles, agent_i, streak, result_pos_i, line_of_word(s2_pass_i.word),
                 s2_look_i.hit, s2_look_i.hit_way, s2_look_i.hit_state.name(),
                 s2_look_i.hit_held, s2_look_i.mshr_hit, s2_window_line_i,
                 s2_replayed_intent_i, s2_changed_i, s2_wait_i.name());
        $display("[%0d] walk %0d streak as it was in S1: held %b protected %b cbo tag %b s2 cbo %0b mshr cbo lines %b, S2 then %s op %s walk %0b line 0x%0x way %0d",
                 cycles, agent_i, held_q, protected_q, cbo_tag_q, s2_cbo_q, cbo_line_valid_q,
                 ahead_pass_q.kind.name(), ahead_pass_q.op.name(), ahead_pass_q.walk,
                 line_of_word(ahead_pass_q.word), ahead_pass_q.way);
      end
    end
    held_q           = s1_held_i;
    protected_q      = s1_protected_i;
    cbo_tag_q        = s1_cbo_tag_i;
    s2_cbo_q         = s2_cbo_i;
    cbo_line_valid_q = cbo_line_valid;
    ahead_pass_q     = s2_pass_i;
  end

endmodule
