// L1 hazard, starvation and ECC cover points

module tsd_l1_cover
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
  parameter int unsigned WaitW = 4
) (
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                     clk_i,
  input logic                                     rst_ni,
  input tp_pass_t    [ThreadsPerCore+2:0]         cand_i,
  input tp_pass_t                                 s1_pass_i,
  input tp_pass_t                                 s2_pass_i,
  input l1_pend_wr_t [AtomicStages-1:0]           pend_wr_i,
  input l1_state_wr_t                             fill_state_wr_i,
  input l1_state_wr_t                             pass_state_wr_i,
  input l1_state_wr_t                             snoop_state_wr_i,
  input logic        [Banks-1:0][WaitW-1:0]       bank_wait_i,
  input logic        [WaitW-1:0]                  response_wait_i,
  input logic        [WaitW-1:0]                  maint_wait_i,
  input da_out_t                                  da_out_s2_i,
  input logic                                     load_respond_s2_i,
  input bus_snoop_t                               snoop_s1_i,
  input logic                                     snoop_kill_s1_i,
  input logic                                     snoop_valid_s2_i,
  input logic        [LineAddrW-1:0]              snoop_line_s2_i,
  input logic                                     snoop_kill_s2_i,
  input logic                                     snoop_supply_s2_i,
  input logic                                     supply_busy_s2_i,
  input logic                                     snoop_valid_s3_i,
  input logic        [LineAddrW-1:0]              snoop_line_s3_i,
  input logic                                     snoop_kill_s3_i,
  input logic                                     snoop_valid_s4_i,
  input logic        [LineAddrW-1:0]              snoop_line_s4_i,
  input logic                                     snoop_kill_s4_i,
  input au_protect_t [ThreadsPerCore-1:0]         protect_i,
  input mshr_entry_t [Mshrs-1:0]                  mshr_i,
  input logic                                     pass_changes_s2_i,
  input logic                                     pass_replay_s2_i,
  input sb_view_t    [SbEntries-1:0]              sb_entry_i,
  input logic        [QueueSlots-1:0][SbEntries-1:0] load_older_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WaitLimit = 8;

  logic                 rule5_store;
  logic                 rule5_amo;
  logic [LineAddrW-1:0] pass_line_s2;
  logic                 protected_s1;
  logic                 window_reason_s2_q;
  logic                 window_reason_s3_q;
  logic                 window_ended;
  logic                 install_in_window;
  logic                 latched_on_pass_line;
  logic                 supply_only_on_pass_line;
  logic                 forward_older;
  logic                 forward_younger;

  assign pass_line_s2 = line_of_word(s2_pass_i.word);

  // Find candidates held off a row with a write pending
  always_comb begin
    rule5_store = 1'b0;
    rule5_amo   = 1'b0;
    for (int unsigned c = 0; c <= ThreadsPerCore + 2; c++) begin
      logic [IndexW-1:0] set;
      logic              bank;
      set  = set_of_word(cand_i[c].word);
      bank = bank_of_word(cand_i[c].word);
      if (cand_i[c].valid) begin
        if ((s1_pass_i.valid && (s1_pass_i.kind == PASS_DRAIN)
             && (set_of_word(s1_pass_i.word) == set) && (bank_of_word(s1_pass_i.word) == bank))
            || (s2_pass_i.valid && (s2_pass_i.kind != PASS_LOAD)
                && (set_of_word(s2_pass_i.word) == set)
                && (bank_of_word(s2_pass_i.word) == bank))) begin
          rule5_store = 1'b1;
        end
        if ((pend_wr_i[StageA1].valid && (pend_wr_i[StageA1].set == set)
             && (pend_wr_i[StageA1].bank == bank))
            || (pend_wr_i[StageA2].valid && (pend_wr_i[StageA2].bank == bank))) begin
          rule5_amo = 1'b1;
        end
      end
    end
  end

  // Carry a window kill latched at T+1 to T+2 and T+3
  always_comb begin
    protected_s1 = 1'b0;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      if (protect_i[t].valid && (protect_i[t].line == snoop_s1_i.line)) begin
        protected_s1 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    window_reason_s2_q <= snoop_s1_i.valid && snoop_kill_s1_i && protected_s1;
    window_reason_s3_q <= window_reason_s2_q && snoop_valid_s2_i;
  end

  // Find latched kills whose condition ended, and the window as the pass in S2 sees it
  always_comb begin
    window_ended             = 1'b0;
    install_in_window        = 1'b0;
    latched_on_pass_line     = 1'b0;
    supply_only_on_pass_line = 1'b0;
    if ((window_reason_s2_q && snoop_valid_s2_i) || (window_reason_s3_q && snoop_valid_s3_i)) begin
      window_ended = 1'b1;
      for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
        if (protect_i[t].valid
            && (((protect_i[t].line == snoop_line_s2_i) && window_reason_s2_q)
                || ((protect_i[t].line == snoop_line_s3_i) && window_reason_s3_q))) begin
          window_ended = 1'b0;
        end
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (fill_state_wr_i.valid && mshr_i[m].valid && (mshr_i[m].phase == MPH_INSTALL)
          && (set_of_line(mshr_i[m].line) == fill_state_wr_i.set)
          && (mshr_i[m].way == fill_state_wr_i.way)
          && ((snoop_valid_s2_i && snoop_kill_s2_i && (snoop_line_s2_i == mshr_i[m].line))
              || (snoop_valid_s3_i && snoop_kill_s3_i
                  && (snoop_line_s3_i == mshr_i[m].line)))) begin
        install_in_window = 1'b1;
      end
    end
    if (s2_pass_i.valid) begin
      latched_on_pass_line = (snoop_s1_i.valid && snoop_kill_s1_i
                              && (snoop_s1_i.line == pass_line_s2))
                          || (snoop_valid_s2_i && snoop_kill_s2_i
                              && (snoop_line_s2_i == pass_line_s2))
                          || (snoop_valid_s3_i && snoop_kill_s3_i
                              && (snoop_line_s3_i == pass_line_s2))
                          || (snoop_valid_s4_i && snoop_kill_s4_i
                              && (snoop_line_s4_i == pass_line_s2));
      supply_only_on_pass_line = snoop_valid_s2_i && !snoop_kill_s2_i && snoop_supply_s2_i
                              && supply_busy_s2_i && (snoop_line_s2_i == pass_line_s2);
    end
  end

  // Find the load's own buffered stores on its word, older and younger
  always_comb begin
    forward_older   = 1'b0;
    forward_younger = 1'b0;
    for (int unsigned e = 0; e < SbEntries; e++) begin
      if (s1_pass_i.valid && (s1_pass_i.kind == PASS_LOAD) && sb_entry_i[e].valid
          && (sb_entry_i[e].thread == s1_pass_i.thread)
          && (sb_entry_i[e].word == s1_pass_i.word)) begin
        if (load_older_i[{s1_pass_i.thread, s1_pass_i.qidx}][e]) begin
          forward_older = 1'b1;
        end else begin
          forward_younger = 1'b1;
        end
      end
    end
  end

  // Kills latched at T+1 whose condition ends before the answer
  latched_window_kill_outlives_window: cover property (@(posedge clk_i) rst_ni && window_ended);
  latched_mshr_kill_outlives_install: cover property (@(posedge clk_i) rst_ni
                                                      && install_in_window);

  // Rule 3 against the kinds of kill
  rule3_ignores_latched_kill: cover property (@(posedge clk_i) rst_ni && pass_changes_s2_i
                                             && latched_on_pass_line);
  rule3_counts_supply_busy_kill: cover property (@(posedge clk_i) rst_ni && pass_replay_s2_i
                                                && supply_only_on_pass_line);

  // Forwarding passes over the load's younger stores
  forward_older_not_younger: cover property (@(posedge clk_i) rst_ni && forward_older
                                            && forward_younger);

  // Hazard rules outside S2
  rule1_snoop_and_pass_same_line: cover property (@(posedge clk_i) rst_ni
                                                  && snoop_state_wr_i.valid
                                                  && pass_state_wr_i.valid
                                                  && (snoop_state_wr_i.set == pass_state_wr_i.set)
                                                  && (snoop_state_wr_i.way == pass_state_wr_i.way));
  rule5_row_write_pending: cover property (@(posedge clk_i) rst_ni && rule5_store);
  rule5_amo_write_stage: cover property (@(posedge clk_i) rst_ni && rule5_amo);
  fill_and_pass_write_one_set: cover property (@(posedge clk_i) rst_ni && fill_state_wr_i.valid
                                              && pass_state_wr_i.valid
                                              && (fill_state_wr_i.set == pass_state_wr_i.set));

  // Wait counters at their limit
  starvation_bank0: cover property (@(posedge clk_i) rst_ni
                                   && (bank_wait_i[0] == WaitW'(WaitLimit)));
  starvation_bank1: cover property (@(posedge clk_i) rst_ni
                                   && (bank_wait_i[1] == WaitW'(WaitLimit)));
  starvation_response: cover property (@(posedge clk_i) rst_ni
                                      && (response_wait_i == WaitW'(WaitLimit)));
  starvation_maintenance: cover property (@(posedge clk_i) rst_ni
                                         && (maint_wait_i == WaitW'(WaitLimit)));

  // ECC on load hits
  ecc_corrected_load: cover property (@(posedge clk_i) rst_ni && load_respond_s2_i
                                     && da_out_s2_i.corrected);
  ecc_uncorrectable_load: cover property (@(posedge clk_i) rst_ni && load_respond_s2_i
                                         && da_out_s2_i.uncorrectable);

endmodule
