// L2 bank lookup, commit stage

module tsd_l2_commit
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    // Commit outcome and the transaction at T+4
    input bus_commit_t   bus_commit_outcome_i,
    input l2_look_late_t lookup_commit_pass_four_i,

    // State write of this cycle, walk operation, MSHR holds
    input l2_tag_wr_t              bank_commit_tag_wr_i,
    input maint_op_e               walk_commit_op_i,
    input l2_hold_t  [L2Mshrs-1:0] mshr_commit_hold_i,

    // Actions
    output l2_tag_wr_t      commit_bank_tag_wr_o,
    output l2_alloc_t       commit_mshr_alloc_o,
    output l2_hit_resolve_t commit_hitq_resolve_o,
    output l2_notice_t      commit_mshr_notice_o,
    output l2_taken_t       commit_lookup_taken_o
);

  l2_look_late_t       pass_four;
  l2_row_t             row_four;
  l2_tag_t             entry_four;
  l2_look_info_t       info_four;
  logic                acts_four;
  logic                commit_ok;
  logic                commit_owner;
  logic [MaxCores-1:0] src_bit;
  logic [MaxCores-1:0] taken_cores;
  l2_tag_wr_t          tag_wr_four;
  l2_alloc_t           alloc_four;
  logic                walk_take_four;

  // Notice at T+4
  logic                notice_four;
  logic [L2Ways-1:0]   notice_match;
  logic                notice_in_array;
  logic [L2WayW-1:0]   notice_way;
  l2_tag_t             notice_entry;
  logic                notice_to_mshr;
  logic                notice_to_array;
  logic                write_same_set;
  logic                write_notice_line;
  logic                write_notice_way;
  logic [L2WayW-1:0]   notice_write_way;
  logic [MaxCores-1:0] presence_read;

  assign pass_four = lookup_commit_pass_four_i;

  // The kill and the victim classes were settled at T+2 and T+3
  logic unused_pass;
  assign unused_pass = ^{pass_four.kill, pass_four.victim_class, pass_four.victim_any};
  assign info_four = pass_four.info;
  assign acts_four = info_four.valid && info_four.own;
  assign row_four = l2_forward(pass_four.row, info_four.set, bank_commit_tag_wr_i);
  assign entry_four = row_four[pass_four.way];
  assign presence_read = pass_four.row[pass_four.way].presence;
  assign write_same_set = bank_commit_tag_wr_i.valid && (bank_commit_tag_wr_i.set == info_four.set);
  assign commit_ok = bus_commit_outcome_i.valid && !bus_commit_outcome_i.killed;
  assign commit_owner = bus_commit_outcome_i.owner;
  assign walk_take_four = pass_four.walk && pass_four.walk_take;
  assign src_bit = l2_core_bit(info_four.src);

  // Find the L1s that take the line: the requester, and for a ReadShared every snarfer
  always_comb begin
    unique case (info_four.cmd)
      CMD_READ_SHARED: taken_cores = src_bit | bus_commit_outcome_i.snarf;
      CMD_READ_UNIQUE, CMD_UPGRADE, CMD_MAKE_UNIQUE: taken_cores = src_bit;
      default: taken_cores = '0;
    endcase
  end

  always_comb begin
    commit_lookup_taken_o       = '0;
    commit_lookup_taken_o.valid = acts_four && commit_ok && (taken_cores != '0);
    commit_lookup_taken_o.line  = info_four.line;
    commit_lookup_taken_o.cores = taken_cores;
  end

  // Find where a notice applies. An MSHR that has not yet issued its tag write owns the
  // presence of its line and of its victim, so the notice goes there and the array is left
  // alone. The line is compared again in every way of the row as registered at T+3, because a
  // fill may have installed it since the read at T. The state write of this cycle is compared
  // on its own and overrides its way, which keeps it off the 16-way compare.
  assign notice_four = pass_four.notice;

  always_comb begin
    notice_to_mshr = 1'b0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (mshr_commit_hold_i[m].valid && mshr_commit_hold_i[m].open &&
          ((mshr_commit_hold_i[m].line == info_four.line) ||
           (mshr_commit_hold_i[m].victim_valid &&
            (mshr_commit_hold_i[m].victim_line == info_four.line)))) begin
        notice_to_mshr = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      notice_match[w] = pass_four.row[w].valid &&
                        (pass_four.row[w].tag == l2_tag_of(info_four.line));
    end
  end

  always_comb begin
    notice_way = '0;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      if (notice_match[w]) begin
        notice_way = L2WayW'(w);
      end
    end
  end

  assign write_notice_line = write_same_set && bank_commit_tag_wr_i.entry.valid &&
                             (bank_commit_tag_wr_i.entry.tag == l2_tag_of(info_four.line));
  assign write_notice_way = write_same_set && (bank_commit_tag_wr_i.way == notice_way);

  always_comb begin
    notice_in_array  = (notice_match != '0) && !write_notice_way;
    notice_write_way = notice_way;
    notice_entry     = pass_four.row[notice_way];
    if (write_notice_line) begin
      notice_in_array  = 1'b1;
      notice_write_way = bank_commit_tag_wr_i.way;
      notice_entry     = bank_commit_tag_wr_i.entry;
    end
  end

  assign notice_to_array = notice_four && !notice_to_mshr && notice_in_array &&
                           ((notice_entry.presence & pass_four.notice_clear) != '0);

  always_comb begin
    commit_mshr_notice_o       = '0;
    commit_mshr_notice_o.valid = notice_four && notice_to_mshr;
    commit_mshr_notice_o.line  = info_four.line;
    commit_mshr_notice_o.clear = pass_four.notice_clear;
  end

  // Write the line's state
  always_comb begin
    tag_wr_four       = '0;
    tag_wr_four.set   = info_four.set;
    tag_wr_four.way   = pass_four.way;
    tag_wr_four.entry = entry_four;
    if (acts_four && commit_ok && pass_four.hit) begin
      unique case (info_four.cmd)
        CMD_READ_SHARED: begin
          tag_wr_four.entry.presence = entry_four.presence | taken_cores;
          tag_wr_four.valid = ((taken_cores & ~presence_read) != '0) ||
                              (write_same_set && (bank_commit_tag_wr_i.way == pass_four.way));
        end
        CMD_READ_UNIQUE, CMD_UPGRADE, CMD_MAKE_UNIQUE: begin
          tag_wr_four.entry.presence = taken_cores;
          tag_wr_four.valid = (presence_read != taken_cores) ||
                              (write_same_set && (bank_commit_tag_wr_i.way == pass_four.way));
        end
        CMD_CLEAN_INVALID, CMD_MAKE_INVALID: begin
          tag_wr_four.valid = 1'b1;
          tag_wr_four.entry = '0;
        end
        default: begin
        end
      endcase
    end

    // Remove a line that the walk takes without an MSHR
    if (walk_take_four && !pass_four.mshr_res) begin
      tag_wr_four.valid = 1'b1;
      tag_wr_four.entry = '0;
    end

    // Clear the notice's bit in the way that holds its line
    if (notice_to_array) begin
      tag_wr_four.valid = 1'b1;
      tag_wr_four.way   = notice_write_way;
      tag_wr_four.entry = notice_entry;
      tag_wr_four.entry.presence = notice_entry.presence & ~pass_four.notice_clear;
    end
  end

  assign commit_bank_tag_wr_o = tag_wr_four;

  // Allocate an MSHR
  always_comb begin
    alloc_four          = '0;
    alloc_four.line     = info_four.line;
    alloc_four.tid      = bus_commit_outcome_i.tid;
    alloc_four.src      = info_four.src;
    alloc_four.src_tag  = info_four.src_tag;
    alloc_four.way      = pass_four.way;
    alloc_four.presence = taken_cores;
    alloc_four.entry    = entry_four;
    if (acts_four && pass_four.mshr_res) begin
      if (pass_four.clean) begin
        alloc_four.valid = 1'b1;
        alloc_four.kind  = L2_MSHR_CLEAN;
      end else if (commit_ok) begin
        unique case (info_four.cmd)
          CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_MAKE_UNIQUE: begin
            alloc_four.valid = pass_four.victim_sel;
            alloc_four.kind  = L2_MSHR_MISS;
            alloc_four.zero  = (info_four.cmd == CMD_MAKE_UNIQUE);
            alloc_four.way   = pass_four.victim_way;
            alloc_four.entry = row_four[pass_four.victim_way];
          end
          CMD_WRITE_BACK: begin
            alloc_four.valid = pass_four.hit;
            alloc_four.kind  = L2_MSHR_WB;
            alloc_four.entry.presence = entry_four.presence & ~src_bit;
          end
          CMD_CLEAN_SHARED, CMD_CLEAN_INVALID: begin
            alloc_four.valid   = commit_owner;
            alloc_four.kind    = L2_MSHR_CBO;
            alloc_four.refresh = (info_four.cmd == CMD_CLEAN_SHARED);
          end
          default: begin
          end
        endcase
      end
    end

    // Hand a walk's dirty or L1-held line to an MSHR
    if (walk_take_four && pass_four.mshr_res) begin
      alloc_four.valid = 1'b1;
      alloc_four.kind  = (walk_commit_op_i == MAINT_CLEAN) ? L2_MSHR_CLEAN : L2_MSHR_EVICT;
      alloc_four.walk  = 1'b1;
      alloc_four.drop  = (walk_commit_op_i == MAINT_INVALIDATE);
    end
  end

  assign commit_mshr_alloc_o = alloc_four;

  // Send or drop the queued hit data
  always_comb begin
    commit_hitq_resolve_o       = '0;
    commit_hitq_resolve_o.valid = pass_four.hitq_res;
    commit_hitq_resolve_o.send  = commit_ok && !commit_owner;
    commit_hitq_resolve_o.tid   = info_four.tid;
  end

  // The commit is matched by its fixed cycle, so only its outcome is read here. The notice of
  // the commit is queued by the bank that owns its victim line, ahead of this stage.
  logic unused_commit;
  assign unused_commit = ^{bus_commit_outcome_i.tid, bus_commit_outcome_i.src,
                           bus_commit_outcome_i.src_tag, bus_commit_outcome_i.cmd,
                           bus_commit_outcome_i.line, bus_commit_outcome_i.shared,
                           bus_commit_outcome_i.victim_valid, bus_commit_outcome_i.victim_line};

endmodule
