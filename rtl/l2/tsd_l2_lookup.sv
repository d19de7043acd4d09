// L2 bank lookup pipeline in the snoop window

module tsd_l2_lookup
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Bus
    input  bus_snoop_t  bus_lookup_snoop_i,
    output bus_sresp_t  lookup_bus_sresp_o,
    input  bus_commit_t bus_lookup_commit_i,

    // Tag array
    output logic                    lookup_tags_rd_en_o,
    output logic       [L2SetW-1:0] lookup_tags_rd_set_o,
    input  l2_row_t                 tags_lookup_row_i,
    input  l2_tag_wr_t              bank_lookup_tag_wr_i,
    input  logic                    tags_lookup_sweep_i,

    // MSHR file
    input  l2_hold_t  [L2Mshrs-1:0] mshr_lookup_hold_i,
    input  logic      [  L2MshrW:0] mshr_lookup_free_i,
    output l2_alloc_t               lookup_mshr_alloc_o,

    // Hit queue
    input  logic            [L2HitW:0] hitq_lookup_count_i,
    output logic                       lookup_hitq_reserve_o,
    output l2_hit_resolve_t            lookup_hitq_resolve_o,

    // Data array read of a hit, at T+2
    output l2_data_rd_t lookup_data_rd_o,

    // State write at the commit, and notices that the MSHRs take
    output l2_tag_wr_t lookup_tag_wr_o,
    output logic       lookup_tag_port_busy_o,
    output l2_notice_t lookup_mshr_notice_o,

    // Maintenance walk
    output logic          lookup_walk_slot_busy_o,
    input  l2_walk_pass_t walk_lookup_pass_i,
    input  maint_op_e     walk_lookup_op_i,
    output l2_walk_pass_t lookup_walk_retry_o,
    output logic          lookup_walk_busy_o
);

  // MSHR reservations, one per L1, hold an MSHR from this many cycles after the kill
  localparam int unsigned RsvAgents = MaxCores;
  localparam int unsigned RsvHoldCycles = 224;
  localparam int unsigned RsvIdleCycles = 2047;
  localparam int unsigned HoldsW = $clog2(RsvAgents + 1);

  typedef struct packed {
    l2_look_info_t       info;
    l2_row_t             row;
    logic                hit;
    logic [L2WayW-1:0]   way;
    logic                held;
    logic [L2Ways-1:0]   busy_ways;
    logic                walk;
    logic                notice;
    logic [MaxCores-1:0] notice_clear;
  } stage_two_t;

  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [MaxCores-1:0]  clear;
  } notice_slot_t;

  // Pipeline registers
  l2_look_info_t             stage_one_q;
  logic                      walk_one_q;
  logic        [ L2WayW-1:0] walk_way_one_q;
  logic        [ L2SetW-1:0] walk_set_one_q;
  stage_two_t                stage_two_q;
  l2_look_late_t             stage_three_q;
  l2_look_late_t             stage_four_q;
  l2_tag_wr_t                tag_wr_last_q;
  logic        [ L2WayW-1:0] victim_ptr_q;
  logic                      notice_one_q;
  logic       [MaxCores-1:0] notice_clear_one_q;

  // Notice queue
  notice_slot_t [L2Notices-1:0] notice_q;
  logic         [L2Notices-1:0] notice_free;
  logic         [L2Notices-1:0] notice_pick;
  logic         [L2Notices-1:0] notice_cancel;
  logic         [L2Notices-1:0] notice_slot;
  notice_slot_t                 notice_head;
  logic                         notice_own;
  logic                         notice_push;
  logic                         notice_drop;
  logic                         notice_issue;
  logic                         own_slot;
  l2_taken_t                    taken_four;
  logic                         cancel_one;
  logic                         cancel_two;
  logic                         cancel_three;

  // T+1
  logic        [ L2SetW-1:0] set_one;
  l2_row_t                   row_one;
  logic        [ L2Ways-1:0] match_one;
  logic                      hit_one;
  logic                      held_one;
  logic        [ L2Ways-1:0] busy_ways_one;
  logic        [ L2WayW-1:0] way_one;
  logic        [LineAddrW-1:0] line_one;

  // T+2
  l2_look_info_t             info_two;
  l2_row_t                   row_two;
  logic        [ L2SetW-1:0] set_two;
  logic                      acts_two;
  logic                      hit_two;
  logic                      is_read_two;
  logic                      is_make_unique_two;
  logic                      is_write_back_two;
  logic                      is_clean_two;
  logic                      held_two;
  logic                      victim_taken_two;
  logic                      needs_mshr_two;
  logic                      needs_hitq_two;
  logic                      mshr_avail_two;
  logic                      mshr_turn_two;
  logic                      mshr_take_two;
  logic        [ HoldsW-1:0] rsv_ahead;
  logic                      mshr_ok_two;
  logic                      mshr_want_two;
  logic                      rsv_match_two;
  logic                      rsv_own_two;
  logic                      rsv_wait_two;
  logic        [ HoldsW-1:0] rsv_holds;
  logic                      rsv_set_two;
  logic        [RsvAgents-1:0] rsv_expire;
  logic        [RsvAgents-1:0] rsv_gone;
  logic                      rsv_done_four;
  logic                      rsv_three_q;
  logic                      rsv_four_q;
  logic        [L2MshrW+1:0] mshr_held_count;
  logic                      mshr_spare_two;
  logic                      hitq_avail_two;
  logic                      clean_kill_two;
  logic                      kill_two;
  logic                      mshr_res_two;
  logic        [L2MshrW+1:0] mshr_res_count;
  logic        [ L2Ways-1:0] busy_ways_two;
  logic        [ L2Ways-1:0] class_free;
  logic        [ L2Ways-1:0] class_quiet;
  logic        [ L2Ways-1:0] class_outside;
  logic        [ L2Ways-1:0] class_any;
  logic        [ L2Ways-1:0] victim_class;
  logic                      victim_sel_two;
  logic                      victim_near_two;
  logic                      walk_valid_two;
  logic                      walk_dirty_two;
  logic                      walk_present_two;
  logic                      walk_need_mshr_two;
  logic                      walk_want_two;
  logic                      walk_retry_two;
  logic                      walk_take_two;
  logic                      walk_res_two;
  l2_look_late_t             stage_three_d;

  // T+3
  logic                      victim_older_three;
  logic        [ L2Ways-1:0] victim_other_three;
  logic        [ L2Ways-1:0] victim_mask_three;
  logic        [ L2Ways-1:0] victim_spare_three;
  logic        [ L2WayW-1:0] victim_way_three;

  // T+4
  l2_alloc_t                 alloc_four;

  // First way at or after start, wrapping: the lowest set bit at or above start if there is
  // one, else the lowest set bit of all
  function automatic logic [L2WayW-1:0] first_from(input logic [L2Ways-1:0] ways,
                                                   input logic [L2WayW-1:0] start);
    logic [L2Ways-1:0] upper;
    logic [L2Ways-1:0] from;
    logic [L2Ways-1:0] lowest;
    logic [L2WayW-1:0] pick;
    upper  = ways & ({L2Ways{1'b1}} << start);
    from   = (upper != '0) ? upper : ways;
    lowest = from & (~from + 1'b1);
    pick   = '0;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      if (lowest[w]) begin
        pick = L2WayW'(w);
      end
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // T: read the tag row of every broadcast to this bank

  assign own_slot = bus_lookup_snoop_i.valid && (l2_bank_of(bus_lookup_snoop_i.line) == BankId);

  // Give a free slot to a queued notice first, then to the walk, which the walk unit only
  // offers when neither wants it
  assign notice_issue = (notice_slot != '0) && !own_slot && !tags_lookup_sweep_i;
  assign lookup_walk_slot_busy_o = own_slot || notice_issue;

  assign lookup_tags_rd_en_o = lookup_walk_slot_busy_o || walk_lookup_pass_i.valid;
  always_comb begin
    if (notice_issue) begin
      lookup_tags_rd_set_o = l2_set_of(notice_head.line);
    end else if (walk_lookup_pass_i.valid) begin
      lookup_tags_rd_set_o = walk_lookup_pass_i.set;
    end else begin
      lookup_tags_rd_set_o = l2_set_of(bus_lookup_snoop_i.line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_one_q    <= '0;
      tag_wr_last_q  <= '0;
      walk_one_q     <= 1'b0;
      walk_way_one_q <= '0;
      walk_set_one_q <= '0;
      notice_one_q       <= 1'b0;
      notice_clear_one_q <= '0;
    end else begin
      stage_one_q.valid   <= bus_lookup_snoop_i.valid;
      stage_one_q.own     <= own_slot && (bus_lookup_snoop_i.src != AgentW'(MemAgent));
      stage_one_q.tid     <= bus_lookup_snoop_i.tid;
      stage_one_q.src     <= bus_lookup_snoop_i.src;
      stage_one_q.src_tag <= bus_lookup_snoop_i.src_tag;
      stage_one_q.cmd     <= bus_lookup_snoop_i.cmd;
      stage_one_q.line    <= bus_lookup_snoop_i.line;
      stage_one_q.set     <= l2_set_of(bus_lookup_snoop_i.line);
      tag_wr_last_q       <= bank_lookup_tag_wr_i;
      walk_one_q          <= walk_lookup_pass_i.valid;
      walk_way_one_q      <= walk_lookup_pass_i.way;
      walk_set_one_q      <= walk_lookup_pass_i.set;

      notice_one_q        <= notice_issue && ((notice_cancel & notice_pick) == '0);
      notice_clear_one_q  <= notice_head.clear;

      // Give a walk pass the line of tag zero in its set until T+1 names its line. A broadcast
      // to another bank in the same slot needs only its ID from here on.
      if (walk_lookup_pass_i.valid) begin
        stage_one_q.line <= l2_line_of('0, walk_lookup_pass_i.set, BankId);
      end
      if (notice_issue) begin
        stage_one_q.line <= notice_head.line;
        stage_one_q.set  <= l2_set_of(notice_head.line);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // T+1: compare the tags

  // Take the walk's set apart from the broadcast's, to keep the walk's late offer off the
  // registers of the set
  assign set_one = walk_one_q ? walk_set_one_q : stage_one_q.set;

  // Apply the write of the read's own edge, which the array does not return, and this cycle's
  always_comb begin
    row_one = l2_forward(tags_lookup_row_i, set_one, tag_wr_last_q);
    row_one = l2_forward(row_one, set_one, bank_lookup_tag_wr_i);
  end

  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      match_one[w] = row_one[w].valid && (row_one[w].tag == l2_tag_of(stage_one_q.line));
    end
  end

  assign hit_one = |match_one;

  always_comb begin
    way_one = '0;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      if (match_one[w]) begin
        way_one = L2WayW'(w);
      end
    end
  end

  // Find lines and ways held by MSHRs, and by the two transactions ahead that may allocate
  // one by T+2. The transaction right ahead at T+2 is checked there.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    held_one      = 1'b0;
    busy_ways_one = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (mshr_lookup_hold_i[m].valid) begin
        if ((mshr_lookup_hold_i[m].line == stage_one_q.line) ||
            (mshr_lookup_hold_i[m].victim_valid &&
             (mshr_lookup_hold_i[m].victim_line == stage_one_q.line))) begin
          held_one = 1'b1;
        end
        if (mshr_lookup_hold_i[m].set == set_one) begin
          busy_ways_one[mshr_lookup_hold_i[m].way] = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < 2; s++) begin
      l2_look_late_t older;
      older = (s == 0) ? stage_three_q : stage_four_q;
      if (older.info.valid && older.info.own && (older.info.set == set_one)) begin
        if (older.mshr_res && (older.info.line == stage_one_q.line)) begin
          held_one = 1'b1;
        end
        if (older.victim_sel && (older.row[(s == 0) ? victim_way_three : older.victim_way].tag ==
                                 l2_tag_of(stage_one_q.line))) begin
          held_one = 1'b1;
        end
        if (older.hit) begin
          busy_ways_one[older.way] = 1'b1;
        end
        if (older.victim_sel) begin
          busy_ways_one[(s == 0) ? victim_way_three : older.victim_way] = 1'b1;
        end
      end
      if (older.walk_take && (older.info.set == set_one)) begin
        if (older.info.line == stage_one_q.line) begin
          held_one = 1'b1;
        end
        busy_ways_one[older.way] = 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Name the line a walk pass found at its position
  assign line_one = walk_one_q ? l2_line_of(
      row_one[walk_way_one_q].tag, set_one, BankId
  ) : stage_one_q.line;

  // Drop the walk pass behind one that retries, because the walk issues again from there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_two_q <= '0;
    end else begin
      stage_two_q.info      <= stage_one_q;
      stage_two_q.info.line <= line_one;
      stage_two_q.info.set  <= set_one;
      stage_two_q.row       <= row_one;
      stage_two_q.hit       <= hit_one && !walk_one_q;
      stage_two_q.way       <= walk_one_q ? walk_way_one_q : way_one;
      stage_two_q.held      <= held_one;
      stage_two_q.busy_ways <= busy_ways_one;
      stage_two_q.walk      <= walk_one_q && !walk_retry_two;
      stage_two_q.notice    <= notice_one_q && !cancel_one;
      stage_two_q.notice_clear <= notice_clear_one_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // T+2: kill, reservations, victim and data read

  assign info_two = stage_two_q.info;
  assign set_two = info_two.set;
  assign acts_two = info_two.valid && info_two.own;
  assign row_two = l2_forward(stage_two_q.row, set_two, bank_lookup_tag_wr_i);
  assign hit_two = stage_two_q.hit && row_two[stage_two_q.way].valid;

  // Classify the command
  assign is_read_two = (info_two.cmd == CMD_READ_SHARED) || (info_two.cmd == CMD_READ_UNIQUE);
  assign is_make_unique_two = (info_two.cmd == CMD_MAKE_UNIQUE);
  assign is_write_back_two = (info_two.cmd == CMD_WRITE_BACK);
  assign is_clean_two = (info_two.cmd == CMD_CLEAN_SHARED) || (info_two.cmd == CMD_CLEAN_INVALID);

  // Take the holds found at T+1
  assign held_two = stage_two_q.held;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    victim_taken_two = 1'b0;
    for (int unsigned s = 0; s < 1; s++) begin
      l2_look_late_t older;
      older = stage_three_q;
      if (older.info.valid && older.info.own && (older.info.set == set_two)) begin
        if (older.victim_sel && stage_two_q.hit && (stage_two_q.way == victim_way_three)) begin
          victim_taken_two = 1'b1;
        end
      end
      if (older.walk_take && (older.info.line == info_two.line)) begin
        victim_taken_two = 1'b1;
      end
    end
  end

  // Count MSHRs reserved by older transactions
  assign mshr_res_count = (L2MshrW + 2)'(stage_three_q.mshr_res) +
                          (L2MshrW + 2)'(stage_four_q.mshr_res);
  assign mshr_avail_two = (L2MshrW + 2)'(mshr_lookup_free_i) > mshr_res_count;
  assign mshr_held_count = mshr_res_count + (L2MshrW + 2)'(rsv_holds);
  assign mshr_spare_two  = (L2MshrW + 2)'(mshr_lookup_free_i) > mshr_held_count;
  assign mshr_turn_two   = (L2MshrW + 2)'(mshr_lookup_free_i) >
                           (mshr_res_count + (L2MshrW + 2)'(rsv_ahead));

  // Keep a free MSHR for each reservation that has waited RsvHoldCycles. A request without one
  // allocates only while more are free than are held, so the MSHRs that free next wait for the
  // reserved requesters' retries. The hold starts late because an MSHR kept idle for every kill
  // costs about a tenth of the stream bandwidth. A held requester allocates while more are free
  // than older held reservations still need, so the held ones are served in the order of their
  // holds.
  assign mshr_ok_two   = !rsv_wait_two && (rsv_own_two ? mshr_turn_two : mshr_spare_two);
  assign mshr_want_two = acts_two && needs_mshr_two && !mshr_ok_two;
  assign hitq_avail_two = hitq_lookup_count_i < (L2HitW + 1)'(L2HitLines);

  // Decide what the transaction needs and whether to kill it
  assign needs_mshr_two = ((is_read_two || is_make_unique_two) && !hit_two) ||
                          is_write_back_two || (is_clean_two && hit_two);
  assign needs_hitq_two = is_read_two && hit_two;
  assign clean_kill_two = is_clean_two && hit_two && row_two[stage_two_q.way].dirty;
  assign kill_two       = acts_two &&
                          (tags_lookup_sweep_i || held_two || victim_taken_two ||
                           mshr_want_two ||
                           (needs_hitq_two && !hitq_avail_two) || clean_kill_two);
  assign mshr_take_two  = acts_two && needs_mshr_two && mshr_ok_two && !tags_lookup_sweep_i &&
                          !held_two && !victim_taken_two;
  assign mshr_res_two   = mshr_take_two || walk_res_two;

  // Choose a victim class at T+2 and its way at T+3: invalid, then clean with empty presence,
  // then empty presence, then any. A way whose state is written in this cycle is not chosen, so the
  // classes can come from the registered row without the forwarding mux. The way that the
  // transaction right ahead picks is not known yet, so it is left out at T+3.
  always_comb begin
    busy_ways_two = stage_two_q.busy_ways;
    if (bank_lookup_tag_wr_i.valid && (bank_lookup_tag_wr_i.set == set_two)) begin
      busy_ways_two[bank_lookup_tag_wr_i.way] = 1'b1;
    end
    for (int unsigned s = 0; s < 1; s++) begin
      l2_look_late_t older;
      older = stage_three_q;
      if (older.info.valid && older.info.own && (older.info.set == set_two)) begin
        if (older.hit) begin
          busy_ways_two[older.way] = 1'b1;
        end
      end
      if (older.walk_take && (older.info.set == set_two)) begin
        busy_ways_two[older.way] = 1'b1;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      class_any[w]     = !busy_ways_two[w];
      class_free[w]    = class_any[w] && !stage_two_q.row[w].valid;
      class_quiet[w]   = class_any[w] && (stage_two_q.row[w].presence == '0) &&
                         !stage_two_q.row[w].dirty;
      class_outside[w] = class_any[w] && (stage_two_q.row[w].presence == '0);
    end
  end

  always_comb begin
    if (class_free != '0) begin
      victim_class = class_free;
    end else if (class_quiet != '0) begin
      victim_class = class_quiet;
    end else if (class_outside != '0) begin
      victim_class = class_outside;
    end else begin
      victim_class = class_any;
    end
  end

  assign victim_sel_two = mshr_res_two && !hit_two && (is_read_two || is_make_unique_two);

  // A walk pass must not take a way that the miss right ahead may pick. Any candidate counts,
  // to keep the T+3 pick off the walk's next tag read.
  assign victim_near_two = stage_three_q.info.valid && stage_three_q.info.own &&
                           stage_three_q.victim_sel &&
                           (stage_three_q.info.set == set_two) &&
                           stage_three_q.victim_any[stage_two_q.way];

  // Read the hit way's line for every read that hit at T+1. The read depends on registers
  // only, to keep the kill decision off the array's address path; a killed read's data is
  // dropped. No read is made during the sweep, whose rows are not yet valid.
  always_comb begin
    lookup_data_rd_o       = '0;
    lookup_data_rd_o.valid = acts_two && stage_two_q.hit && is_read_two && !tags_lookup_sweep_i;
    lookup_data_rd_o.hit   = 1'b1;
    lookup_data_rd_o.set   = set_two;
    lookup_data_rd_o.way   = stage_two_q.way;
    lookup_data_rd_o.line  = info_two.line;
  end

  assign lookup_hitq_reserve_o = acts_two && !kill_two && needs_hitq_two;

  // Decide a walk pass on the way's state now. A way that an MSHR, an older transaction or a
  // state write of this cycle holds is passed again later, as is one that needs an MSHR when
  // none is free.
  assign walk_valid_two = row_two[stage_two_q.way].valid;
  assign walk_dirty_two = row_two[stage_two_q.way].dirty;
  assign walk_present_two = row_two[stage_two_q.way].presence != '0;

  always_comb begin
    unique case (walk_lookup_op_i)
      MAINT_CLEAN: begin
        walk_want_two      = walk_valid_two && walk_dirty_two;
        walk_need_mshr_two = walk_valid_two && walk_dirty_two;
      end
      MAINT_FLUSH: begin
        walk_want_two      = walk_valid_two;
        walk_need_mshr_two = walk_valid_two && (walk_present_two || walk_dirty_two);
      end
      default: begin
        walk_want_two      = walk_valid_two;
        walk_need_mshr_two = walk_valid_two && walk_present_two;
      end
    endcase
  end

  assign walk_retry_two = stage_two_q.walk &&
                          (tags_lookup_sweep_i || busy_ways_two[stage_two_q.way] || victim_near_two ||
                           (walk_need_mshr_two && !mshr_spare_two));
  assign walk_take_two = stage_two_q.walk && !walk_retry_two && walk_want_two;
  assign walk_res_two = walk_take_two && walk_need_mshr_two;

  always_comb begin
    lookup_walk_retry_o       = '0;
    lookup_walk_retry_o.valid = walk_retry_two;
    lookup_walk_retry_o.set   = set_two;
    lookup_walk_retry_o.way   = stage_two_q.way;
  end

  always_comb begin
    stage_three_d              = '0;
    stage_three_d.info         = info_two;
    stage_three_d.row          = row_two;
    stage_three_d.hit          = hit_two;
    stage_three_d.way          = stage_two_q.way;
    stage_three_d.kill         = kill_two;
    stage_three_d.mshr_res     = mshr_res_two;
    stage_three_d.hitq_res     = lookup_hitq_reserve_o;
    stage_three_d.clean        = mshr_res_two && clean_kill_two;
    stage_three_d.victim_sel   = victim_sel_two;
    stage_three_d.victim_class = victim_class;
    stage_three_d.victim_any   = class_any;
    stage_three_d.victim_way   = '0;
    stage_three_d.walk         = stage_two_q.walk && !walk_retry_two;
    stage_three_d.walk_take    = walk_take_two;
    stage_three_d.notice       = stage_two_q.notice && !cancel_two;
    stage_three_d.notice_clear = stage_two_q.notice_clear;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_three_q <= '0;
    end else begin
      stage_three_q <= stage_three_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // T+3: answer

  always_comb begin
    lookup_bus_sresp_o       = '0;
    lookup_bus_sresp_o.valid = stage_three_q.info.valid;
    lookup_bus_sresp_o.tid   = stage_three_q.info.tid;
    lookup_bus_sresp_o.kill  = stage_three_q.kill;
  end

  // Pick the victim way, leaving out the way the transaction ahead picked in the same set. When
  // that empties the class, any other free way is taken.
  assign victim_older_three = stage_four_q.info.valid && stage_four_q.info.own &&
                              stage_four_q.victim_sel &&
                              (stage_four_q.info.set ==
                               stage_three_q.info.set);

  always_comb begin
    victim_other_three = '0;
    if (victim_older_three) begin
      victim_other_three[stage_four_q.victim_way] = 1'b1;
    end
  end

  assign victim_mask_three  = stage_three_q.victim_class & ~victim_other_three;
  assign victim_spare_three = stage_three_q.victim_any & ~victim_other_three;
  assign victim_way_three   = (victim_mask_three != '0) ?
                              first_from(victim_mask_three, victim_ptr_q) :
                              first_from(victim_spare_three, victim_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_four_q <= '0;
    end else begin
      stage_four_q <= stage_three_q;
      stage_four_q.notice <= stage_three_q.notice && !cancel_three;
      stage_four_q.victim_way <= victim_way_three;
      stage_four_q.row <= l2_forward(
          stage_three_q.row, stage_three_q.info.set, bank_lookup_tag_wr_i
      );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // T+4: act on the commit

  tsd_l2_commit u_commit (
      .bus_commit_outcome_i     (bus_lookup_commit_i),
      .lookup_commit_pass_four_i(stage_four_q),
      .bank_commit_tag_wr_i     (bank_lookup_tag_wr_i),
      .walk_commit_op_i         (walk_lookup_op_i),
      .mshr_commit_hold_i       (mshr_lookup_hold_i),
      .commit_bank_tag_wr_o     (lookup_tag_wr_o),
      .commit_mshr_alloc_o      (alloc_four),
      .commit_hitq_resolve_o    (lookup_hitq_resolve_o),
      .commit_mshr_notice_o     (lookup_mshr_notice_o),
      .commit_lookup_taken_o    (taken_four)
  );

  assign lookup_mshr_alloc_o = alloc_four;

  // Keep MSHR tag writes off the port while a notice decides at T+4, because the notice may
  // change the presence that such a write carries
  assign lookup_tag_port_busy_o = stage_four_q.notice;

  // ---------------------------------------------------------------------------------------------
  // Clean-eviction notices

  // Cancel a notice of an L1 that takes its line again, whether it waits in the queue or is on
  // its way to T+4
  function automatic logic cancels(input l2_taken_t taken, input logic [LineAddrW-1:0] line,
                                   input logic [MaxCores-1:0] clear);
    return taken.valid && (taken.line == line) && ((taken.cores & clear) != '0);
  endfunction

  assign cancel_one   = cancels(taken_four, stage_one_q.line, notice_clear_one_q);
  assign cancel_two   = cancels(taken_four, info_two.line, stage_two_q.notice_clear);
  assign cancel_three = cancels(taken_four, stage_three_q.info.line, stage_three_q.notice_clear);

  always_comb begin
    for (int unsigned n = 0; n < L2Notices; n++) begin
      notice_slot[n]   = notice_q[n].valid;
      notice_free[n]   = !notice_q[n].valid;
      notice_cancel[n] = cancels(taken_four, notice_q[n].line, notice_q[n].clear);
    end
  end

  // Queue the notice of a commit whose victim line this bank owns. A full queue drops it,
  // which leaves the bit set.
  assign notice_own  = bus_lookup_commit_i.valid && !bus_lookup_commit_i.killed &&
                       bus_lookup_commit_i.victim_valid &&
                       (bus_lookup_commit_i.src < AgentW'(MaxCores)) &&
                       (l2_bank_of(bus_lookup_commit_i.victim_line) == BankId);
  assign notice_push = notice_own && (notice_free != '0);
  assign notice_drop = notice_own && (notice_free == '0);

  // Issue the lowest waiting notice
  assign notice_pick = notice_slot & (~notice_slot + 1'b1);

  always_comb begin
    notice_head = '0;
    for (int unsigned n = 0; n < L2Notices; n++) begin
      if (notice_pick[n]) begin
        notice_head = notice_q[n];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_q <= '0;
    end else begin
      for (int unsigned n = 0; n < L2Notices; n++) begin
        if (notice_cancel[n] || (notice_issue && notice_pick[n])) begin
          notice_q[n].valid <= 1'b0;
        end
      end
      for (int unsigned n = 0; n < L2Notices; n++) begin
        if (notice_push && notice_free[n] && ((notice_free & ((L2Notices'(1) << n) - 1'b1)) == '0))
        begin
          notice_q[n].valid <= 1'b1;
          notice_q[n].line  <= bus_lookup_commit_i.victim_line;
          notice_q[n].clear <= l2_core_bit(bus_lookup_commit_i.src);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reservation of the next free MSHR

  // Release a reservation once its transaction commits, with an MSHR or on a hit. A transaction
  // killed by another agent keeps it.
  assign rsv_done_four = rsv_four_q && bus_lookup_commit_i.valid && !bus_lookup_commit_i.killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_three_q <= 1'b0;
      rsv_four_q  <= 1'b0;
    end else begin
      rsv_three_q <= rsv_match_two && !kill_two;
      rsv_four_q  <= rsv_three_q;
    end
  end

  tsd_slot_rsv #(
      .Agents    (RsvAgents),
      .HoldCycles(RsvHoldCycles),
      .IdleCycles(RsvIdleCycles)
  ) u_rsv (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .client_rsv_valid_i       (acts_two),
      .client_rsv_src_i         (info_two.src),
      .client_rsv_src_tag_i     (info_two.src_tag),
      .client_rsv_line_i        (info_two.line),
      .client_rsv_cmd_i         (info_two.cmd),
      .client_rsv_want_i        (mshr_want_two),
      .client_rsv_take_i        (mshr_take_two),
      .client_rsv_seen_i        (info_two.valid),
      .client_rsv_seen_src_i    (info_two.src),
      .client_rsv_seen_src_tag_i(info_two.src_tag),
      .client_rsv_done_i        (rsv_done_four),
      .client_rsv_commit_i      (bus_lookup_commit_i),
      .rsv_client_match_o       (rsv_match_two),
      .rsv_client_hold_o        (rsv_own_two),
      .rsv_client_wait_o        (rsv_wait_two),
      .rsv_client_holds_o       (rsv_holds),
      .rsv_client_ahead_o       (rsv_ahead),
      .rsv_client_set_o         (rsv_set_two),
      .rsv_client_expire_o      (rsv_expire),
      .rsv_client_gone_o        (rsv_gone)
  );

  // Leave the reservation events, the free-MSHR compare and the dropped notices to the monitors
  logic unused_rsv;
  assign unused_rsv = ^{rsv_set_two, rsv_expire, rsv_gone, mshr_avail_two, notice_drop,
                        notice_head.valid};

  assign lookup_walk_busy_o = walk_one_q || stage_two_q.walk || stage_three_q.walk ||
                              stage_four_q.walk;

  // Move the victim pointer past each miss allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (alloc_four.valid && (alloc_four.kind == L2_MSHR_MISS)) begin
      victim_ptr_q <= alloc_four.way + 1'b1;
    end
  end

endmodule
