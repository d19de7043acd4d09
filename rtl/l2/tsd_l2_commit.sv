// L2 bank lookup, commit stage

module tsd_l2_commit
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    // Commit outcome and the transaction at T+4
    input bus_commit_t   bus_commit_outcome_i,
    input l2_look_late_t lookup_commit_pass_four_i,

    // State write of this cycle, walk operation
    input l2_tag_wr_t bank_commit_tag_wr_i,
    input maint_op_e  walk_commit_op_i,

    // Actions
    output l2_tag_wr_t      commit_bank_tag_wr_o,
    output l2_alloc_t       commit_mshr_alloc_o,
    output l2_hit_resolve_t commit_hitq_resolve_o
);

  l2_look_late_t pass_four;
  l2_row_t       row_four;
  l2_tag_t       entry_four;
  l2_look_info_t info_four;
  logic          acts_four;
  logic          commit_ok;
  logic          commit_owner;
  l2_tag_wr_t    tag_wr_four;
  l2_alloc_t     alloc_four;
  logic          walk_take_four;

  assign pass_four = lookup_commit_pass_four_i;

  // The kill and the victim classes were settled at T+2 and T+3
  logic unused_pass;
  assign unused_pass = ^{pass_four.kill, pass_four.victim_class, pass_four.victim_any};
  assign info_four = pass_four.info;
  assign acts_four = info_four.valid && info_four.own;
  assign row_four = l2_forward(pass_four.row, info_four.set, bank_commit_tag_wr_i);
  assign entry_four = row_four[pass_four.way];
  assign commit_ok = bus_commit_outcome_i.valid && !bus_commit_outcome_i.killed;
  assign commit_owner = bus_commit_outcome_i.owner;
  assign walk_take_four = pass_four.walk && pass_four.walk_take;

  // Write the line's state
  always_comb begin
    tag_wr_four       = '0;
    tag_wr_four.set   = info_four.set;
    tag_wr_four.way   = pass_four.way;
    tag_wr_four.entry = entry_four;
    if (acts_four && commit_ok && pass_four.hit) begin
      unique case (info_four.cmd)
        CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_MAKE_UNIQUE: begin
          tag_wr_four.valid      = !entry_four.inl1;
          tag_wr_four.entry.inl1 = 1'b1;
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
  end

  assign commit_bank_tag_wr_o = tag_wr_four;

  // Allocate an MSHR
  always_comb begin
    alloc_four         = '0;
    alloc_four.line    = info_four.line;
    alloc_four.tid     = bus_commit_outcome_i.tid;
    alloc_four.src     = info_four.src;
    alloc_four.src_tag = info_four.src_tag;
    alloc_four.way     = pass_four.way;
    alloc_four.entry   = entry_four;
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

  // The commit is matched by its fixed cycle, so only its outcome is read here
  logic unused_commit;
  assign unused_commit = ^{bus_commit_outcome_i.tid, bus_commit_outcome_i.src,
                           bus_commit_outcome_i.src_tag, bus_commit_outcome_i.cmd,
                           bus_commit_outcome_i.line, bus_commit_outcome_i.shared,
                           bus_commit_outcome_i.snarf, bus_commit_outcome_i.victim_valid,
                           bus_commit_outcome_i.victim_line};

endmodule
