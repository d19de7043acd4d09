// L1 tag and state pipeline

module tsd_tag_pipe
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,

  // Thread queues
  input  cp_cand_t     [ThreadsPerCore-1:0]              cp_tp_cand_i,
  input  cp_bypass_t                                     cp_tp_bypass_i,
  output tp_issue_t                                      tp_cp_issue_o,
  output tp_cp_result_t                                  tp_cp_result_s2_o,
  input  logic         [QueueSlots-1:0]                  cp_tp_blocked_i,
  input  logic         [QueueSlots-1:0][SbEntries-1:0]   cp_tp_sb_older_i,
  output tp_cp_rsp_t                                     tp_cp_rsp_s3_o,
  input  logic                                           cp_tp_rsp_urgent_i,

  // Store buffer
  input  sb_drain_t                                      sb_tp_drain_i,
  input  logic                                           sb_tp_drain_urgent_i,
  output logic                                           tp_sb_issue_o,
  output logic                                           tp_sb_queued_pick_o,
  output tp_sb_result_t                                  tp_sb_result_s2_o,
  output logic                                           tp_sb_perform_valid_s3_o,
  output logic         [SbW-1:0]                         tp_sb_perform_idx_s3_o,
  input  sb_view_t     [SbEntries-1:0]                   sb_tp_entry_i,
  input  logic         [SbEntries-1:0][SbEntries-1:0]    sb_tp_older_i,

  // Data array pipeline port
  output da_rd_t                                         tp_da_rd_s0_o,
  output da_sel_t                                        tp_da_sel_s1_o,
  // The pipeline knows which stage holds a read, so the valid flag is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  da_out_t                                        da_tp_out_s2_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output da_wr_t                                         tp_da_wr_s3_o,

  // MSHR file and writeback buffer
  output logic                                           tp_h4_lookup_valid_s1_o,
  output logic         [LineAddrW-1:0]                   tp_h4_lookup_line_s1_o,
  // The MSHR file offers no merge into a live entry, so only the hit flag is read
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_lookup_t                                     mf_tp_lookup_s1_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                           wb_tp_lookup_hit_s1_i,
  output l1_alloc_t                                      tp_mf_alloc_s2_o,
  input  logic                                           mf_tp_alloc_ready_i,
  output l1_victim_t                                     tp_wb_victim_s2_o,
  input  logic                                           wb_tp_victim_ready_i,
  input  logic                                           mf_tp_rsp_urgent_i,
  input  logic         [Banks-1:0]                       h4_tp_bank_urgent_i,
  output l1_pend_wr_t  [PendWrites-1:0]                  tp_h4_pend_wr_o,

  // Snoop pipeline and fills
  output l1_tag_wr_t                                     tp_sp_tag_wr_o,
  input  logic         [IndexW-1:0]                      sp_tp_state_rd_set_i,
  output line_state_e  [Ways-1:0]                        tp_sp_state_rd_row_o,
  input  l1_state_wr_t                                   sp_tp_state_wr_i,
  input  l1_state_wr_t                                   mf_tp_state_wr_i,
  input  l1_window_t   [SnoopWindow-1:0]                 sp_tp_window_i,

  // Perform events (load bound, store performed) and error log
  output perf_event_t  [1:0]                             tp_perf_o,
  output err_event_t                                     tp_regs_err_o,
  input  logic                                           l1_tp_err_busy_i
);

  localparam int unsigned Sources = ThreadsPerCore + 1;
  localparam int unsigned DrainSource = ThreadsPerCore;
  localparam int unsigned BypassSource = ThreadsPerCore + 1;
  localparam int unsigned SourceW = 3;

  typedef struct packed {
    logic                 valid;
    pass_kind_e           kind;
    logic [ThreadW-1:0]   thread;
    logic [QueueW-1:0]    qidx;
    logic [SbW-1:0]       sbidx;
    logic [ReqTagW-1:0]   tag;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
  } pass_t;

  // Lookup results carried from S1 to S2
  typedef struct packed {
    logic                 hit;
    logic [WayW-1:0]      hit_way;
    line_state_e          hit_state;
    logic                 victim_ok;
    logic [WayW-1:0]      victim_way;
    line_state_e          victim_state;
    logic [LineAddrW-1:0] victim_line;
    logic [TagRowW-1:0]   new_tag_row;
    logic                 mshr_hit;
    logic                 wb_hit;
    logic [SbEntries-1:0] fwd;
    logic                 sb_pending;
    logic                 changed;
  } lookup_t;

  typedef struct packed {
    logic                 rsp_valid;
    core_rsp_t            rsp;
    logic [QueueW-1:0]    qidx;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic                 corrected;
    logic                 uncorrectable;
    logic                 wr_valid;
    logic                 store;
    logic [WayW-1:0]      wr_way;
    logic [RowW-1:0]      row;
    logic [WordW-1:0]     old_word;
    logic                 old_poison;
    logic [WordW-1:0]     store_data;
    logic [SbW-1:0]       sbidx;
    logic [ThreadW-1:0]   thread;
  } s3_t;

  // Stage registers
  pass_t   s1_q;
  pass_t   s2_q;
  lookup_t s2_look_q;
  lookup_t s2_look_plain_q;
  s3_t     s3_q;
  logic [TagRowW-1:0] tag_wr_row_q;
  logic               tag_wr_to_s1_q;
  logic [SourceW-1:0] rr_q;

  // S0 selection
  pass_t [Sources:0]    cand;
  logic  [Sources:0]    cand_ok;
  logic                 rsp_bubble;
  logic  [Sources-1:0]  queued_grant;
  logic                 queued_pick;
  pass_t                queued_pass;
  logic  [SourceW-1:0]  queued_src;
  logic  [ThreadsPerCore-1:0] thread_passed;
  logic                 bypass_win;
  logic                 s0_pick;
  logic [SourceW-1:0]   s0_src;
  pass_t                s0_pass;
  logic [SourceW-1:0]   rr_d;
  logic [SourceW-1:0]   rr_start;
  logic [Sources-1:0][SourceW-1:0] position;

  // S1 lookup
  logic [TagRowW-1:0]      ram_tag_row;
  logic [TagRowW-1:0]      s1_tag_row;
  line_state_e [Ways-1:0]  ls_row;
  line_state_e [Ways-1:0]  s1_states;
  logic [Ways-2:0]         s1_plru;
  logic                    s1_bypassed;
  lookup_t                 s1_look;
  lookup_t                 s1_look_plain;
  logic [TagRowW-1:0]      s1_tag_row_plain;
  logic [LineAddrW-1:0]    s1_line;
  logic [IndexW-1:0]       s1_set;

  // S2 decision
  lookup_t              s2_look;
  logic [LineAddrW-1:0] s2_line;
  logic [IndexW-1:0]    s2_set;
  logic                 s2_changed_now;
  logic                 s2_window_line;
  logic                 s2_window_victim;
  logic                 s2_victim_dirty;
  pass_out_e            s2_outcome;
  wait_e                s2_wait;
  logic                 s2_alloc;
  logic                 s2_upgrade;
  logic                 s2_perform;
  logic                 s2_respond;
  logic                 s2_scrub;
  l1_state_wr_t         s2_state_wr;
  l1_state_wr_t         s2_state_intent;
  logic                 s2_tag_intent;
  logic [WordW-1:0]     s2_load_data;
  logic [ByteEnW-1:0]   s2_fwd_bytes;
  logic                 s2_replayed_intent_q;

  // S3 merge
  logic [ByteEnW-1:0]   s3_merge_be;
  logic [WordW-1:0]     s3_merged;
  logic [CodeW-1:0]     s3_code;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IndexW-1:0] set_of_word(input logic [WordAddrW-1:0] word);
    return word[WordSelW+:IndexW];
  endfunction

  function automatic logic bank_of_word(input logic [WordAddrW-1:0] word);
    return word[WordSelW-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Build the S0 candidates: thread queue heads, the drain, and the load on the bypass
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      cand[t]        = '0;
      cand[t].valid  = cp_tp_cand_i[t].valid;
      cand[t].kind   = PASS_LOAD;
      cand[t].thread = ThreadW'(t);
      cand[t].qidx   = cp_tp_cand_i[t].idx;
      cand[t].tag    = cp_tp_cand_i[t].tag;
      cand[t].word   = word_of(cp_tp_cand_i[t].addr);
      cand[t].be     = cp_tp_cand_i[t].be;
    end
    cand[DrainSource]        = '0;
    cand[DrainSource].valid  = sb_tp_drain_i.valid;
    cand[DrainSource].kind   = PASS_DRAIN;
    cand[DrainSource].thread = sb_tp_drain_i.thread;
    cand[DrainSource].sbidx  = sb_tp_drain_i.idx;
    cand[DrainSource].word   = sb_tp_drain_i.word;
    cand[DrainSource].be     = sb_tp_drain_i.be;
    cand[DrainSource].data   = sb_tp_drain_i.data;
    cand[BypassSource]        = '0;
    cand[BypassSource].valid  = cp_tp_bypass_i.valid;
    cand[BypassSource].kind   = PASS_LOAD;
    cand[BypassSource].thread = cp_tp_bypass_i.thread;
    cand[BypassSource].qidx   = cp_tp_bypass_i.idx;
    cand[BypassSource].tag    = cp_tp_bypass_i.tag;
    cand[BypassSource].word   = word_of(cp_tp_bypass_i.addr);
    cand[BypassSource].be     = cp_tp_bypass_i.be;
  end

  // Leave S3 free when a waiting response is urgent and no empty slot is already coming
  assign rsp_bubble = (mf_tp_rsp_urgent_i || cp_tp_rsp_urgent_i)
                   && (s1_q.valid && (s1_q.kind == PASS_LOAD))
                   && (s2_q.valid && (s2_q.kind == PASS_LOAD));

  // Keep candidates off rows with a write pending and off banks in use
  always_comb begin
    for (int unsigned c = 0; c <= Sources; c++) begin
      logic [IndexW-1:0] set;
      logic              bank;
      set  = set_of_word(cand[c].word);
      bank = bank_of_word(cand[c].word);
      cand_ok[c] = cand[c].valid && !h4_tp_bank_urgent_i[bank] && !l1_tp_err_busy_i
                && !(s3_q.wr_valid && (bank_of_word(s3_q.word) == bank))
                && !(s1_q.valid && (s1_q.kind == PASS_DRAIN) && (set_of_word(s1_q.word) == set)
                     && (bank_of_word(s1_q.word) == bank))
                && !(s2_q.valid && (s2_q.kind == PASS_DRAIN) && (set_of_word(s2_q.word) == set)
                     && (bank_of_word(s2_q.word) == bank))
                && !((cand[c].kind == PASS_LOAD) && rsp_bubble);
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

  // Find the threads that some queued candidate comes before in this cycle's order. The load on
  // the bypass loses only to those, so its late valid reaches the RAM address through one mux.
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

  assign bypass_win = cand_ok[BypassSource] && !thread_passed[cp_tp_bypass_i.thread];

  // Select the queued pass with an AND-OR mux
  always_comb begin
    queued_pass = '0;
    queued_src  = '0;
    for (int unsigned c = 0; c < Sources; c++) begin
      queued_pass = queued_pass | ({$bits(pass_t){queued_grant[c]}} & cand[c]);
      queued_src  = queued_src | ({SourceW{queued_grant[c]}} & SourceW'(c));
    end
  end

  always_comb begin
    s0_pick = bypass_win || queued_pick;
    s0_src  = bypass_win ? SourceW'(cp_tp_bypass_i.thread) : queued_src;
    s0_pass = bypass_win ? cand[BypassSource] : queued_pass;
    s0_pass.valid = s0_pick;
  end

  assign rr_d = !s0_pick ? rr_q : (32'(s0_src) == Sources - 1) ? '0 : s0_src + SourceW'(1);

  // Tell the sources which one was taken
  always_comb begin
    tp_cp_issue_o.valid  = s0_pick && (s0_pass.kind == PASS_LOAD);
    tp_cp_issue_o.thread = s0_pass.thread;
    tp_cp_issue_o.idx    = s0_pass.qidx;
    tp_sb_issue_o        = s0_pick && (s0_pass.kind == PASS_DRAIN);
    tp_sb_queued_pick_o  = queued_grant[DrainSource];
  end

  // Read the data row of every way
  always_comb begin
    tp_da_rd_s0_o.valid = s0_pick;
    tp_da_rd_s0_o.bank  = bank_of_word(s0_pass.word);
    tp_da_rd_s0_o.set   = set_of_word(s0_pass.word);
  end

  // Processor tag copy
  tsd_ram_1r1w #(
    .Depth(Sets),
    .Width(TagRowW)
  ) u_tag_ram (
    .clk_i    (clk_i),
    .rd_en_i  (s0_pick),
    .rd_addr_i(set_of_word(s0_pass.word)),
    .rd_data_o(ram_tag_row),
    .wr_en_i  (tp_sp_tag_wr_o.valid),
    .wr_addr_i(tp_sp_tag_wr_o.set),
    .wr_data_i(tp_sp_tag_wr_o.row)
  );

  // Line states and replacement
  tsd_line_state u_line_state (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tp_ls_rd_set_i      (s1_set),
    .ls_tp_rd_row_o      (ls_row),
    .ls_tp_rd_plru_o     (s1_plru),
    .sp_tp_state_rd_set_i(sp_tp_state_rd_set_i),
    .tp_sp_state_rd_row_o(tp_sp_state_rd_row_o),
    .sp_tp_state_wr_i    (sp_tp_state_wr_i),
    .mf_tp_state_wr_i    (mf_tp_state_wr_i),
    .tp_ls_state_wr_i    (s2_state_wr),
    .tp_ls_touch_valid_i (s2_respond || s2_perform || s2_alloc),
    .tp_ls_touch_set_i   (s2_set),
    .tp_ls_touch_way_i   (s2_alloc ? s2_look.victim_way : s2_look.hit_way)
  );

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

  assign s1_line = line_of_word(s1_q.word);
  assign s1_set  = set_of_word(s1_q.word);

  // See the tag write of S2 and the one that landed last cycle, which the RAM read missed
  always_comb begin
    s1_tag_row_plain = ram_tag_row;
    if (tag_wr_to_s1_q) begin
      s1_tag_row_plain = tag_wr_row_q;
    end
    s1_tag_row  = s1_tag_row_plain;
    s1_states   = ls_row;
    s1_bypassed = 1'b0;
    if (s2_q.valid && (s2_set == s1_set)) begin
      if (s2_tag_intent) begin
        s1_tag_row  = s2_look.new_tag_row;
        s1_bypassed = 1'b1;
      end
      if (s2_state_intent.valid) begin
        s1_states[s2_state_intent.way] = s2_state_intent.state;
        s1_bypassed                    = 1'b1;
      end
    end
  end

  // Compare tags and choose a victim
  function automatic lookup_t lookup_row(input line_state_e [Ways-1:0] states,
                                         input logic [TagRowW-1:0] tag_row,
                                         input logic [Ways-2:0] plru,
                                         input logic [LineAddrW-1:0] line);
    lookup_t          look;
    logic [Ways-1:0]  hit_vec;
    logic [Ways-1:0]  free_vec;
    logic [Ways-1:0]  usable_vec;
    logic [WayW-1:0]  plru_way;
    look = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      hit_vec[w]    = (states[w] != LS_I) && (tag_row[w*TagW+:TagW] == tag_of_line(line));
      free_vec[w]   = (states[w] == LS_I);
      usable_vec[w] = !is_transient(states[w]);
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        look.hit     = 1'b1;
        look.hit_way = WayW'(w);
      end
    end
    look.hit_state = states[look.hit_way];

    plru_way = plru[0] ? {1'b1, plru[2]} : {1'b0, plru[1]};
    for (int w = Ways - 1; w >= 0; w--) begin
      if (usable_vec[w]) begin
        look.victim_ok  = 1'b1;
        look.victim_way = WayW'(w);
      end
    end
    if (usable_vec[plru_way]) begin
      look.victim_way = plru_way;
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (free_vec[w]) begin
        look.victim_way = WayW'(w);
      end
    end
    look.victim_state = states[look.victim_way];
    look.victim_line  = {tag_row[look.victim_way*TagW+:TagW], set_of_line(line)};
    look.new_tag_row  = tag_row;
    look.new_tag_row[look.victim_way*TagW+:TagW] = tag_of_line(line);
    return look;
  endfunction

  // Look up the row as S2 intends to leave it, and as it is in case the S2 pass replays
  always_comb begin
    s1_look       = lookup_row(s1_states, s1_tag_row, s1_plru, s1_line);
    s1_look_plain = lookup_row(ls_row, s1_tag_row_plain, s1_plru, s1_line);

    s1_look.mshr_hit = mf_tp_lookup_s1_i.mshr_hit;
    s1_look.wb_hit   = wb_tp_lookup_hit_s1_i;
    s1_look.changed  = (sp_tp_state_wr_i.valid && (sp_tp_state_wr_i.set == s1_set))
                    || (mf_tp_state_wr_i.valid && (mf_tp_state_wr_i.set == s1_set));

    // Match the load's own older buffered stores on its word
    for (int unsigned e = 0; e < SbEntries; e++) begin
      s1_look.fwd[e] = (s1_q.kind == PASS_LOAD) && sb_tp_entry_i[e].valid
                    && (sb_tp_entry_i[e].thread == s1_q.thread)
                    && (sb_tp_entry_i[e].word == s1_q.word)
                    && cp_tp_sb_older_i[{s1_q.thread, s1_q.qidx}][e];
    end
    for (int unsigned e = 0; e < SbEntries; e++) begin
      if (s1_look.fwd[e] && !sb_tp_entry_i[e].in_mshr) begin
        s1_look.sb_pending = 1'b1;
      end
    end

    s1_look_plain.mshr_hit   = s1_look.mshr_hit;
    s1_look_plain.wb_hit     = s1_look.wb_hit;
    s1_look_plain.fwd        = s1_look.fwd;
    s1_look_plain.sb_pending = s1_look.sb_pending;
    s1_look_plain.changed    = s1_look.changed;
  end

  // Look up the MSHRs and writeback entries, and select the way's codeword
  assign tp_h4_lookup_valid_s1_o = s1_q.valid;
  assign tp_h4_lookup_line_s1_o  = s1_line;

  // Select with the plain lookup. A stable hit in the intended lookup is a stable hit on the same
  // way in the plain one, because S2 only ever makes a way transient or turns E into M, so the
  // select serves whichever lookup S2 takes.
  always_comb begin
    tp_da_sel_s1_o.valid = s1_q.valid && s1_look_plain.hit
                        && is_stable_valid(s1_look_plain.hit_state);
    tp_da_sel_s1_o.way   = s1_look_plain.hit_way;
    tp_da_sel_s1_o.word  = s1_q.word[RowSelW-1:0];
  end

  // Register S1 into S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q            <= '0;
      s2_look_q       <= '0;
      s2_look_plain_q <= '0;
    end else begin
      s2_q <= s1_q;
      if (s1_q.valid) begin
        s2_look_q       <= s1_look;
        s2_look_plain_q <= s1_look_plain;
      end
    end
  end

  // Take the plain lookup when the pass ahead replayed after S1 had seen its intended writes
  assign s2_look = s2_replayed_intent_q ? s2_look_plain_q : s2_look_q;

  assign s2_line = line_of_word(s2_q.word);
  assign s2_set  = set_of_word(s2_q.word);

  // Check this cycle's snoop and fill writes and the snoop window
  always_comb begin
    s2_changed_now   = (sp_tp_state_wr_i.valid && (sp_tp_state_wr_i.set == s2_set))
                    || (mf_tp_state_wr_i.valid && (mf_tp_state_wr_i.set == s2_set));
    s2_window_line   = 1'b0;
    s2_window_victim = 1'b0;
    for (int unsigned k = 0; k < SnoopWindow; k++) begin
      if (sp_tp_window_i[k].valid && (sp_tp_window_i[k].line == s2_line)) begin
        s2_window_line = 1'b1;
      end
      if (sp_tp_window_i[k].valid && (sp_tp_window_i[k].line == s2_look.victim_line)
          && (s2_look.victim_state != LS_I)) begin
        s2_window_victim = 1'b1;
      end
    end
    s2_victim_dirty = (s2_look.victim_state == LS_M) || (s2_look.victim_state == LS_O);
  end

  // Decide the outcome of the pass
  always_comb begin
    line_state_e hit_state;
    hit_state  = s2_look.hit_state;
    s2_outcome = OUT_REPLAY;
    s2_wait    = WAIT_NONE;
    s2_alloc   = 1'b0;
    s2_upgrade = 1'b0;
    s2_perform = 1'b0;
    s2_respond = 1'b0;

    if (s2_look.changed || s2_changed_now
        || ((s2_q.kind == PASS_LOAD) && cp_tp_blocked_i[{s2_q.thread, s2_q.qidx}])) begin
      s2_wait = WAIT_NONE;
    end else if (s2_look.mshr_hit) begin
      s2_wait = WAIT_LINE;
    end else if (s2_look.hit && is_transient(hit_state)) begin
      s2_wait = ((hit_state == LS_COPY_O) || (hit_state == LS_COPY_I)) ? WAIT_NONE : WAIT_LINE;
    end else if (s2_look.hit && (s2_q.kind == PASS_LOAD)) begin
      s2_outcome = OUT_DONE;
      s2_respond = 1'b1;
    end else if (s2_look.hit && is_writable(hit_state)) begin
      if (!s2_window_line) begin
        s2_outcome = OUT_DONE;
        s2_perform = 1'b1;
      end
    end else if (s2_look.hit) begin
      if (s2_window_line) begin
        s2_wait = WAIT_NONE;
      end else if (!mf_tp_alloc_ready_i) begin
        s2_wait = WAIT_MSHR_FREE;
      end else begin
        s2_outcome = OUT_TARGET;
        s2_upgrade = 1'b1;
      end
    end else if (s2_look.wb_hit) begin
      s2_wait = WAIT_WB;
    end else if ((s2_q.kind == PASS_LOAD) && s2_look.sb_pending) begin
      s2_wait = WAIT_SB;
    end else if (!s2_look.victim_ok) begin
      s2_wait = WAIT_ANY;
    end else if (s2_window_line || s2_window_victim) begin
      s2_wait = WAIT_NONE;
    end else if (!mf_tp_alloc_ready_i) begin
      s2_wait = WAIT_MSHR_FREE;
    end else if (s2_victim_dirty && !wb_tp_victim_ready_i) begin
      s2_wait = WAIT_VICTIM;
    end else begin
      s2_outcome = OUT_TARGET;
      s2_alloc   = 1'b1;
    end

    if (!s2_q.valid) begin
      s2_outcome = OUT_REPLAY;
      s2_alloc   = 1'b0;
      s2_upgrade = 1'b0;
      s2_perform = 1'b0;
      s2_respond = 1'b0;
    end
  end

  // Work out the tag and state writes the pass makes if it goes ahead
  always_comb begin
    s2_state_intent = '0;
    s2_tag_intent   = 1'b0;
    if (s2_q.valid && !s2_look.mshr_hit) begin
      if (!s2_look.hit && s2_look.victim_ok) begin
        s2_state_intent.valid = 1'b1;
        s2_state_intent.way   = s2_look.victim_way;
        s2_state_intent.state = LS_FILL;
        s2_tag_intent         = 1'b1;
      end else if (s2_look.hit && (s2_q.kind == PASS_DRAIN)) begin
        s2_state_intent.way = s2_look.hit_way;
        unique case (s2_look.hit_state)
          LS_E: begin
            s2_state_intent.valid = 1'b1;
            s2_state_intent.state = LS_M;
          end
          LS_S: begin
            s2_state_intent.valid = 1'b1;
            s2_state_intent.state = LS_UPG_S;
          end
          LS_O: begin
            s2_state_intent.valid = 1'b1;
            s2_state_intent.state = LS_UPG_O;
          end
          default: ;
        endcase
      end
    end
    s2_state_intent.set = s2_set;
  end

  always_comb begin
    s2_state_wr       = s2_state_intent;
    s2_state_wr.valid = s2_state_intent.valid && (s2_alloc || s2_upgrade || s2_perform);
  end

  // Catch a younger pass that saw a write which then did not happen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_replayed_intent_q <= 1'b0;
    end else begin
      s2_replayed_intent_q <= s1_q.valid && s1_bypassed && (s2_outcome == OUT_REPLAY);
    end
  end

  // Write the tag row to both copies at allocation
  always_comb begin
    tp_sp_tag_wr_o.valid = s2_alloc;
    tp_sp_tag_wr_o.set   = s2_set;
    tp_sp_tag_wr_o.row   = s2_look.new_tag_row;
  end

  // Keep the row for S1, whose RAM read in S0 misses it, and compare sets now to spare S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_to_s1_q <= 1'b0;
    end else begin
      tag_wr_to_s1_q <= tp_sp_tag_wr_o.valid && (tp_sp_tag_wr_o.set == set_of_word(s0_pass.word));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_row_q <= '0;
    end else if (tp_sp_tag_wr_o.valid) begin
      tag_wr_row_q <= tp_sp_tag_wr_o.row;
    end
  end

  // Allocate the MSHR and hand over a dirty victim
  always_comb begin
    tp_mf_alloc_s2_o               = '0;
    tp_mf_alloc_s2_o.valid         = s2_alloc || s2_upgrade;
    tp_mf_alloc_s2_o.line          = s2_line;
    tp_mf_alloc_s2_o.way           = s2_upgrade ? s2_look.hit_way : s2_look.victim_way;
    tp_mf_alloc_s2_o.req           = s2_upgrade ? MREQ_UPGRADE
                                   : (s2_q.kind == PASS_DRAIN) ? MREQ_UNIQUE : MREQ_SHARED;
    tp_mf_alloc_s2_o.target.kind   = (s2_q.kind == PASS_DRAIN) ? TGT_STORE : TGT_LOAD;
    tp_mf_alloc_s2_o.target.thread = s2_q.thread;
    tp_mf_alloc_s2_o.target.tag    = s2_q.tag;
    tp_mf_alloc_s2_o.target.word   = s2_q.word[WordSelW-1:0];
    tp_mf_alloc_s2_o.target.be     = s2_q.be;
    tp_mf_alloc_s2_o.target.data   = s2_q.data;
    tp_mf_alloc_s2_o.target.amo_fn = AMO_SWAP;
    tp_mf_alloc_s2_o.target.sb_idx = s2_q.sbidx;

    tp_wb_victim_s2_o       = '0;
    tp_wb_victim_s2_o.valid = s2_alloc && s2_victim_dirty;
    tp_wb_victim_s2_o.line  = s2_look.victim_line;
    tp_wb_victim_s2_o.way   = s2_look.victim_way;
    tp_wb_victim_s2_o.state = s2_look.victim_state;
  end

  // Report the outcome to the source of the pass
  always_comb begin
    tp_cp_result_s2_o.valid   = s2_q.valid && (s2_q.kind == PASS_LOAD);
    tp_cp_result_s2_o.thread  = s2_q.thread;
    tp_cp_result_s2_o.idx     = s2_q.qidx;
    tp_cp_result_s2_o.outcome = s2_outcome;
    tp_cp_result_s2_o.wait_on = s2_wait;
    tp_sb_result_s2_o.valid   = s2_q.valid && (s2_q.kind == PASS_DRAIN);
    tp_sb_result_s2_o.idx     = s2_q.sbidx;
    tp_sb_result_s2_o.outcome = s2_outcome;
    tp_sb_result_s2_o.wait_on = s2_wait;
  end

  // Forward the youngest older buffered byte over the array word
  always_comb begin
    s2_load_data = da_tp_out_s2_i.word;
    s2_fwd_bytes = '0;
    for (int unsigned b = 0; b < ByteEnW; b++) begin
      for (int unsigned e = 0; e < SbEntries; e++) begin
        logic youngest;
        youngest = s2_look.fwd[e] && sb_tp_entry_i[e].valid && sb_tp_entry_i[e].be[b];
        for (int unsigned f = 0; f < SbEntries; f++) begin
          if (s2_look.fwd[f] && sb_tp_entry_i[f].valid && sb_tp_entry_i[f].be[b]
              && sb_tp_older_i[f][e]) begin
            youngest = 1'b0;
          end
        end
        if (youngest) begin
          s2_load_data[8*b+:8] = sb_tp_entry_i[e].data[8*b+:8];
          s2_fwd_bytes[b]      = 1'b1;
        end
      end
    end
  end

  // Write the corrected row back when a load hit a correctable error
  assign s2_scrub = s2_respond && da_tp_out_s2_i.corrected;

  // Register S2 into S3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q.rsp_valid <= s2_respond;
      s3_q.wr_valid  <= s2_perform || s2_scrub;
      s3_q.store     <= s2_perform;
      if (s2_respond || s2_perform) begin
        s3_q.rsp.thread    <= s2_q.thread;
        s3_q.rsp.tag       <= s2_q.tag;
        s3_q.rsp.data      <= s2_load_data;
        s3_q.rsp.status    <= (da_tp_out_s2_i.uncorrectable && ((s2_fwd_bytes & s2_q.be) != s2_q.be))
                              ? RSP_POISON : RSP_OKAY;
        s3_q.qidx          <= s2_q.qidx;
        s3_q.word          <= s2_q.word;
        s3_q.be            <= s2_q.be;
        s3_q.corrected     <= da_tp_out_s2_i.corrected;
        s3_q.uncorrectable <= da_tp_out_s2_i.uncorrectable;
        s3_q.wr_way        <= s2_look.hit_way;
        s3_q.row           <= da_tp_out_s2_i.row;
        s3_q.old_word      <= da_tp_out_s2_i.word;
        s3_q.old_poison    <= da_tp_out_s2_i.uncorrectable;
        s3_q.store_data    <= s2_q.data;
        s3_q.sbidx         <= s2_q.sbidx;
        s3_q.thread        <= s2_q.thread;
      end
    end
  end

  // Merge the store bytes and re-encode the word; a scrub keeps the corrected word as it is
  assign s3_merge_be = s3_q.store ? s3_q.be : '0;

  always_comb begin
    s3_merged = s3_q.old_word;
    for (int unsigned b = 0; b < ByteEnW; b++) begin
      if (s3_merge_be[b]) begin
        s3_merged[8*b+:8] = s3_q.store_data[8*b+:8];
      end
    end
  end

  tsd_secded_enc u_enc (
    .data_i  (s3_merged),
    .poison_i(s3_q.old_poison && (s3_merge_be != '1)),
    .code_o  (s3_code)
  );

  // Write the merged row and answer the core
  always_comb begin
    tp_da_wr_s3_o       = '0;
    tp_da_wr_s3_o.valid = s3_q.wr_valid;
    tp_da_wr_s3_o.bank  = bank_of_word(s3_q.word);
    tp_da_wr_s3_o.set   = set_of_word(s3_q.word);
    tp_da_wr_s3_o.way   = s3_q.wr_way;
    tp_da_wr_s3_o.row   = s3_q.row;
    tp_da_wr_s3_o.row[s3_q.word[RowSelW-1:0]*CodeW+:CodeW] = s3_code;

    tp_cp_rsp_s3_o.valid = s3_q.rsp_valid;
    tp_cp_rsp_s3_o.idx   = s3_q.qidx;
    tp_cp_rsp_s3_o.rsp   = s3_q.rsp;

    tp_sb_perform_valid_s3_o = s3_q.store;
    tp_sb_perform_idx_s3_o   = s3_q.sbidx;
  end

  // Publish row writes pending in S1 to S3
  always_comb begin
    tp_h4_pend_wr_o         = '0;
    tp_h4_pend_wr_o[0].valid = s1_q.valid && (s1_q.kind == PASS_DRAIN) && s1_look_plain.hit;
    tp_h4_pend_wr_o[0].bank  = bank_of_word(s1_q.word);
    tp_h4_pend_wr_o[0].set   = s1_set;
    tp_h4_pend_wr_o[0].way   = s1_look_plain.hit_way;
    tp_h4_pend_wr_o[1].valid = s2_q.valid && (s2_q.kind == PASS_DRAIN) && s2_look.hit;
    tp_h4_pend_wr_o[1].bank  = bank_of_word(s2_q.word);
    tp_h4_pend_wr_o[1].set   = s2_set;
    tp_h4_pend_wr_o[1].way   = s2_look.hit_way;
    tp_h4_pend_wr_o[2].valid = s3_q.wr_valid;
    tp_h4_pend_wr_o[2].bank  = bank_of_word(s3_q.word);
    tp_h4_pend_wr_o[2].set   = set_of_word(s3_q.word);
    tp_h4_pend_wr_o[2].way   = s3_q.wr_way;
  end

  // Record the bound load and the performed store
  always_comb begin
    tp_perf_o          = '0;
    tp_perf_o[0].valid = s3_q.rsp_valid;
    tp_perf_o[0].kind  = PERF_LOAD;
    tp_perf_o[0].thread = s3_q.rsp.thread;
    tp_perf_o[0].tag   = s3_q.rsp.tag;
    tp_perf_o[0].addr  = s3_q.word;
    tp_perf_o[0].be    = s3_q.be;
    tp_perf_o[0].rdata = s3_q.rsp.data;
    tp_perf_o[1].valid = s3_q.store;
    tp_perf_o[1].kind  = PERF_STORE;
    tp_perf_o[1].thread = s3_q.thread;
    tp_perf_o[1].addr  = s3_q.word;
    tp_perf_o[1].be    = s3_q.be;
    tp_perf_o[1].wdata = s3_q.store_data;
  end

  // Log array errors seen by loads
  always_comb begin
    tp_regs_err_o       = '0;
    tp_regs_err_o.valid = s3_q.rsp_valid && (s3_q.corrected || s3_q.uncorrectable);
    tp_regs_err_o.kind  = s3_q.uncorrectable ? ERR_ECC_UNCORR : ERR_ECC_CORR;
    tp_regs_err_o.src   = AgentId;
    tp_regs_err_o.addr  = {s3_q.word, 3'b000};
  end

endmodule
