// L1 hazard, starvation and ECC cover points

module tsd_l1_cover
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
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
  input logic                                     load_respond_s2_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WaitLimit = 8;

  logic rule5_store;
  logic rule5_amo;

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
