// Fabric testbench agent

module tb_fabric_agent
  import tsd_pkg::*;
  import tb_fabric_pkg::*;
  import tsd_stim_pkg::*;
#(
  parameter int unsigned Index    = 0,
  parameter int unsigned NumCores = 8
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  tb_knobs_t                knobs_i,
  input  logic                     preload_i,
  output bus_req_t                 req_o,
  output bus_req_t                 next_o,
  input  bus_snoop_t               snoop_i,
  input  bus_commit_t              commit_i,
  input  bus_beat_t                beat_bcast_i,
  output bus_beat_t                beat_o,
  input  logic                     beat_ready_i,
  input  logic                     supply_push_i,
  input  logic        [TxnIdW-1:0] supply_tid_i,
  output logic        [TxnIds-1:0] selfkill_o,
  output logic                     busy_o,
  output int unsigned              errors_o,
  output int unsigned              grants_o,
  output int unsigned              kills_o,
  output int unsigned              beat_wait_max_o
);

  localparam int unsigned StimStream = StreamAgent + Index;

  localparam bit IsMem = (Index == NumCores);
  localparam logic [AgentW-1:0] Agent = IsMem ? AgentW'(MemAgent) : AgentW'(Index);
  localparam int unsigned UsedEntries = Entries;
  localparam int unsigned BeatWaitLimit = 2 * (NumCores + 1) - 1;
  localparam longint unsigned ChangeGrace = 4;

  typedef enum int unsigned {
    ENTRY_IDLE,
    ENTRY_PENDING,
    ENTRY_FLIGHT,
    ENTRY_DATA
  } entry_state_e;

  typedef struct {
    entry_state_e         state;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic [TxnIdW-1:0]    tid;
    longint unsigned      changed_at;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
  } entry_t;

  typedef enum int unsigned {
    SOURCE_IDLE,
    SOURCE_WAIT,
    SOURCE_FIRST,
    SOURCE_SECOND
  } source_state_e;

  entry_t                       entries      [UsedEntries];
  int                           current;
  int unsigned                  mem_order    [          $];
  longint unsigned              cycle;
  int unsigned                  unique_count;
  logic            [TxnIds-1:0] selfkilled;
  logic            [TxnIdW-1:0] supply_q     [          $];
  source_state_e                source_state;
  int unsigned                  source_delay;
  logic            [TxnIdW-1:0] source_tid;
  longint unsigned              source_since;
  int unsigned                  beat_serial;

  function automatic bus_cmd_e pick_cmd(input int unsigned entry);
    int unsigned roll;
    if (IsMem) begin
      return CMD_BACK_INVALIDATE;
    end
    if (entry >= MshrEntries) begin
      return CMD_WRITE_BACK;
    end
    if (knobs_i.cmd_mix == MIX_DATA_ONLY) begin
      return CMD_READ_SHARED;
    end
    roll = stim_range(StimStream, 0, 99);
    if (knobs_i.cmd_mix == MIX_READS) begin
      return (roll < 60) ? CMD_READ_SHARED : CMD_READ_UNIQUE;
    end
    if (roll < 35) return CMD_READ_SHARED;
    if (roll < 60) return CMD_READ_UNIQUE;
    if (roll < 70) return CMD_UPGRADE;
    if (roll < 77) return CMD_MAKE_UNIQUE;
    if (roll < 85) return CMD_CLEAN_SHARED;
    if (roll < 93) return CMD_CLEAN_INVALID;
    return CMD_MAKE_INVALID;
  endfunction

  function automatic logic [LineAddrW-1:0] pick_line();
    if (knobs_i.solo && knobs_i.solo_agent == Index) begin
      unique_count++;
      return LineAddrW'(knobs_i.solo_line_base) + LineAddrW'(unique_count[19:0]);
    end
    if (knobs_i.line_mode == LINES_UNIQUE) begin
      unique_count++;
      return LineAddrW'(knobs_i.line_base) + LineAddrW'({Index[7:0], unique_count[19:0]});
    end
    return LineAddrW'(knobs_i.line_base + stim_range(StimStream, 0, knobs_i.pool_lines - 1));
  endfunction

  // Give a miss a clean-eviction notice now and then, kept by the entry until it is reused
  function automatic void pick_victim(input int unsigned entry);
    entries[entry].victim_valid = 1'b0;
    entries[entry].victim_line  = '0;
    if (IsMem || !(entries[entry].cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_MAKE_UNIQUE}))
    begin
      return;
    end
    if ((knobs_i.notice_rate > 0) && (stim_range(StimStream, 0, 999) < knobs_i.notice_rate)) begin
      entries[entry].victim_valid = 1'b1;
      entries[entry].victim_line  = LineAddrW'(32'h0080_0000 + (Index << 16))
                                    + LineAddrW'(stim_range(StimStream, 0, 65535));
    end
  endfunction

  function automatic logic [BeatW-1:0] beat_data(input logic [TxnIdW-1:0] tid, input logic beat);
    logic [BeatW-1:0] data;
    for (int unsigned w = 0; w < BeatW / 32; w++) begin
      data[w*32+:32] = {tid, beat, Index[3:0], beat_serial[17:0], w[2:0]};
    end
    return data;
  endfunction

  function automatic bus_beat_t make_beat(input logic [TxnIdW-1:0] tid, input logic beat);
    bus_beat_t value;
    value.valid  = 1'b1;
    value.tid    = tid;
    value.beat   = beat;
    value.err    = (stim_range(StimStream, 0, 99) < 3);
    value.poison = (stim_range(StimStream, 0, 99) < 3) ? 4'(stim_range(StimStream, 1, 15)) : '0;
    value.data   = beat_data(tid, beat);
    return value;
  endfunction

  task automatic fail(input string message);
    errors_o++;
    $error("agent %0d: %s", Index, message);
  endtask

  task automatic clear();
    for (int unsigned e = 0; e < UsedEntries; e++) begin
      entries[e].state        = ENTRY_IDLE;
      entries[e].changed_at   = 0;
      entries[e].victim_valid = 1'b0;
      entries[e].victim_line  = '0;
    end
    current      = -1;
    mem_order    = {};
    cycle        = 0;
    selfkilled   = '0;
    supply_q     = {};
    source_state = SOURCE_IDLE;
    source_delay = 0;
  endtask

  // Take a grant named by the broadcast
  task automatic take_broadcast();
    int unsigned e;
    e = int'(snoop_i.src_tag);
    grants_o++;
    if (e >= UsedEntries) begin
      fail($sformatf("grant for src_tag %0d that was never requested", e));
      return;
    end
    if (entries[e].state == ENTRY_PENDING && entries[e].cmd == snoop_i.cmd
        && entries[e].line == snoop_i.line) begin
      entries[e].state = ENTRY_FLIGHT;
      entries[e].tid   = snoop_i.tid;
      selfkill_o[snoop_i.tid] <= 1'b0;
      if (current == int'(e)) begin
        current = -1;
      end
      if (IsMem) begin
        if (mem_order.size() == 0 || mem_order[0] != e) begin
          fail($sformatf("grant for entry %0d, which is not at the head of the queue", e));
        end else begin
          void'(mem_order.pop_front());
        end
      end
    end else if (cycle - entries[e].changed_at <= ChangeGrace
                 && (entries[e].state == ENTRY_IDLE || entries[e].state == ENTRY_PENDING)) begin
      // A late grant for a request changed in the last cycles is killed by the agent itself
      selfkilled[snoop_i.tid] = 1'b1;
      selfkill_o[snoop_i.tid] <= 1'b1;
    end else begin
      fail($sformatf(
           "grant for entry %0d in state %0d, line %h (double or stale grant)",
           e,
           entries[e].state,
           snoop_i.line
           ));
    end
  endtask

  // Close or retry a transaction at its commit
  task automatic take_commit();
    int unsigned e;
    e = int'(commit_i.src_tag);
    if (selfkilled[commit_i.tid]) begin
      selfkilled[commit_i.tid] = 1'b0;
      if (!commit_i.killed) begin
        fail($sformatf("tid %0d committed although this agent killed it", commit_i.tid));
      end
      return;
    end
    if (e >= UsedEntries || entries[e].state != ENTRY_FLIGHT || entries[e].tid != commit_i.tid)
    begin
      fail($sformatf("commit of tid %0d for entry %0d that is not in flight", commit_i.tid, e));
      return;
    end
    if (commit_i.killed) begin
      kills_o++;
      entries[e].state = ENTRY_PENDING;
      if (IsMem) mem_order.push_back(e);
    end else if (commit_i.cmd == CMD_READ_SHARED || commit_i.cmd == CMD_READ_UNIQUE) begin
      entries[e].state = ENTRY_DATA;
    end else begin
      entries[e].state = ENTRY_IDLE;
    end
  endtask

  // Drive the response-channel source
  task automatic step_source();
    if (source_state == SOURCE_FIRST && beat_ready_i) begin
      if (cycle - source_since > longint'(beat_wait_max_o)) begin
        beat_wait_max_o = int'(cycle - source_since);
      end
      if (cycle - source_since > longint'(BeatWaitLimit)) begin
        fail($sformatf("beat 0 of tid %0d waited %0d cycles", source_tid, cycle - source_since));
      end
      source_state = SOURCE_SECOND;
      beat_o <= make_beat(source_tid, 1'b1);
      return;
    end
    if (source_state == SOURCE_SECOND) begin
      if (!beat_ready_i) begin
        fail($sformatf("beat 1 of tid %0d not taken right after beat 0", source_tid));
      end
      source_state = SOURCE_IDLE;
      beat_o <= '0;
      beat_serial++;
    end
    if (source_state == SOURCE_IDLE && supply_q.size() > 0 && !knobs_i.hold_beats) begin
      source_tid   = supply_q.pop_front();
      source_delay = stim_range(StimStream, 0, knobs_i.beat_delay_max);
      source_state = SOURCE_WAIT;
    end
    if (source_state == SOURCE_WAIT) begin
      if (source_delay == 0) begin
        source_state = SOURCE_FIRST;
        source_since = cycle;
        beat_o <= make_beat(source_tid, 1'b0);
      end else begin
        source_delay--;
      end
    end
  endtask

  // Make new requests, change or drop one now and then, and pick the one to present
  task automatic step_requests();
    int unsigned pick;
    int          pending[$];
    if (knobs_i.generate_new &&
        (stim_range(StimStream, 0, 999) < (IsMem ? knobs_i.back_inval_rate : knobs_i.new_rate))) begin
      pick = stim_range(StimStream, 0, (IsMem ? knobs_i.mem_entries : UsedEntries) - 1);
      if (entries[pick].state == ENTRY_IDLE && cycle - entries[pick].changed_at > ChangeGrace) begin
        entries[pick].state = ENTRY_PENDING;
        entries[pick].cmd   = pick_cmd(pick);
        entries[pick].line  = pick_line();
        pick_victim(pick);
        if (IsMem) mem_order.push_back(pick);
        if (stim_log) begin
          $display("stim agent %0d request %0d cycle %0d %s line %h entry %0d", Index, stim_count,
                   cycle, entries[pick].cmd.name(), entries[pick].line, pick);
        end
        stim_count++;
      end
    end

    // Show the memory side's queue in order, its two oldest requests held until granted
    if (IsMem) begin
      req_o  <= (mem_order.size() > 0) ? entry_req(mem_order[0]) : '0;
      next_o <= (mem_order.size() > 1) ? entry_req(mem_order[1]) : '0;
      return;
    end
    if (current >= 0 && stim_range(StimStream, 0, 999) < knobs_i.change_rate) begin
      entries[current].changed_at = cycle;
      if (stim_range(StimStream, 0, 1) == 0) begin
        entries[current].state = ENTRY_IDLE;
      end
      current = -1;
    end
    if (current < 0 || entries[current].state != ENTRY_PENDING) begin
      current = -1;
      for (int unsigned e = 0; e < UsedEntries; e++) begin
        if (entries[e].state == ENTRY_PENDING) begin
          pending.push_back(e);
        end
      end
      if (pending.size() > 0) begin
        current = pending[stim_range(StimStream, 0, pending.size()-1)];
      end
    end
    if (current >= 0) begin
      req_o <= entry_req(current);
    end else begin
      req_o <= '0;
    end
  endtask

  function automatic bus_req_t entry_req(input int unsigned e);
    return '{valid: 1'b1, cmd: entries[e].cmd, line: entries[e].line, src_tag: SrcTagW'(e),
             victim_valid: entries[e].victim_valid, victim_line: entries[e].victim_line};
  endfunction

  function automatic logic still_busy();
    for (int unsigned e = 0; e < UsedEntries; e++) begin
      if (entries[e].state != ENTRY_IDLE) begin
        return 1'b1;
      end
    end
    return (supply_q.size() > 0) || (source_state != SOURCE_IDLE) || (|selfkilled);
  endfunction

  // Print each new request with +stim_log, to compare runs
  bit stim_log;
  longint unsigned stim_count;

  initial begin
    stim_log        = $test$plusargs("stim_log");
    stim_count      = 0;
    errors_o        = 0;
    grants_o        = 0;
    kills_o         = 0;
    beat_wait_max_o = 0;
    unique_count    = 0;
    beat_serial     = 0;
    clear();
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      clear();
      req_o      <= '0;
      next_o     <= '0;
      beat_o     <= '0;
      selfkill_o <= '0;
      busy_o     <= 1'b0;
      if (preload_i && !IsMem) begin
        // Present a request in the first cycle after the reset ends
        entries[0].state = ENTRY_PENDING;
        entries[0].cmd   = IsMem ? CMD_BACK_INVALIDATE : CMD_READ_SHARED;
        entries[0].line  = LineAddrW'(32'h00ff_0000 + Index);
        entries[0].victim_valid = 1'b1;
        entries[0].victim_line  = LineAddrW'(32'h00fe_0000 + Index);
        current          = 0;
        req_o  <= entry_req(0);
        busy_o <= 1'b1;
      end
    end else begin
      cycle++;
      step_source();
      if (snoop_i.valid && snoop_i.src == Agent) begin
        take_broadcast();
      end
      if (commit_i.valid && commit_i.src == Agent) begin
        take_commit();
      end
      if (beat_bcast_i.valid && beat_bcast_i.beat) begin
        for (int unsigned e = 0; e < UsedEntries; e++) begin
          if (entries[e].state == ENTRY_DATA && entries[e].tid == beat_bcast_i.tid) begin
            entries[e].state = ENTRY_IDLE;
          end
        end
      end
      if (supply_push_i) begin
        supply_q.push_back(supply_tid_i);
      end
      step_requests();
      busy_o <= still_busy();
    end
  end

endmodule
