// Tag pipeline cover points

`include "tsd_cover_bins.svh"

// One collector for every instance, since the coverage writer keeps the bins of a covergroup
// of one module instance only
package tsd_tag_pipe_cover_pkg;
  import tsd_pkg::*;

  typedef enum logic [3:0] {
    EVENT_LOAD   = 4'd0,
    EVENT_STORE  = 4'd1,
    EVENT_AMO    = 4'd2,
    EVENT_LR     = 4'd3,
    EVENT_SC     = 4'd4,
    EVENT_CLEAN  = 4'd5,
    EVENT_FLUSH  = 4'd6,
    EVENT_INVAL  = 4'd7,
    EVENT_ZERO   = 4'd8,
    EVENT_OTHER  = 4'd15
  } event_e;

  class collector;
    // Line state x processor event
    covergroup cg_processor_event with function sample(line_state_e pass_state,
                                                       event_e pass_event, logic pass_decided);
      state: coverpoint pass_state iff (pass_decided) {
        `TSD_LINE_STATE_BINS
      }
      event_kind: coverpoint pass_event iff (pass_decided) {
        bins load = {EVENT_LOAD};
        bins store = {EVENT_STORE};
        bins amo = {EVENT_AMO};
        bins lr = {EVENT_LR};
        bins sc = {EVENT_SC};
        bins cbo_clean = {EVENT_CLEAN};
        bins cbo_flush = {EVENT_FLUSH};
        bins cbo_inval = {EVENT_INVAL};
        bins cbo_zero = {EVENT_ZERO};
      }
      state_x_event: cross state, event_kind;
    endgroup

    // Eviction by victim state
    covergroup cg_eviction with function sample(line_state_e victim_state, logic allocated);
      victim: coverpoint victim_state iff (allocated) {
        `TSD_STABLE_STATE_BINS
      }
    endgroup

    function new();
      cg_processor_event = new;
      cg_eviction = new;
    endfunction
  endclass

  collector collect = new;

endpackage

module tsd_tag_pipe_cover
  import tsd_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_tag_pipe_cover_pkg::*;
(
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic       clk_i,
  input logic       rst_ni,
  input tp_pass_t   s2_pass_i,
  input tp_look_t   s2_look_i,
  input logic       s2_changed_now_i,
  input logic       s2_window_line_i,
  input logic       s2_window_commit_i,
  input logic       s2_blocked_i,
  input logic [1:0] s2_outcome_i,
  input logic       s2_alloc_i,
  input logic       s2_merge_i,
  input logic       s2_window_replay_i,
  input logic       s2_notice_replay_i,
  input logic       s1_valid_i,
  input logic       s1_bypassed_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  event_e      pass_event;
  line_state_e pass_state;
  logic        pass_decided;
  logic        write_class;

  // Name the processor event of the pass in S2
  always_comb begin
    pass_event = EVENT_OTHER;
    if (s2_pass_i.kind == PASS_LOAD) begin
      pass_event = EVENT_LOAD;
    end else if (s2_pass_i.kind == PASS_DRAIN) begin
      pass_event = EVENT_STORE;
    end else if (s2_pass_i.kind == PASS_ATOMIC) begin
      unique case (s2_pass_i.op)
        OP_AMO:       pass_event = EVENT_AMO;
        OP_LR:        pass_event = EVENT_LR;
        OP_SC:        pass_event = EVENT_SC;
        OP_CBO_CLEAN: pass_event = EVENT_CLEAN;
        OP_CBO_FLUSH: pass_event = EVENT_FLUSH;
        OP_CBO_INVAL: pass_event = EVENT_INVAL;
        OP_CBO_ZERO:  pass_event = EVENT_ZERO;
        default:      pass_event = EVENT_OTHER;
      endcase
    end
  end

  // Take the state the pass decides on, after the rule 2 replays
  assign pass_state   = s2_look_i.hit ? s2_look_i.hit_state : LS_I;
  assign pass_decided = rst_ni && s2_pass_i.valid && !s2_look_i.changed && !s2_changed_now_i
                     && !s2_blocked_i && (pass_event != EVENT_OTHER);
  assign write_class  = (pass_event != EVENT_LOAD) && (pass_event != EVENT_LR)
                     && (pass_event != EVENT_OTHER);

  // Sample the covergroups of the shared collector
  always @(posedge clk_i) begin
    if (pass_decided) begin
      collect.cg_processor_event.sample(pass_state, pass_event, pass_decided);
    end
    if (rst_ni && s2_alloc_i) begin
      collect.cg_eviction.sample(s2_look_i.victim_state, 1'b1);
    end
  end

  // Replays in transient states
  transient_replay: cover property (@(posedge clk_i) pass_decided && is_transient(pass_state)
                                   && (s2_outcome_i == OUT_REPLAY));

  // Hazard rules decided in S2
  rule2_state_changed: cover property (@(posedge clk_i) rst_ni && s2_pass_i.valid
                                      && s2_look_i.changed);
  rule2_fill_write: cover property (@(posedge clk_i) rst_ni && s2_pass_i.valid
                                   && !s2_look_i.changed && s2_changed_now_i);
  rule3_write_replay: cover property (@(posedge clk_i) pass_decided && write_class
                                     && s2_look_i.hit && is_writable(pass_state)
                                     && s2_window_line_i && (s2_outcome_i == OUT_REPLAY));
  rule3_load_commit_replay: cover property (@(posedge clk_i) pass_decided
                                           && (pass_event == EVENT_LOAD) && s2_look_i.hit
                                           && is_readable(pass_state) && s2_window_commit_i
                                           && (s2_outcome_i == OUT_REPLAY));
  rule3_miss_window_replay: cover property (@(posedge clk_i) pass_decided && !s2_look_i.hit
                                           && s2_window_line_i && (s2_outcome_i == OUT_REPLAY));
  rule4_bypass: cover property (@(posedge clk_i) rst_ni && s1_valid_i && s1_bypassed_i);

  // Merges and window replays
  merge_into_mshr: cover property (@(posedge clk_i) rst_ni && s2_merge_i);
  window_replay_of_other_thread: cover property (@(posedge clk_i) rst_ni && s2_window_replay_i);

  // Miss to a line whose notice is between its grant and its commit
  notice_replay_in_window: cover property (@(posedge clk_i) rst_ni && s2_notice_replay_i);

endmodule
