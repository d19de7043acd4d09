// L2 bank checker

module tsd_l2_bank_chk
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Bus agent
    input bus_snoop_t  bus_bank_snoop_i,
    input bus_sresp_t  bank_bus_sresp_o,
    input bus_commit_t bus_bank_commit_i,
    input bus_req_t    bank_bus_req_o,
    input logic        bus_bank_req_ready_i,
    input bus_beat_t   bank_bus_beat_o,
    input logic        bus_bank_beat_ready_i,
    input bus_cmpl_t   bank_bus_cmpl_o,
    input logic        bus_bank_cmpl_ready_i,

    // AXI side
    input l2_rd_req_t  bank_mem_rd_o,
    input logic        mem_bank_rd_ready_i,
    input l2_wr_beat_t bank_mem_wr_o,
    input logic        mem_bank_wr_ready_i,

    // Internal state
    input logic                      sweep,
    input l2_tag_wr_t                tag_wr_q,
    input l2_hold_t    [L2Mshrs-1:0] mshr_hold,
    input l2_alloc_t                 mshr_alloc,
    input logic        [   L2HitW:0] hitq_count,
    input l2_data_rd_t               data_rd,
    input logic                      data_wr_fire,
    input logic        [ L2WayW-1:0] data_wr_way,
    input logic                      commit_acts,
    input logic                      commit_hit,
    input bus_cmd_e                  commit_cmd,

    // Victim pick at T+3 and the pass at T+4
    input l2_look_late_t             pick_three,
    input logic          [L2WayW-1:0] pick_way_three,
    input l2_look_late_t             pass_four
);

  localparam int unsigned SrespDelay = 3;

  logic               commit_ok;
  logic               own_snoop;
  logic [L2Mshrs-1:0] mshr_idle;

  // Ways that own passes at T+4 hit, chose or took in this and the two cycles before
  typedef struct packed {
    logic              valid;
    logic [L2SetW-1:0] set;
    logic [L2Ways-1:0] ways;
    logic              hit;
  } used_t;

  used_t              used_now;
  used_t [1:0]        used_q;
  logic               pick_three_valid;
  logic [L2Ways-1:0]  pick_busy;
  logic               pick_beside_hit;
  logic [L2Mshrs-1:0] binv_allowed_q;

  always_comb begin
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      mshr_idle[m] = !mshr_hold[m].valid;
    end
  end

  assign commit_ok = bus_bank_commit_i.valid && !bus_bank_commit_i.killed;
  assign own_snoop = bus_bank_snoop_i.valid && (l2_bank_of(
      bus_bank_snoop_i.line
  ) == BankId) && (bus_bank_snoop_i.src != AgentW'(MemAgent));

  // Answer every broadcast exactly at T+3 with its ID
  a_sresp_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_bus_sresp_o.valid == $past(
      bus_bank_snoop_i.valid, SrespDelay
  ));

  a_sresp_tid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_sresp_o.valid |-> (bank_bus_sresp_o.tid == $past(
      bus_bank_snoop_i.tid, SrespDelay
  )));

  // Never answer shared or owner, and kill only own lines
  a_sresp_kill_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !bank_bus_sresp_o.shared && !bank_bus_sresp_o.owner);

  a_kill_own_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_bus_sresp_o.kill |-> $past(
      own_snoop, SrespDelay
  ));

  // Kill every own broadcast that finds the sweep running at T+2
  a_sweep_kills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_snoop ##(SrespDelay - 1) sweep |-> ##1 bank_bus_sresp_o.kill);

  // Hold every offer until it is taken
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_req_o.valid && !bus_bank_req_ready_i |=> $stable(
      bank_bus_req_o
  ));

  a_req_is_back_invalidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_req_o.valid |-> (bank_bus_req_o.cmd == CMD_BACK_INVALIDATE) &&
                             (l2_bank_of(
      bank_bus_req_o.line
  ) == BankId));

  a_beat_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_beat_o.valid && !bus_bank_beat_ready_i |=> $stable(
      bank_bus_beat_o
  ));

  a_cmpl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_cmpl_o.valid && !bus_bank_cmpl_ready_i |=> $stable(
      bank_bus_cmpl_o
  ));

  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_mem_rd_o.valid && !mem_bank_rd_ready_i |=> $stable(
      bank_mem_rd_o
  ));

  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_mem_wr_o.valid && !mem_bank_wr_ready_i |=> $stable(
      bank_mem_wr_o
  ));

  // Send beat 1 of a line right after its beat 0 is taken
  a_beat_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_beat_o.valid && bus_bank_beat_ready_i && !bank_bus_beat_o.beat |=>
      bank_bus_beat_o.valid && bank_bus_beat_o.beat &&
      (bank_bus_beat_o.tid == $past(
      bank_bus_beat_o.tid
  )));

  a_wr_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_mem_wr_o.valid && mem_bank_wr_ready_i && !bank_mem_wr_o.beat |=>
      bank_mem_wr_o.valid && bank_mem_wr_o.beat && (bank_mem_wr_o.id == $past(
      bank_mem_wr_o.id
  )));

  // Use only this bank's AXI IDs
  a_rd_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_mem_rd_o.valid |-> (bank_mem_rd_o.id[AxiIdW-1-:L2BankW] == BankId));

  a_wr_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_mem_wr_o.valid |-> (bank_mem_wr_o.id[AxiIdW-1-:L2BankW] == BankId));

  // Inclusion: a WriteBack, an Upgrade and a read that an L1 owner supplies always hit
  a_inclusion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_acts && commit_ok &&
    ((commit_cmd == CMD_WRITE_BACK) || (commit_cmd == CMD_UPGRADE) ||
     (((commit_cmd == CMD_READ_SHARED) || (commit_cmd == CMD_READ_UNIQUE)) &&
      bus_bank_commit_i.owner)) |-> commit_hit);

  // Find an idle MSHR for every allocation, also when the count took in entries finishing
  // two cycles before
  a_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc.valid |-> (mshr_idle != '0));

  // No state write during the sweep, and no read and write of one way in a cycle
  a_sweep_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep |-> !tag_wr_q.valid && !data_rd.valid && !data_wr_fire);

  a_way_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rd.valid && data_wr_fire |-> (data_rd.way != data_wr_way));

  a_hitq_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hitq_count <= (L2HitW + 1)'(L2HitLines));

  // MSHRs hold distinct lines and distinct ways
  for (genvar m = 0; m < L2Mshrs; m++) begin : gen_mshr
    for (genvar n = m + 1; n < L2Mshrs; n++) begin : gen_other
      a_distinct_lines :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_hold[m].valid && mshr_hold[n].valid |->
          (mshr_hold[m].line != mshr_hold[n].line) &&
          !(mshr_hold[m].victim_valid && (mshr_hold[m].victim_line == mshr_hold[n].line)) &&
          !(mshr_hold[n].victim_valid && (mshr_hold[n].victim_line == mshr_hold[m].line)));

      a_distinct_ways :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_hold[m].valid && mshr_hold[n].valid && (mshr_hold[m].set == mshr_hold[n].set) |->
          (mshr_hold[m].way != mshr_hold[n].way));
    end

    a_mshr_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_hold[m].valid |-> (l2_bank_of(
        mshr_hold[m].line
    ) == BankId));
  end

  // A victim is never a way that an older transaction of the pipeline hits, chose or took, so
  // the presence read at the pick includes every earlier commit
  always_comb begin
    used_now       = '0;
    used_now.set   = pass_four.info.set;
    used_now.valid = (pass_four.info.valid && pass_four.info.own) || pass_four.walk_take;
    used_now.hit   = pass_four.info.valid && pass_four.info.own && pass_four.hit;
    if (used_now.hit) used_now.ways[pass_four.way] = 1'b1;
    if (pass_four.info.valid && pass_four.info.own && pass_four.victim_sel) begin
      used_now.ways[pass_four.victim_way] = 1'b1;
    end
    if (pass_four.walk_take) used_now.ways[pass_four.way] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= {used_q[0], used_now};
    end
  end

  assign pick_three_valid = pick_three.info.valid && pick_three.info.own && pick_three.victim_sel;

  always_comb begin
    pick_busy       = '0;
    pick_beside_hit = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      used_t used;
      used = (k == 0) ? used_now : used_q[k-1];
      if (used.valid && (used.set == pick_three.info.set)) begin
        pick_busy |= used.ways;
        pick_beside_hit |= used.hit;
      end
    end
  end

  a_victim_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_three_valid |-> !pick_busy[pick_way_three]);

  c_victim_beside_older_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pick_three_valid && pick_beside_hit);

  // A notice pass has its T+4 slot to itself
  a_notice_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_four.notice |-> !(pass_four.info.valid && pass_four.info.own) && !pass_four.walk);

  // Send a BackInvalidate only for a victim whose presence was not empty at the allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      binv_allowed_q <= '0;
    end else if (mshr_alloc.valid) begin
      for (int unsigned m = 0; m < L2Mshrs; m++) begin
        if (mshr_idle[m] && ((mshr_idle & ((L2Mshrs'(1) << m) - 1'b1)) == '0)) begin
          binv_allowed_q[m] <= mshr_alloc.entry.valid && (mshr_alloc.entry.presence != '0) &&
                               ((mshr_alloc.kind == L2_MSHR_MISS) ||
                                (mshr_alloc.kind == L2_MSHR_EVICT));
        end
      end
    end
  end

  a_binv_has_presence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_req_o.valid |-> binv_allowed_q[bank_bus_req_o.src_tag[L2MshrW-1:0]]);

  // Hit beats, fills and completions are seen at all
  c_hit_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_beat_o.valid && bus_bank_beat_ready_i);

  c_back_invalidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    bank_bus_req_o.valid && bus_bank_req_ready_i);

  c_mshrs_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    &{mshr_hold[0].valid, mshr_hold[1].valid, mshr_hold[2].valid, mshr_hold[3].valid,
      mshr_hold[4].valid, mshr_hold[5].valid, mshr_hold[6].valid, mshr_hold[7].valid});

endmodule
