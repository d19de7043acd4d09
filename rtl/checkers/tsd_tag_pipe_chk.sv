// Tag and state pipeline checker

module tsd_tag_pipe_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  da_rd_t                              tp_da_rd_s0_i,
  input  da_wr_t                              tp_da_wr_s3_i,
  input  l1_alloc_t                           tp_mf_alloc_s2_i,
  input  logic                                mf_tp_alloc_ready_i,
  input  l1_victim_t                          tp_wb_victim_s2_i,
  input  logic                                wb_tp_victim_ready_i,
  input  l1_tag_wr_t                          tp_sp_tag_wr_i,
  input  l1_state_wr_t                        sp_tp_state_wr_i,
  input  l1_state_wr_t                        mf_tp_state_wr_i,
  input  l1_state_wr_t                        pass_state_wr_i,
  input  l1_window_t   [SnoopWindow-1:0]      sp_tp_window_i,
  input  logic                                s1_valid_i,
  input  logic                                s1_drain_i,
  input  logic                                s1_bank_i,
  input  logic         [IndexW-1:0]           s1_set_i,
  input  line_state_e  [Ways-1:0]             s1_states_i,
  input  logic         [TagRowW-1:0]          s1_tag_row_i,
  input  logic                                s2_valid_i,
  input  logic                                s2_drain_i,
  input  logic                                s2_bank_i,
  input  logic         [IndexW-1:0]           s2_set_i,
  input  logic         [LineAddrW-1:0]        s2_line_i,
  input  logic         [LineAddrW-1:0]        s2_victim_line_i,
  input  line_state_e                         s2_victim_state_i,
  input  logic                                s2_alloc_i,
  input  logic                                s2_upgrade_i,
  input  logic                                s2_perform_i,
  input  logic                                s3_write_i,
  input  logic                                s3_store_i,
  input  logic                                s3_bank_i,
  input  logic         [IndexW-1:0]           s3_set_i,
  input  tp_cp_rsp_t                          tp_cp_rsp_s3_i,
  input  logic                                l1_tp_err_busy_i
);

  logic pass_changes;
  logic window_line;
  logic window_victim;

  assign pass_changes = s2_alloc_i || s2_upgrade_i || s2_perform_i || pass_state_wr_i.valid;

  always_comb begin
    window_line   = 1'b0;
    window_victim = 1'b0;
    for (int unsigned k = 0; k < SnoopWindow; k++) begin
      if (sp_tp_window_i[k].valid && (sp_tp_window_i[k].line == s2_line_i)) begin
        window_line = 1'b1;
      end
      if (sp_tp_window_i[k].valid && (sp_tp_window_i[k].line == s2_victim_line_i)
          && s2_alloc_i && (s2_victim_state_i != LS_I)) begin
        window_victim = 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Rule 1: a snoop write never meets a pass write to the same line. The snoop write lands a
  // cycle after it is decided, so the pass write of that cycle and of the next are checked.
  a_rule1_snoop_wins: assert property (
    pass_state_wr_i.valid |->
      !(sp_tp_state_wr_i.valid && (sp_tp_state_wr_i.set == pass_state_wr_i.set)
        && (sp_tp_state_wr_i.way == pass_state_wr_i.way))
      && !($past(sp_tp_state_wr_i.valid) && ($past(sp_tp_state_wr_i.set) == pass_state_wr_i.set)
           && ($past(sp_tp_state_wr_i.way) == pass_state_wr_i.way))
  );

  // A fill write never meets a snoop write to its way. The fill write would win in the state
  // flops, so the snoop's change would be lost.
  a_fill_apart_from_snoop: assert property (
    mf_tp_state_wr_i.valid |->
      !(sp_tp_state_wr_i.valid && (sp_tp_state_wr_i.set == mf_tp_state_wr_i.set)
        && (sp_tp_state_wr_i.way == mf_tp_state_wr_i.way))
      && !($past(sp_tp_state_wr_i.valid) && ($past(sp_tp_state_wr_i.set) == mf_tp_state_wr_i.set)
           && ($past(sp_tp_state_wr_i.way) == mf_tp_state_wr_i.way))
  );

  // Rule 2: no pass writes a set that a fill wrote since its S1 read, or that a snoop wrote in
  // its S1 cycle. A snoop write in its S2 cycle is to another line (rule 1).
  a_rule2_changed: assert property (
    s2_valid_i && pass_changes |->
      !(mf_tp_state_wr_i.valid && (mf_tp_state_wr_i.set == s2_set_i))
      && !$past(sp_tp_state_wr_i.valid && (sp_tp_state_wr_i.set == s1_set_i) && s1_valid_i)
      && !$past(mf_tp_state_wr_i.valid && (mf_tp_state_wr_i.set == s1_set_i) && s1_valid_i)
  );

  // A miss never evicts the line of a CBO that took an MSHR in the cycle before, while the miss
  // was in S1
  a_cbo_line_kept: assert property (
    s2_alloc_i && (s2_victim_state_i != LS_I) |->
      !($past(tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge && req_is_cbo(tp_mf_alloc_s2_i.req))
        && ($past(tp_mf_alloc_s2_i.line) == s2_victim_line_i))
  );

  // Rule 3: no pass changes a line, or evicts one, that is in the snoop window
  a_rule3_window: assert property (
    s2_valid_i && pass_changes |-> !window_line && !window_victim
  );

  // Rule 4: S1 sees the tag and state that S2 writes to its set
  a_rule4_state_bypass: assert property (
    s1_valid_i && pass_state_wr_i.valid && (pass_state_wr_i.set == s1_set_i)
      |-> s1_states_i[pass_state_wr_i.way] === pass_state_wr_i.state
  );

  a_rule4_tag_bypass: assert property (
    s1_valid_i && tp_sp_tag_wr_i.valid && (tp_sp_tag_wr_i.set == s1_set_i)
      |-> s1_tag_row_i === tp_sp_tag_wr_i.row
  );

  // Rule 5: S0 reads no row with a drain write pending and no bank that S3 writes
  a_rule5_pending_row: assert property (
    tp_da_rd_s0_i.valid |->
      !(s1_valid_i && s1_drain_i && (s1_bank_i == tp_da_rd_s0_i.bank) && (s1_set_i == tp_da_rd_s0_i.set))
      && !(s2_valid_i && s2_drain_i && (s2_bank_i == tp_da_rd_s0_i.bank) && (s2_set_i == tp_da_rd_s0_i.set))
      && !(s3_write_i && (s3_set_i == tp_da_rd_s0_i.set) && (s3_bank_i == tp_da_rd_s0_i.bank))
  );

  a_rule5_bank: assert property (
    tp_da_rd_s0_i.valid && tp_da_wr_s3_i.valid |-> tp_da_rd_s0_i.bank != tp_da_wr_s3_i.bank
  );

  // No pass starts while an error event waits for the log port
  a_err_hold: assert property (l1_tp_err_busy_i |-> !tp_da_rd_s0_i.valid);

  // Allocation and victim handshakes
  a_alloc_ready: assert property (
    tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge |-> mf_tp_alloc_ready_i
  );
  a_victim_ready: assert property (tp_wb_victim_s2_i.valid |-> wb_tp_victim_ready_i);
  a_victim_with_alloc: assert property (
    tp_wb_victim_s2_i.valid |-> tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge
  );
  a_victim_dirty: assert property (
    tp_wb_victim_s2_i.valid |-> (tp_wb_victim_s2_i.state == LS_M) || (tp_wb_victim_s2_i.state == LS_O)
  );
  a_victim_stable: assert property (s2_alloc_i |-> !is_transient(s2_victim_state_i));
  a_tag_with_alloc: assert property (tp_sp_tag_wr_i.valid |-> s2_alloc_i);

  // A load in S3 writes a row only to put back a corrected word, and never with a store
  a_s3_one_user: assert property (!(tp_cp_rsp_s3_i.valid && s3_store_i));
  a_s3_scrub: assert property (s3_write_i && !s3_store_i |-> tp_cp_rsp_s3_i.valid);

endmodule
