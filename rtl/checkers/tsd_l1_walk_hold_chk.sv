// L1 walk hold checker

module tsd_l1_walk_hold_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
#(
    parameter int unsigned IdleSlack = 16
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input tsd_cfg_t                         cfg_i,
    input tp_pass_t                         s1_pass_i,
    input logic        [       TagRowW-1:0] s1_tag_row_plain_i,
    input line_state_e [          Ways-1:0] s1_states_i,
    input tp_pass_t                         s2_pass_i,
    input logic                             s2_cbo_i,
    input tp_look_t                         s2_look_i,
    input logic                             s2_line_lost_i,
    input logic                             result_valid_i,
    input logic                             result_replay_i,
    input logic        [               1:0] stale_i,
    input au_protect_t [ThreadsPerCore-1:0] protect_i,
    input logic        [ThreadsPerCore-1:0] window_open_i,
    input cp_cand_t    [ThreadsPerCore-1:0] cp_tp_cand_i,
    input cp_bypass_t                       cp_tp_bypass_i,
    input sb_drain_t                        sb_tp_drain_i
);

  localparam int unsigned IdleW = 18;

  logic                             s1_walk;
  logic        [        IndexW-1:0] s1_set;
  logic        [          TagW-1:0] s1_way_tag;
  logic        [     LineAddrW-1:0] s2_line;
  logic                             s1_set_match;
  logic                             s1_tag_match;
  logic                             held_by_walk;
  logic                             core_offer;
  logic                             held_replay;
  logic        [         IdleW-1:0] idle_q;
  au_protect_t [ThreadsPerCore-1:0] protect_q;
  logic                             s2_core_q;
  logic                             line_lost;

  // Find a walk pass in S1 whose own way the walk pass in S2 holds as a CBO of its line
  assign s1_walk = s1_pass_i.valid && (s1_pass_i.kind == PASS_MAINT) && s1_pass_i.walk;
  assign s1_set = set_of_word(s1_pass_i.word);

  assign s1_way_tag = s1_tag_row_plain_i[s1_pass_i.way*TagW+:TagW];
  assign s2_line = line_of_word(s2_pass_i.word);

  assign s1_set_match = set_of_line(s2_line) == s1_set;
  assign s1_tag_match = s1_way_tag == tag_of_line(s2_line);
  assign held_by_walk = s1_walk && s2_cbo_i && s2_pass_i.walk && s1_set_match && s1_tag_match
                     && (s1_states_i[s1_pass_i.way] != LS_I);

  // Find a core pass offered at S0
  always_comb begin
    core_offer = cp_tp_bypass_i.valid || sb_tp_drain_i.valid;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      core_offer = core_offer || cp_tp_cand_i[t].valid;
    end
  end

  // Keep the protected lines of the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      protect_q <= '0;
    end else begin
      protect_q <= protect_i;
    end
  end

  // Count idle cycles, with no core offer, no window opened and no protected line changed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (core_offer || (window_open_i != '0) || (protect_i != protect_q)) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // Keep whether the pass that left S2 last cycle came from a core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_core_q <= 1'b0;
    end else begin
      s2_core_q <= s2_pass_i.valid && (s2_pass_i.kind != PASS_MAINT);
    end
  end

  assign line_lost = s2_pass_i.valid && (s2_pass_i.kind == PASS_MAINT) && s2_pass_i.walk
                  && s2_line_lost_i;

  // Find a current walk result that replays on a held way with no MSHR of its line
  assign held_replay = result_valid_i && (stale_i == '0) && result_replay_i && s2_pass_i.walk
                    && s2_look_i.hit && s2_look_i.hit_held && !s2_look_i.mshr_hit;

  // Another walk position never holds a walk pass. A set has one valid way per line, and a walk
  // pass counts as a CBO in S2 only when it hit its own way.
  a_walk_held_by_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_by_walk)
  else
    $error(
        "tsd_l1_walk_hold_chk: walk pass of way %0d held by the walk pass of line 0x%0x in S2",
        $sampled(
            s1_pass_i.way
        ),
        $sampled(
            s2_line
        )
    );

  // A walk pass replays for the pass ahead of it only when a core pass dropped the fill of its
  // way. Walk passes write no tag, so no chain of walk passes can hold the walk.
  a_walk_lost_behind_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_lost |-> s2_core_q)
  else
    $error(
        "tsd_l1_walk_hold_chk: walk pass of way %0d lost its line behind a maintenance pass",
        $sampled(
            s2_pass_i.way
        )
    );

  // On an idle L1 only a forward-progress window holds a way without an MSHR of its line, and it
  // closes within its length
  a_walk_held_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_replay |-> (idle_q <= IdleW'(cfg_i.lrsc_window) + IdleW'(IdleSlack)))
  else
    $error(
        "tsd_l1_walk_hold_chk: walk pass held on line 0x%0x with no MSHR after %0d idle cycles",
        $sampled(
            s2_line
        ),
        $sampled(
            idle_q
        )
    );

endmodule
