// L1 MSHR bus phase control

module tsd_mshr_entry
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0,
  parameter int unsigned       Index   = 0
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Allocation and targets
  input  logic                  alloc_i,
  // The MSHR file keeps the target; only its kind is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_alloc_t             alloc_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  all_loads_i,
  input  logic                  merge_i,
  input  logic                  notice_clear_i,

  // Bus broadcasts
  input  logic                  bus_l1_grant_i,
  input  bus_snoop_t            bus_l1_snoop_i,
  // Only the source, tag, ID, command and line of a commit are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  bus_commit_t           bus_l1_commit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // The beat data is written by the MSHR file
  /* verilator lint_off UNUSEDSIGNAL */
  input  bus_beat_t             bus_l1_beat_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  bus_snoop_t            sp_h4_snoop_s1_i,
  input  bus_cmpl_t             bus_l1_cmpl_i = '0,

  // Line buffer, service and install progress
  input  logic [Banks-1:0]      rd_gnt_i,
  input  logic [Banks-1:0]      rd_done_i,
  input  logic [Banks-1:0]      wr_gnt_i,
  input  logic                  serve_done_i,
  input  logic                  free_i,
  input  logic                  rearm_i,

  // Entry state and answers
  output mshr_entry_t           entry_o,
  output entry_req_t            req_o,
  output logic                  kill_s1_o,
  output logic                  shared_s1_o,
  output logic                  beat_we_o
);

  mshr_entry_t entry_q;
  mshr_entry_t entry_d;
  bus_cmd_e    want_cmd;
  logic        own_s1;
  logic        committed;
  logic        grant_ok;
  logic        own_commit;
  logic        snarf_commit;
  logic        upgrade_lost;
  logic        unique_merge;
  logic        make_unique;
  logic        cbo_done;
  logic        notice_dropped;
  logic [NoticeLagW-1:0] notice_hold_q;

  always_comb begin
    unique case (entry_q.req)
      MREQ_UNIQUE:  want_cmd = CMD_READ_UNIQUE;
      MREQ_UPGRADE: want_cmd = CMD_UPGRADE;
      MREQ_ZERO:    want_cmd = CMD_MAKE_UNIQUE;
      MREQ_CLEAN:   want_cmd = CMD_CLEAN_SHARED;
      MREQ_FLUSH:   want_cmd = CMD_CLEAN_INVALID;
      MREQ_INVAL:   want_cmd = CMD_MAKE_INVALID;
      default:      want_cmd = CMD_READ_SHARED;
    endcase
  end

  // Present the request while waiting for the bus
  assign req_o.valid        = entry_q.valid && (entry_q.phase == MPH_WAIT) && !entry_q.snarf_pend;
  assign req_o.cmd          = want_cmd;
  assign req_o.line         = entry_q.line;
  assign req_o.victim_valid = entry_q.notice_valid;
  assign req_o.victim_line  = entry_q.notice_line;

  // A store or atomic merged before the grant turns a ReadShared into a ReadUnique. One merged
  // later, or into a snarf, keeps the ReadShared and waits for the Upgrade that follows an S
  // install.
  assign unique_merge = merge_i && (alloc_req_i.target.kind inside {TGT_STORE, TGT_AMO, TGT_LR,
                                                                    TGT_SC});
  assign make_unique = unique_merge && (entry_q.req == MREQ_SHARED) &&
                       (entry_q.phase == MPH_WAIT) && !entry_q.snarf_pend;

  // Answer the stage 1 broadcast
  assign own_s1    = sp_h4_snoop_s1_i.src == AgentId;
  assign committed = (entry_q.phase == MPH_ORDERED) || (entry_q.phase == MPH_SNARF) ||
                     (entry_q.phase == MPH_SERVE) || (entry_q.phase == MPH_INSTALL);

  always_comb begin
    kill_s1_o   = 1'b0;
    shared_s1_o = 1'b0;
    if (sp_h4_snoop_s1_i.valid && own_s1 &&
        (sp_h4_snoop_s1_i.src_tag == SrcTagW'(SrcTagMshrBase + Index))) begin
      // Kill an own grant that this entry did not take
      kill_s1_o = !(entry_q.valid && (entry_q.phase == MPH_BCAST) &&
                    (entry_q.tid == sp_h4_snoop_s1_i.tid));
    end else if (sp_h4_snoop_s1_i.valid && entry_q.valid &&
                 (entry_q.line == sp_h4_snoop_s1_i.line)) begin
      // Kill every later request to the line while this entry is ordered, this L1's own ones
      // too. A CBO that supplied the line keeps its write at the memory side until the
      // acknowledgment.
      kill_s1_o   = committed;
      shared_s1_o = !own_s1 && (sp_h4_snoop_s1_i.cmd == CMD_READ_SHARED) &&
                    (entry_q.phase == MPH_WAIT) && (entry_q.req == MREQ_SHARED) &&
                    !entry_q.snarf_pend && all_loads_i && !unique_merge;
    end
  end

  // Hold off grants for a while after a new miss of this L1 clears the notice, since the
  // request the fabric copied before the clear still carries it
  assign notice_dropped = notice_clear_i && entry_q.notice_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_hold_q <= '0;
    end else if (notice_dropped) begin
      notice_hold_q <= NoticeLagW'(NoticeLag);
    end else if (notice_hold_q != '0) begin
      notice_hold_q <= notice_hold_q - 1'b1;
    end
  end

  // Take a grant only for the request the entry still wants. A ReadShared granted in the cycle a
  // store merges is left to the self-kill, so the request type never changes after its grant,
  // and so is a grant that may carry a cleared notice.
  assign grant_ok = bus_l1_grant_i && bus_l1_snoop_i.valid && (bus_l1_snoop_i.src == AgentId) &&
                    (bus_l1_snoop_i.src_tag == SrcTagW'(SrcTagMshrBase + Index)) &&
                    req_o.valid && (bus_l1_snoop_i.cmd == want_cmd) &&
                    (bus_l1_snoop_i.line == entry_q.line) && !make_unique &&
                    !notice_dropped && (notice_hold_q == '0);

  assign own_commit = bus_l1_commit_i.valid && entry_q.valid &&
                      (bus_l1_commit_i.src == AgentId) &&
                      (bus_l1_commit_i.src_tag == SrcTagW'(SrcTagMshrBase + Index)) &&
                      (entry_q.phase == MPH_BCAST) && (bus_l1_commit_i.tid == entry_q.tid);

  assign snarf_commit = bus_l1_commit_i.valid && entry_q.valid && entry_q.snarf_pend &&
                        (bus_l1_commit_i.tid == entry_q.snarf_tid);

  // An Upgrade whose line another agent took away before the grant becomes a ReadUnique
  assign upgrade_lost = bus_l1_commit_i.valid && !bus_l1_commit_i.killed && entry_q.valid &&
                        (bus_l1_commit_i.src != AgentId) &&
                        (bus_l1_commit_i.line == entry_q.line) &&
                        (entry_q.req == MREQ_UPGRADE) && (entry_q.phase == MPH_WAIT) &&
                        cmd_invalidates(bus_l1_commit_i.cmd);

  // Take the beats of the own read or of the one snarfed. The beats of a CBO go to memory.
  assign beat_we_o = bus_l1_beat_i.valid && entry_q.valid && (bus_l1_beat_i.tid == entry_q.tid) &&
                     (((entry_q.phase == MPH_ORDERED) &&
                       ((entry_q.req == MREQ_SHARED) || (entry_q.req == MREQ_UNIQUE))) ||
                      (entry_q.phase == MPH_SNARF));

  // Finish a CBO whose data went to memory once the memory side acknowledges it
  assign cbo_done = bus_l1_cmpl_i.valid && entry_q.valid && (entry_q.phase == MPH_ORDERED) &&
                    req_is_cbo(entry_q.req) && (bus_l1_cmpl_i.dst == AgentId) &&
                    (bus_l1_cmpl_i.src_tag == SrcTagW'(SrcTagMshrBase + Index));

  always_comb begin
    entry_d = entry_q;

    if (grant_ok) begin
      entry_d.phase = MPH_BCAST;
      entry_d.tid   = bus_l1_snoop_i.tid;
    end

    if (own_commit) begin
      if (bus_l1_commit_i.killed) begin
        entry_d.phase = MPH_WAIT;
      end else begin
        entry_d.phase        = MPH_ORDERED;
        entry_d.notice_valid = 1'b0;
        entry_d.shared       = bus_l1_commit_i.shared;
        entry_d.owner        = bus_l1_commit_i.owner;
        // A CBO without data completes at its commit
        if (req_is_cbo(entry_q.req) && !bus_l1_commit_i.owner) begin
          entry_d.phase = MPH_SERVE;
        end
      end
    end

    if (cbo_done) begin
      entry_d.phase = MPH_SERVE;
      entry_d.err   = bus_l1_cmpl_i.err;
    end

    // Record the ReadShared this entry answered shared, and snarf it if it commits
    if (shared_s1_o) begin
      entry_d.snarf_pend = 1'b1;
      entry_d.snarf_tid  = sp_h4_snoop_s1_i.tid;
    end
    if (snarf_commit) begin
      entry_d.snarf_pend = 1'b0;
      if (!bus_l1_commit_i.killed) begin
        entry_d.phase        = MPH_SNARF;
        entry_d.tid          = bus_l1_commit_i.tid;
        entry_d.shared       = 1'b1;
        entry_d.notice_valid = 1'b0;
      end
    end

    if (notice_clear_i) begin
      entry_d.notice_valid = 1'b0;
    end

    if (upgrade_lost || make_unique) begin
      entry_d.req = MREQ_UNIQUE;
    end

    // Half lines from beats or from the array
    if (beat_we_o) begin
      entry_d.half[bus_l1_beat_i.beat] = 1'b1;
      entry_d.err                      = entry_q.err || bus_l1_beat_i.err;
    end
    entry_d.rd_sent = entry_q.rd_sent | rd_gnt_i;
    entry_d.half    = entry_d.half | rd_done_i;
    if (((entry_q.phase == MPH_ORDERED) || (entry_q.phase == MPH_SNARF)) &&
        (entry_d.half == '1)) begin
      entry_d.phase = MPH_SERVE;
    end

    if (serve_done_i) begin
      entry_d.phase = MPH_INSTALL;
    end
    entry_d.wr_done = entry_q.wr_done | wr_gnt_i;

    if (free_i) begin
      entry_d       = '0;
      entry_d.phase = MPH_IDLE;
    end

    // Go on as an Upgrade for the targets left behind an S install
    if (rearm_i) begin
      entry_d       = '0;
      entry_d.valid = 1'b1;
      entry_d.line  = entry_q.line;
      entry_d.way   = entry_q.way;
      entry_d.req   = MREQ_UPGRADE;
      entry_d.phase = MPH_WAIT;
    end

    if (alloc_i) begin
      entry_d              = '0;
      entry_d.valid        = 1'b1;
      entry_d.line         = alloc_req_i.line;
      entry_d.way          = alloc_req_i.way;
      entry_d.req          = alloc_req_i.req;
      entry_d.phase        = MPH_WAIT;
      entry_d.notice_valid = alloc_req_i.notice_valid;
      entry_d.notice_line  = alloc_req_i.notice_line;
      // A CBO writes no rows at its end
      if (req_is_cbo(alloc_req_i.req)) begin
        entry_d.wr_done = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  assign entry_o = entry_q;

endmodule
