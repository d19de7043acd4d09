// Tag pipeline S1 tag and state lookup

module tsd_tag_pipe_lookup
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
(
  input  logic                                           clk_i,
  input  logic                                           rst_ni,

  // Array read in S0 and the pass in S1
  // The bank of the S0 read is not needed by the tag RAM
  /* verilator lint_off UNUSEDSIGNAL */
  input  da_rd_t                                         s0_read_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  tp_pass_t                                       s1_pass_i,

  // Tag RAM write and line-state read
  input  l1_tag_wr_t                                     tag_wr_i,
  input  line_state_e  [Ways-1:0]                        ls_row_i,
  input  logic         [Ways-2:0]                        ls_plru_i,

  // Writes the pass in S2 intends to make
  input  logic                                           s2_valid_i,
  input  logic         [IndexW-1:0]                      s2_set_i,
  input  logic                                           s2_tag_intent_i,
  input  logic         [TagRowW-1:0]                     s2_new_tag_row_i,
  // The set is compared by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_state_wr_t                                   s2_state_intent_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // MSHR file, writeback buffer, snoop and fill writes, store buffer
  output logic                                           tp_h4_lookup_valid_s1_o,
  output logic         [LineAddrW-1:0]                   tp_h4_lookup_line_s1_o,
  // The writeback hit comes on its own port
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_lookup_t                                     mf_tp_lookup_s1_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                           wb_tp_lookup_hit_s1_i,
  // Only the valid flag and set of a snoop or fill write are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_state_wr_t                                   sp_tp_state_wr_i,
  input  l1_state_wr_t                                   mf_tp_state_wr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  sb_view_t     [SbEntries-1:0]                   sb_tp_entry_i,
  input  logic         [QueueSlots-1:0][SbEntries-1:0]   cp_tp_sb_older_i,

  // Lines that forward-progress windows keep from eviction
  input  au_protect_t  [ThreadsPerCore-1:0]              au_tp_protect_i,
  input  l1_mshr_line_t [Mshrs-1:0]                      mf_tp_cbo_line_i,

  // Data array way select
  output da_sel_t                                        tp_da_sel_s1_o,

  // Lookup as seen in S1
  output line_state_e  [Ways-1:0]                        s1_states_o,
  output logic         [TagRowW-1:0]                     s1_tag_row_o,
  output logic                                           s1_bypassed_o,
  output tp_look_t                                       s1_look_plain_o,

  // Registered into S2
  output tp_pass_t                                       s2_pass_o,
  output tp_look_t                                       s2_look_o,
  output tp_look_t                                       s2_look_plain_o
);

  tp_pass_t s2_q;
  tp_look_t s2_look_q;
  tp_look_t s2_look_plain_q;
  logic [TagRowW-1:0] tag_wr_row_q;
  logic               tag_wr_to_s1_q;

  logic [TagRowW-1:0]      ram_tag_row;
  logic [TagRowW-1:0]      s1_tag_row;
  line_state_e [Ways-1:0]  s1_states;
  logic                    s1_bypassed;
  tp_look_t                s1_look;
  tp_look_t                s1_look_plain;
  logic [TagRowW-1:0]      s1_tag_row_plain;
  tp_pass_t                s1_pass;
  logic [LineAddrW-1:0]    s1_line;
  logic [IndexW-1:0]       s1_set;
  logic [Ways-1:0]         s1_protected;
  logic [Ways-1:0]         s1_cbo_tag;
  logic                    s2_cbo;
  logic [Ways-1:0]         s1_held;
  logic [Ways-1:0]         s1_held_plain;

  // Processor tag copy
  tsd_ram_1r1w #(
    .Depth(Sets),
    .Width(TagRowW)
  ) u_tag_ram (
    .clk_i    (clk_i),
    .rd_en_i  (s0_read_i.valid),
    .rd_addr_i(s0_read_i.set),
    .rd_data_o(ram_tag_row),
    .wr_en_i  (tag_wr_i.valid),
    .wr_addr_i(tag_wr_i.set),
    .wr_data_i(tag_wr_i.row)
  );

  // Keep the row for S1, whose RAM read in S0 misses it, and compare sets now to spare S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_to_s1_q <= 1'b0;
    end else begin
      tag_wr_to_s1_q <= tag_wr_i.valid && (tag_wr_i.set == s0_read_i.set);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_row_q <= '0;
    end else if (tag_wr_i.valid) begin
      tag_wr_row_q <= tag_wr_i.row;
    end
  end

  assign s1_set = set_of_word(s1_pass_i.word);

  // See the tag write of S2 and the one that landed last cycle, which the RAM read missed
  always_comb begin
    s1_tag_row_plain = ram_tag_row;
    if (tag_wr_to_s1_q) begin
      s1_tag_row_plain = tag_wr_row_q;
    end
    s1_tag_row  = s1_tag_row_plain;
    s1_states   = ls_row_i;
    s1_bypassed = 1'b0;
    if (s2_valid_i && (s2_set_i == s1_set)) begin
      if (s2_tag_intent_i) begin
        s1_tag_row  = s2_new_tag_row_i;
        s1_bypassed = 1'b1;
      end
      if (s2_state_intent_i.valid) begin
        s1_states[s2_state_intent_i.way] = s2_state_intent_i.state;
        s1_bypassed                      = 1'b1;
      end
    end
  end

  // Give a maintenance walk pass the line its way holds now. A pass on a way that S2 intends to
  // fill sees the new line in FILL and replays.
  always_comb begin
    s1_pass = s1_pass_i;
    if ((s1_pass_i.kind == PASS_MAINT) && s1_pass_i.walk) begin
      s1_pass.word = {s1_tag_row[s1_pass_i.way*TagW+:TagW], s1_set, {WordSelW{1'b0}}};
    end
  end

  assign s1_line = line_of_word(s1_pass.word);

  // Find the ways that a forward-progress window or a CBO keeps from eviction. A CBO leaves its
  // line stable, so its way is found by tag and not through a transient state.
  always_comb begin
    s1_protected = '0;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      if (au_tp_protect_i[t].valid && (set_of_line(au_tp_protect_i[t].line) == s1_set)) begin
        s1_protected[au_tp_protect_i[t].way] = 1'b1;
      end
    end
  end

  // Count the CBO in S2 as if it had allocated, because its outcome comes too late in the cycle.
  // The only way S2 retags is one it fills, which is transient and never a victim, so the
  // tags compare on the row as read. A walk pass that missed its own way is left out. Its line
  // is the stale tag of an invalid way, and after a rewind it sits in S2 each time the walk
  // brings the valid copy of that line to S1, which would hold that position for ever.
  assign s2_cbo = s2_q.valid && ((s2_q.kind == PASS_ATOMIC) || (s2_q.kind == PASS_MAINT))
               && (s2_q.op inside {OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL})
               && (!s2_q.walk || s2_look_q.hit || s2_look_plain_q.hit);

  always_comb begin
    s1_cbo_tag = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (mf_tp_cbo_line_i[m].valid && (set_of_line(mf_tp_cbo_line_i[m].line) == s1_set)
            && (s1_tag_row_plain[w*TagW+:TagW] == tag_of_line(mf_tp_cbo_line_i[m].line))) begin
          s1_cbo_tag[w] = 1'b1;
        end
      end
      if (s2_cbo && (set_of_word(s2_q.word) == s1_set)
          && (s1_tag_row_plain[w*TagW+:TagW] == tag_of_line(line_of_word(s2_q.word)))) begin
        s1_cbo_tag[w] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      s1_held[w]       = s1_protected[w] || (s1_cbo_tag[w] && (s1_states[w] != LS_I));
      s1_held_plain[w] = s1_protected[w] || (s1_cbo_tag[w] && (ls_row_i[w] != LS_I));
    end
  end

  // Compare tags and choose a victim
  function automatic tp_look_t lookup_row(
      input line_state_e [Ways-1:0] states, input logic [TagRowW-1:0] tag_row,
      input logic [Ways-2:0] plru, input logic [Ways-1:0] held, input logic [LineAddrW-1:0] line);
    tp_look_t         look;
    logic [Ways-1:0]  hit_vec;
    logic [Ways-1:0]  free_vec;
    logic [Ways-1:0]  usable_vec;
    logic [WayW-1:0]  plru_way;
    look = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      hit_vec[w]    = (states[w] != LS_I) && (tag_row[w*TagW+:TagW] == tag_of_line(line));
      free_vec[w]   = (states[w] == LS_I);
      usable_vec[w] = !is_transient(states[w]) && !held[w];
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        look.hit     = 1'b1;
        look.hit_way = WayW'(w);
      end
    end
    look.hit_state = states[look.hit_way];
    look.hit_held  = held[look.hit_way];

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
    s1_look       = lookup_row(s1_states, s1_tag_row, ls_plru_i, s1_held, s1_line);
    s1_look_plain = lookup_row(ls_row_i, s1_tag_row_plain, ls_plru_i, s1_held_plain, s1_line);

    // Keep a walk pass on its own way. An invalid way can still hold the tag of a line that was
    // later filled into another way, and the pass must leave that line to its own position.
    if ((s1_pass_i.kind == PASS_MAINT) && s1_pass_i.walk) begin
      if (s1_look.hit_way != s1_pass_i.way) begin
        s1_look.hit = 1'b0;
      end
      if (s1_look_plain.hit_way != s1_pass_i.way) begin
        s1_look_plain.hit = 1'b0;
      end
    end

    s1_look.mshr_hit      = mf_tp_lookup_s1_i.mshr_hit;
    s1_look.mshr_idx      = mf_tp_lookup_s1_i.mshr_idx;
    s1_look.mshr_merge_ok = mf_tp_lookup_s1_i.mshr_merge_ok;
    s1_look.mshr_bcast    = mf_tp_lookup_s1_i.mshr_hit && mf_tp_lookup_s1_i.mshr_bcast;
    s1_look.notice_hit    = mf_tp_lookup_s1_i.notice_hit;

    // Keep a load off the array copy once its MSHR has committed, since the MSHR's stores then
    // perform in the line buffer, and while it holds an older load of the same thread
    s1_look.mshr_hold = mf_tp_lookup_s1_i.mshr_hit
                     && (mf_tp_lookup_s1_i.mshr_committed
                         || mf_tp_lookup_s1_i.mshr_load_threads[s1_pass_i.thread]);
    s1_look.wb_hit   = wb_tp_lookup_hit_s1_i;
    s1_look.changed  = (sp_tp_state_wr_i.valid && (sp_tp_state_wr_i.set == s1_set))
                    || (mf_tp_state_wr_i.valid && (mf_tp_state_wr_i.set == s1_set));

    // Match the load's own older buffered stores on its word
    for (int unsigned e = 0; e < SbEntries; e++) begin
      s1_look.fwd[e] = (s1_pass_i.kind == PASS_LOAD) && sb_tp_entry_i[e].valid
                    && (sb_tp_entry_i[e].thread == s1_pass_i.thread)
                    && (sb_tp_entry_i[e].word == s1_pass_i.word)
                    && cp_tp_sb_older_i[{s1_pass_i.thread, s1_pass_i.qidx}][e];
    end
    for (int unsigned e = 0; e < SbEntries; e++) begin
      if (s1_look.fwd[e] && !sb_tp_entry_i[e].in_mshr) begin
        s1_look.sb_pending = 1'b1;
      end
    end

    s1_look_plain.mshr_hit      = s1_look.mshr_hit;
    s1_look_plain.mshr_idx      = s1_look.mshr_idx;
    s1_look_plain.mshr_merge_ok = s1_look.mshr_merge_ok;
    s1_look_plain.mshr_hold     = s1_look.mshr_hold;
    s1_look_plain.mshr_bcast    = s1_look.mshr_bcast;
    s1_look_plain.notice_hit    = s1_look.notice_hit;
    s1_look_plain.wb_hit     = s1_look.wb_hit;
    s1_look_plain.fwd        = s1_look.fwd;
    s1_look_plain.sb_pending = s1_look.sb_pending;
    s1_look_plain.changed    = s1_look.changed;
  end

  // Look up the MSHRs and writeback entries, and select the way's codeword
  assign tp_h4_lookup_valid_s1_o = s1_pass_i.valid;
  assign tp_h4_lookup_line_s1_o  = s1_line;

  // Select with the plain lookup. A readable hit in the intended lookup is a readable hit on the
  // same way in the plain one, because S2 only ever turns S or O into UPG_S or UPG_O, E into M,
  // or a missed way into FILL, so the select serves whichever lookup S2 takes.
  // A walk pass reads no data, so the select compares the line the pass brought and leaves out
  // the walk's line, which S2's tag write can change late in the cycle.
  always_comb begin
    tp_da_sel_s1_o = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (is_readable(ls_row_i[w])
          && (s1_tag_row_plain[w*TagW+:TagW] == tag_of_line(line_of_word(s1_pass_i.word)))) begin
        tp_da_sel_s1_o.valid = s1_pass_i.valid && !s1_pass_i.walk;
        tp_da_sel_s1_o.way   = WayW'(w);
      end
    end
    tp_da_sel_s1_o.word = s1_pass_i.word[RowSelW-1:0];
  end

  // Register S1 into S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q            <= '0;
      s2_look_q       <= '0;
      s2_look_plain_q <= '0;
    end else begin
      s2_q <= s1_pass;
      if (s1_pass_i.valid) begin
        s2_look_q       <= s1_look;
        s2_look_plain_q <= s1_look_plain;
      end
    end
  end

  assign s1_states_o     = s1_states;
  assign s1_tag_row_o    = s1_tag_row;
  assign s1_bypassed_o   = s1_bypassed;
  assign s1_look_plain_o = s1_look_plain;
  assign s2_pass_o       = s2_q;
  assign s2_look_o       = s2_look_q;
  assign s2_look_plain_o = s2_look_plain_q;

endmodule
