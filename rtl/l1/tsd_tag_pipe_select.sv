// Tag pipeline S0 pass selection

module tsd_tag_pipe_select
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Sources
  input  cp_cand_t     [ThreadsPerCore-1:0]   cp_tp_cand_i,
  input  cp_bypass_t                          cp_tp_bypass_i,
  input  sb_drain_t                           sb_tp_drain_i,
  input  logic                                sb_tp_drain_urgent_i,
  output tp_issue_t                           tp_cp_issue_o,
  output logic                                tp_sb_issue_o,
  output logic                                tp_sb_queued_pick_o,
  input  tp_pass_t                            mt_tp_pass_i,
  input  logic                                mt_tp_urgent_i,
  output logic                                tp_mt_issue_o,

  // Hazards
  input  logic                                cp_tp_rsp_urgent_i,
  input  logic                                mf_tp_rsp_urgent_i,
  input  logic         [Banks-1:0]            h4_tp_bank_urgent_i,
  input  logic                                l1_tp_err_busy_i,
  // Only the kind and row of the pass in S2 are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  tp_pass_t                            s2_pass_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                s3_wr_valid_i,
  input  logic         [WordAddrW-1:0]        s3_word_i,
  // The way of an atomic row write is not needed, since rule 5 holds the row in every way
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_pend_wr_t  [AtomicStages-1:0]     au_tp_pend_wr_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Selected pass
  output da_rd_t                              tp_da_rd_s0_o,
  output tp_pass_t                            s1_pass_o
);

  localparam int unsigned Sources = ThreadsPerCore + 1;
  localparam int unsigned DrainSource = ThreadsPerCore;
  localparam int unsigned BypassSource = ThreadsPerCore + 1;
  localparam int unsigned MaintSource = ThreadsPerCore + 2;
  localparam int unsigned SourceW = 3;

  tp_pass_t s1_q;
  logic [SourceW-1:0] rr_q;

  tp_pass_t [MaintSource:0] cand;
  logic  [MaintSource:0] row_ok;
  logic  [MaintSource:0] cand_ok;
  logic  [ThreadsPerCore-1:0][QueueDepth-1:0] slot_ok;
  logic                 rsp_bubble;
  logic  [Sources-1:0]  queued_grant;
  logic                 queued_pick;
  tp_pass_t             queued_pass;
  logic  [SourceW-1:0]  queued_src;
  logic  [Banks-1:0]    bank_open;
  logic  [ThreadsPerCore-1:0] thread_passed;
  logic                 bypass_first;
  logic                 maint_win;
  logic                 bypass_take;
  logic                 queued_take;
  logic                 early_take;
  tp_pass_t             early_pass;
  logic                 s0_pick;
  logic [SourceW-1:0]   s0_src;
  tp_pass_t             s0_pass;
  logic [SourceW-1:0]   rr_d;
  logic [SourceW-1:0]   rr_start;
  logic [Sources-1:0][SourceW-1:0] position;

  // Build the S0 candidates: thread queue heads, the drain, and the load on the bypass
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      cand[t]        = '0;
      cand[t].valid  = cp_tp_cand_i[t].valid;
      cand[t].kind   = (cp_tp_cand_i[t].op == OP_LOAD) ? PASS_LOAD : PASS_ATOMIC;
      cand[t].op     = cp_tp_cand_i[t].op;
      cand[t].amo_fn = cp_tp_cand_i[t].amo_fn;
      cand[t].data   = cp_tp_cand_i[t].data;
      cand[t].thread = ThreadW'(t);
      cand[t].qidx   = cp_tp_cand_i[t].idx;
      cand[t].tag    = cp_tp_cand_i[t].tag;
      cand[t].word   = word_of(cp_tp_cand_i[t].addr);
      cand[t].be     = cp_tp_cand_i[t].be;
    end
    cand[DrainSource]        = '0;
    cand[DrainSource].valid  = sb_tp_drain_i.valid;
    cand[DrainSource].kind   = PASS_DRAIN;
    cand[DrainSource].op     = OP_STORE;
    cand[DrainSource].thread = sb_tp_drain_i.thread;
    cand[DrainSource].sbidx  = sb_tp_drain_i.idx;
    cand[DrainSource].word   = sb_tp_drain_i.word;
    cand[DrainSource].be     = sb_tp_drain_i.be;
    cand[DrainSource].data   = sb_tp_drain_i.data;
    cand[BypassSource]        = '0;
    cand[BypassSource].valid  = cp_tp_bypass_i.valid;
    cand[BypassSource].kind   = PASS_LOAD;
    cand[BypassSource].op     = OP_LOAD;
    cand[BypassSource].thread = cp_tp_bypass_i.thread;
    cand[BypassSource].qidx   = cp_tp_bypass_i.idx;
    cand[BypassSource].tag    = cp_tp_bypass_i.tag;
    cand[BypassSource].word   = word_of(cp_tp_bypass_i.addr);
    cand[BypassSource].be     = cp_tp_bypass_i.be;
    cand[MaintSource]         = mt_tp_pass_i;
  end

  // Leave S3 free when a waiting response is urgent and no empty slot is already coming
  assign rsp_bubble = (mf_tp_rsp_urgent_i || cp_tp_rsp_urgent_i)
                   && (s1_q.valid && (s1_q.kind == PASS_LOAD))
                   && (s2_pass_i.valid && (s2_pass_i.kind == PASS_LOAD));

  // Find the banks S0 may read. Nothing follows an atomic directly, because its write stage
  // takes the row write port and the response port in the cycle the next pass would use them in
  // S3, and the write stage's bank is taken too.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_open[b] = !h4_tp_bank_urgent_i[b] && !l1_tp_err_busy_i
                  && !(s3_wr_valid_i && (bank_of_word(s3_word_i) == b[0]))
                  && !(s1_q.valid && (s1_q.kind == PASS_ATOMIC))
                  && !(au_tp_pend_wr_i[StageA2].valid && (au_tp_pend_wr_i[StageA2].bank == b[0]));
    end
  end

  // Keep candidates off closed banks and off rows with a write pending. A maintenance pass in S2
  // writes no row, so the walk can issue one position a cycle. Only the kind and row of the
  // passes and the pending write are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic row_free(input logic [IndexW-1:0] set,
                                    input logic              bank,
                                    input logic              load,
                                    input logic [Banks-1:0]  open,
                                    input tp_pass_t          s1,
                                    input tp_pass_t          s2,
                                    input l1_pend_wr_t       pend,
                                    input logic              bubble);
    return open[bank]
        && !(s1.valid && (s1.kind == PASS_DRAIN) && (set_of_word(s1.word) == set)
             && (bank_of_word(s1.word) == bank))
        && !(s2.valid && (s2.kind != PASS_LOAD) && (s2.kind != PASS_MAINT)
             && (set_of_word(s2.word) == set) && (bank_of_word(s2.word) == bank))
        && !(pend.valid && (pend.set == set) && (pend.bank == bank))
        && !(load && bubble);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the row of every queue slot while the core port still picks each thread's head, and
  // keep the head only if its own row is free
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        slot_ok[t][i] = row_free(cp_tp_cand_i[t].slot_row[i][IndexW:1],
                                 cp_tp_cand_i[t].slot_row[i][0], cp_tp_cand_i[t].slot_load[i],
                                 bank_open, s1_q, s2_pass_i, au_tp_pend_wr_i[StageA1], rsp_bubble);
      end
      row_ok[t]  = |(cp_tp_cand_i[t].pick & slot_ok[t]);
      cand_ok[t] = row_ok[t];
    end
    for (int unsigned c = ThreadsPerCore; c <= MaintSource; c++) begin
      row_ok[c]  = row_free(set_of_word(cand[c].word), bank_of_word(cand[c].word),
                            cand[c].kind == PASS_LOAD, bank_open, s1_q, s2_pass_i,
                            au_tp_pend_wr_i[StageA1], rsp_bubble);
      cand_ok[c] = cand[c].valid && row_ok[c];
    end
  end

  // Place every source in this cycle's rotation, starting at the one after the last winner
  assign rr_start = (32'(rr_q) < Sources) ? rr_q : '0;

  always_comb begin
    for (int unsigned c = 0; c < Sources; c++) begin
      position[c] = (SourceW'(c) >= rr_start) ? SourceW'(c) - rr_start
                                              : SourceW'(c + Sources) - rr_start;
    end
  end

  // Pick among the queued sources, the drain first under pressure, else the first in rotation
  always_comb begin
    for (int unsigned c = 0; c < Sources; c++) begin
      queued_grant[c] = cand_ok[c];
      for (int unsigned d = 0; d < Sources; d++) begin
        if (cand_ok[d] && (position[d] < position[c])) begin
          queued_grant[c] = 1'b0;
        end
      end
    end
    if (cand_ok[DrainSource] && sb_tp_drain_urgent_i) begin
      queued_grant              = '0;
      queued_grant[DrainSource] = 1'b1;
    end
    queued_pick = |queued_grant;
  end

  // Find the threads that some queued candidate comes before in this cycle's order
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      thread_passed[t] = cand_ok[DrainSource] && sb_tp_drain_urgent_i;
      for (int unsigned c = 0; c < Sources; c++) begin
        if (cand_ok[c] && (position[c] < position[t])) begin
          thread_passed[t] = 1'b1;
        end
      end
    end
  end

  // Take a maintenance pass in a slot no other source wants, or at once after its wait limit.
  // An arriving load comes before the queued passes that its thread comes before. Whether it may
  // bypass is known too late to choose the row the arrays read, so the slot it is given stays
  // empty if it may not.
  assign maint_win    = cand_ok[MaintSource]
                     && (mt_tp_urgent_i || (!queued_pick && !cp_tp_bypass_i.arriving));
  assign bypass_first = cp_tp_bypass_i.arriving && row_ok[BypassSource]
                     && !thread_passed[cp_tp_bypass_i.thread] && !maint_win;
  assign queued_take  = queued_pick && !maint_win && !bypass_first;
  assign early_take   = queued_take || maint_win;
  assign bypass_take  = cand_ok[BypassSource] && !early_take;

  // Select the queued pass with an AND-OR mux
  always_comb begin
    queued_pass = '0;
    queued_src  = '0;
    for (int unsigned c = 0; c < Sources; c++) begin
      queued_pass = queued_pass | ({$bits(tp_pass_t){queued_grant[c]}} & cand[c]);
      queued_src  = queued_src | ({SourceW{queued_grant[c]}} & SourceW'(c));
    end
  end

  always_comb begin
    early_pass    = maint_win ? cand[MaintSource] : queued_pass;
    s0_pick       = early_take || bypass_take;
    s0_src        = bypass_take ? SourceW'(cp_tp_bypass_i.thread) : queued_src;
    s0_pass       = early_take ? early_pass : cand[BypassSource];
    s0_pass.valid = s0_pick;
  end

  assign rr_d = !(bypass_take || queued_take) ? rr_q
              : (32'(s0_src) == Sources - 1) ? '0 : s0_src + SourceW'(1);

  // Tell the sources which one was taken
  always_comb begin
    tp_cp_issue_o.valid  = queued_take && (queued_pass.kind != PASS_DRAIN);
    tp_cp_issue_o.bypass = bypass_take;
    tp_cp_issue_o.thread = queued_pass.thread;
    tp_cp_issue_o.idx    = queued_pass.qidx;
    tp_sb_issue_o        = queued_take && (queued_pass.kind == PASS_DRAIN);
    tp_mt_issue_o        = maint_win;
    tp_sb_queued_pick_o  = queued_grant[DrainSource] && !maint_win;
  end

  // Read the tag row and the data row of every way. Any arriving load reads its row in a slot
  // left free, since whether it may bypass is known too late for the macro enables. A read
  // that no pass follows is dropped.
  always_comb begin
    if (early_take) begin
      tp_da_rd_s0_o.valid = 1'b1;
      tp_da_rd_s0_o.bank  = bank_of_word(early_pass.word);
      tp_da_rd_s0_o.set   = set_of_word(early_pass.word);
    end else begin
      tp_da_rd_s0_o.valid = cp_tp_bypass_i.arriving && row_ok[BypassSource];
      tp_da_rd_s0_o.bank  = bank_of_word(cand[BypassSource].word);
      tp_da_rd_s0_o.set   = set_of_word(cand[BypassSource].word);
    end
  end

  // Register S0 into S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      rr_q <= '0;
    end else begin
      s1_q <= s0_pass;
      rr_q <= rr_d;
    end
  end

  assign s1_pass_o = s1_q;

endmodule
