// L1 bus fabric, memory and remote agents model

module tsd_l1_bus_model
  import tsd_pkg::*;
  import tsd_l1_tb_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  bus_req_t    l1_bus_req_i,
    output logic        bus_l1_grant_o,
    output bus_snoop_t  bus_l1_snoop_o,
    input  bus_sresp_t  l1_bus_sresp_i,
    output bus_commit_t bus_l1_commit_o,
    input  bus_beat_t   l1_bus_beat_i,
    output logic        bus_l1_beat_ready_o,
    output bus_beat_t   bus_l1_beat_o,
    output bus_cmpl_t   bus_l1_cmpl_o
);

  typedef enum int {
    DATA_NONE,
    DATA_L1,
    DATA_REMOTE,
    DATA_MEM
  } data_src_e;

  typedef enum int {
    BEAT_NONE,
    BEAT_L1,
    BEAT_MEM,
    BEAT_REMOTE
  } beat_src_e;

  // Transaction by ID
  typedef struct {
    bit         busy;
    bus_snoop_t snoop;
    longint     bcast_cycle;
    longint     commit_cycle;
    bit         l1_kill;
    bit         l1_shared;
    bit         l1_owner;
    bit         killed;
    bit         shared;
    bit         owner;
    data_src_e  data_src;
    bit         to_memory;
    bit         l1_receives;
    bit         remote_receives;
    bit         remote_writes;
    bit         err;
    line_data_t data;
    bit         late_reported;
  } txn_t;

  // Line on its way from memory or a remote cache
  typedef struct {
    int         tid;
    line_data_t data;
    bit         err;
    longint     ready_cycle;
  } supply_t;

  typedef struct {
    int       agent;
    bus_cmd_e cmd;
    line_t    line;
    int       age;
  } remote_req_t;

  typedef struct {
    longint    due;
    bus_cmpl_t cmpl;
    line_t     line;
  } cmpl_entry_t;

  typedef struct {
    line_t  line;
    longint due;
  } remote_write_t;

  txn_t                 txn               [     TxnIds];
  int                   pipe              [SnoopWindow];
  supply_t              mem_queue         [          $];
  supply_t              remote_queue      [          $];
  remote_req_t          remote_reqs       [          $];
  cmpl_entry_t          cmpl_queue        [          $];
  remote_write_t        remote_writes     [          $];

  int                   remote_owner      [     line_t];
  logic          [15:0] remote_sharers    [     line_t];
  bit                   remote_open       [     line_t];
  longint               l1_read_seen      [     line_t];
  longint               last_remote_take  [     line_t];

  bus_req_t             l1_req_q;
  int                   l1_req_discard;
  beat_src_e            beat_grant;
  beat_src_e            beat_mid;
  int                   beat_mid_tid;
  int                   l1_supply_pending;
  longint               last_supply_done;
  bit                   l1_first;
  int unsigned          remote_pct;
  int unsigned          mem_error_pct;
  line_t                error_lines       [          $];

  // Queue a request from a remote agent
  function automatic void remote_request(input int agent, input bus_cmd_e cmd, input line_t line);
    remote_req_t entry;
    entry.agent = agent;
    entry.cmd   = cmd;
    entry.line  = line;
    entry.age   = 0;
    remote_reqs.push_back(entry);
  endfunction

  function automatic bit quiet();
    foreach (txn[tid]) if (txn[tid].busy) return 1'b0;
    return mem_queue.size() == 0 && remote_queue.size() == 0 && remote_reqs.size() == 0 &&
           cmpl_queue.size() == 0 && remote_writes.size() == 0;
  endfunction

  function automatic bit remote_quiet();
    return remote_reqs.size() == 0;
  endfunction

  function automatic int owner_of(input line_t line);
    if (!remote_owner.exists(line)) return 0;
    return remote_owner[line];
  endfunction

  function automatic logic [15:0] sharers_of(input line_t line);
    if (!remote_sharers.exists(line)) return '0;
    return remote_sharers[line];
  endfunction

  function automatic bit remote_busy(input line_t line);
    return remote_open.exists(line) && remote_open[line];
  endfunction

  function automatic bit cmd_moves_data(input bus_cmd_e cmd);
    return cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_CLEAN_SHARED, CMD_CLEAN_INVALID,
                       CMD_BACK_INVALIDATE};
  endfunction

  function automatic bit cmd_keeps_copy(input bus_cmd_e cmd);
    return cmd inside {CMD_READ_SHARED, CMD_CLEAN_SHARED};
  endfunction

  // Let a remote owner change some words of a line it now holds unique. It writes a few cycles
  // after it holds the data and kills requests to the line until then, as a cache would.
  function automatic void remote_write(input line_t line, input longint due);
    remote_write_t entry;
    entry.line = line;
    entry.due = due;
    remote_open[line] = 1'b1;
    remote_writes.push_back(entry);
  endfunction

  function automatic void apply_remote_writes();
    for (int i = 0; i < remote_writes.size(); i++) begin
      line_t line;
      if (remote_writes[i].due > cycle) continue;
      line = remote_writes[i].line;
      if ($urandom_range(99) < cfg_remote_write_pct) begin
        int words;
        words = $urandom_range(3, 1);
        for (int k = 0; k < words; k++)
        shadow_write({line, 3'($urandom_range(7))}, 8'hff, {$urandom, $urandom});
        note($sformatf("remote agent %0d writes line %h", owner_of(line), line));
      end
      remote_open[line] = 1'b0;
      remote_writes.delete(i);
      i--;
    end
  endfunction

  function automatic int free_tid();
    int start;
    start = $urandom_range(TxnIds - 1);
    for (int k = 0; k < TxnIds; k++) begin
      if (!txn[(start+k)%TxnIds].busy) return (start + k) % TxnIds;
    end
    return -1;
  endfunction

  function automatic bit line_in_window(input line_t line);
    for (int k = 0; k < SnoopWindow - 1; k++) begin
      if (pipe[k] >= 0 && txn[pipe[k]].snoop.line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit l1_read_recent(input line_t line, input longint since);
    return l1_read_seen.exists(line) && l1_read_seen[line] >= since;
  endfunction

  // Tell whether the supply entry may be taken by another transaction
  function automatic bit supply_busy(input int tid);
    if (l1_supply_pending > 0 || last_supply_done + 4 >= cycle) return 1'b1;
    for (int k = 0; k < SnoopWindow; k++) begin
      if (pipe[k] >= 0 && pipe[k] != tid && txn[pipe[k]].l1_owner && !txn[pipe[k]].l1_kill)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check the answer to a broadcast three cycles after it
  function automatic void check_sresp(input int tid, input bus_sresp_t sresp);
    bus_snoop_t   snoop;
    model_state_e state;
    model_wb_e    wb;
    bit           expect_owner;
    string        name;
    if (tid < 0) begin
      check(!sresp.valid, "snoop response with no broadcast three cycles before");
      return;
    end
    snoop = txn[tid].snoop;
    name = $sformatf("%s tid %0d from agent %0d line %h", snoop.cmd.name(), tid, snoop.src,
                     snoop.line);
    check(sresp.valid && sresp.tid == TxnIdW'(tid), $sformatf(
          "snoop response at T+3 missing or wrong for %s (valid %b tid %0d)",
          name,
          sresp.valid,
          sresp.tid
          ));
    note($sformatf(
         "bus answer %s: kill %b shared %b owner %b, line %s",
         name,
         sresp.kill,
         sresp.shared,
         sresp.owner,
         state_of(
             snoop.line
         ).name()
         ));
    txn[tid].l1_kill   = sresp.valid && sresp.kill;
    txn[tid].l1_shared = sresp.valid && sresp.shared;
    txn[tid].l1_owner  = sresp.valid && sresp.owner;
    if (sresp.kill) stat_l1_kills++;
    if (snoop.src == AgentId) return;

    state = state_of(snoop.line);
    wb = wb_of(snoop.line);
    expect_owner = state inside {MS_M, MS_O} || wb == WB_UNORDERED;
    if (strict_kill(snoop.line) || wb == WB_ORDERED) begin
      check(sresp.kill, $sformatf("%s not killed while the line is in transition here", name));
      return;
    end
    if (sresp.kill) begin
      check(loose_kill(snoop.line) || (expect_owner && supply_busy(tid)), $sformatf(
            "%s killed with the line stable in %s", name, state.name()));
      return;
    end
    if (cmd_moves_data(snoop.cmd)) begin
      check(sresp.owner == expect_owner, $sformatf(
            "%s owner %b, expected %b (line %s, writeback %s)",
            name,
            sresp.owner,
            expect_owner,
            state.name(),
            wb.name()
            ));
    end
    if (cmd_keeps_copy(snoop.cmd)) begin
      if (state == MS_I && wb == WB_NONE) begin
        check(!sresp.shared || (snoop.cmd == CMD_READ_SHARED && (core_reads_line(snoop.line
              ) || l1_read_recent(snoop.line, txn[tid].bcast_cycle - 4))), $sformatf(
              "%s shared asserted for a line not held and not waited on", name));
      end else if (expect_owner) begin
        // A dirty copy or victim stays owner after the read, so the requester must not take E.
        check(sresp.shared, $sformatf(
              "%s shared not asserted although the line stays owned here", name));
      end
    end else begin
      check(!sresp.shared, $sformatf("%s shared asserted although the line is given up", name));
    end
  endfunction

  // Combine the answers into the commit for the next cycle
  function automatic bus_commit_t make_commit(input int tid);
    bus_commit_t        commit;
    bus_snoop_t         snoop;
    int                 owner;
    logic        [15:0] holders;
    bit                 remote_shared;
    bit                 remote_owner_bit;
    bit                 remote_kill;
    bit                 mem_kill;
    commit = '0;
    if (tid < 0) return commit;
    snoop   = txn[tid].snoop;
    owner   = owner_of(snoop.line);
    holders = sharers_of(snoop.line);
    if (owner != 0) holders[owner] = 1'b1;
    holders[snoop.src] = 1'b0;
    remote_shared = cmd_keeps_copy(snoop.cmd) && holders != '0;
    remote_owner_bit = cmd_moves_data(snoop.cmd) && owner != 0 && owner != int'(snoop.src);
    remote_kill = remote_busy(snoop.line);
    mem_kill = $urandom_range(99) < cfg_mem_kill_pct;
    commit.valid = 1'b1;
    commit.killed = txn[tid].l1_kill || remote_kill || mem_kill;
    commit.tid = TxnIdW'(tid);
    commit.src = snoop.src;
    commit.src_tag = snoop.src_tag;
    commit.cmd = snoop.cmd;
    commit.line = snoop.line;
    commit.shared = remote_shared || (snoop.src != AgentId && txn[tid].l1_shared);
    commit.owner = remote_owner_bit || (snoop.src != AgentId && txn[tid].l1_owner);
    txn[tid].killed = commit.killed;
    txn[tid].shared = commit.shared;
    txn[tid].owner = commit.owner;
    return commit;
  endfunction

  function automatic txn_t blank_txn();
    txn_t entry;
    entry.busy = 1'b0;
    entry.snoop = '0;
    entry.bcast_cycle = 0;
    entry.commit_cycle = 0;
    entry.l1_kill = 1'b0;
    entry.l1_shared = 1'b0;
    entry.l1_owner = 1'b0;
    entry.killed = 1'b0;
    entry.shared = 1'b0;
    entry.owner = 1'b0;
    entry.data_src = DATA_NONE;
    entry.to_memory = 1'b0;
    entry.l1_receives = 1'b0;
    entry.remote_receives = 1'b0;
    entry.remote_writes = 1'b0;
    entry.err = 1'b0;
    entry.data = '0;
    entry.late_reported = 1'b0;
    return entry;
  endfunction

  function automatic void free(input int tid);
    txn[tid].busy = 1'b0;
  endfunction

  // Pick where the data of a committed read comes from
  function automatic void source_read(input int tid, input bit l1_owner);
    line_t line;
    line = txn[tid].snoop.line;
    txn[tid].data = shadow_line(line);
    if (l1_owner) begin
      txn[tid].data_src = DATA_L1;
      l1_supply_pending++;
      stat_l1_supplies++;
    end else if (owner_of(line) != 0 && owner_of(line) != int'(txn[tid].snoop.src)) begin
      supply_t supply;
      txn[tid].data_src = DATA_REMOTE;
      supply.tid = tid;
      supply.data = txn[tid].data;
      supply.err = 1'b0;
      supply.ready_cycle = cycle + longint'($urandom_range(6, 2));
      remote_queue.push_back(supply);
    end else begin
      supply_t supply;
      check(memory_line(line) == shadow_line(line), $sformatf(
            "memory supplies line %h but holds stale data and no owner answered", line));
      txn[tid].data_src = DATA_MEM;
      supply.tid = tid;
      supply.data = memory_line(line);
      supply.err = 1'b0;
      foreach (error_lines[i]) if (error_lines[i] == line) supply.err = 1'b1;
      if ($urandom_range(99) < mem_error_pct) supply.err = 1'b1;
      txn[tid].err = supply.err;
      supply.ready_cycle = cycle +
          longint'($urandom_range(cfg_mem_latency_max, cfg_mem_latency_min));
      mem_queue.push_back(supply);
    end
  endfunction

  // Apply a committed request of the cache under test
  function automatic void commit_from_l1(input int tid);
    bus_snoop_t   snoop;
    model_state_e state;
    model_wb_e    wb;
    string        name;
    snoop = txn[tid].snoop;
    state = state_of(snoop.line);
    wb = wb_of(snoop.line);
    name = $sformatf("own %s tid %0d line %h", snoop.cmd.name(), tid, snoop.line);
    stat_l1_commits++;
    case (snoop.cmd)
      CMD_READ_SHARED, CMD_READ_UNIQUE: begin
        check(!(state inside {MS_M, MS_O}) && wb == WB_NONE, $sformatf(
              "%s committed with the line %s and writeback %s", name, state.name(), wb.name()));
        source_read(tid, 1'b0);
        txn[tid].l1_receives = 1'b1;
        l1_txn_open[snoop.line] = 1'b1;
        begin
          int unsigned open;
          open = 0;
          foreach (l1_txn_open[l]) open += l1_txn_open[l];
          if (open > stat_max_open) stat_max_open = open;
        end
        if (snoop.cmd == CMD_READ_SHARED) begin
          l1_state[snoop.line] = (txn[tid].shared || txn[tid].owner) ? MS_S : MS_E;
        end else begin
          l1_state[snoop.line] = MS_E;
          remote_owner.delete(snoop.line);
          remote_sharers.delete(snoop.line);
        end
      end
      CMD_UPGRADE: begin
        check(state inside {MS_S, MS_O}, $sformatf(
              "%s committed with the line %s", name, state.name()));
        l1_state[snoop.line] = MS_E;
        l1_loose_until[snoop.line] = cycle + longint'(cfg_install_grace);
        remote_owner.delete(snoop.line);
        remote_sharers.delete(snoop.line);
        free(tid);
      end
      CMD_WRITE_BACK: begin
        check(wb == WB_UNORDERED, $sformatf(
              "%s committed with writeback %s, line %s", name, wb.name(), state.name()));
        l1_wb[snoop.line] = WB_ORDERED;
        l1_state[snoop.line] = MS_I;
        txn[tid].data = shadow_line(snoop.line);
        txn[tid].data_src = DATA_L1;
        txn[tid].to_memory = 1'b1;
        l1_supply_pending++;
        stat_l1_writebacks++;
      end
      default: begin
        check(1'b0, $sformatf("%s is not expected from this cache", name));
        free(tid);
      end
    endcase
  endfunction

  // Apply a committed request of a remote agent
  function automatic void commit_from_remote(input int tid);
    bus_snoop_t   snoop;
    model_state_e state;
    model_wb_e    wb;
    int           agent;
    snoop = txn[tid].snoop;
    agent = int'(snoop.src);
    state = state_of(snoop.line);
    wb = wb_of(snoop.line);
    stat_remote_commits++;
    // A store in the broadcast cycle itself is ordered before the snoop, so its data must travel
    // with the line. One in a later cycle of the window breaks hazard rule 3.
    if (!txn[tid].l1_kill && last_store_cycle.exists(
            snoop.line
        ) && last_store_cycle[snoop.line] > txn[tid].bcast_cycle) begin
      check(1'b0, $sformatf(
            "store to line %h performed at %0d inside the window of %s broadcast at %0d",
            snoop.line,
            last_store_cycle[snoop.line],
            snoop.cmd.name(),
            txn[tid].bcast_cycle
            ));
    end
    if (!txn[tid].l1_kill && cmd_moves_data(snoop.cmd)) begin
      check(txn[tid].l1_owner == (state inside {MS_M, MS_O} || wb == WB_UNORDERED), $sformatf(
            "%s tid %0d answered owner %b but the line is %s at commit",
            snoop.cmd.name(),
            tid,
            txn[tid].l1_owner,
            state.name()
            ));
    end
    if (snoop.cmd != CMD_WRITE_BACK) last_remote_take[snoop.line] = cycle;

    case (snoop.cmd)
      CMD_READ_SHARED: begin
        source_read(tid, txn[tid].l1_owner);
        txn[tid].remote_receives = 1'b1;
        remote_open[snoop.line]  = 1'b1;
        if (state inside {MS_M, MS_O}) begin
          l1_state[snoop.line] = MS_O;
        end else if (state inside {MS_S, MS_E}) begin
          l1_state[snoop.line] = txn[tid].l1_shared ? MS_S : MS_I;
        end else if (state == MS_I && wb == WB_NONE && txn[tid].l1_shared) begin
          // Snarf the response of another cache's read
          stat_snarfs++;
          l1_state[snoop.line] = MS_S;
          l1_txn_open[snoop.line] = 1'b1;
          txn[tid].l1_receives = 1'b1;
        end
        remote_sharers[snoop.line] = sharers_of(snoop.line) | (16'd1 << agent);
      end
      CMD_READ_UNIQUE: begin
        source_read(tid, txn[tid].l1_owner);
        txn[tid].remote_receives = 1'b1;
        remote_open[snoop.line] = 1'b1;
        l1_state[snoop.line] = MS_I;
        l1_wb[snoop.line] = WB_NONE;
        remote_sharers.delete(snoop.line);
        remote_owner[snoop.line] = agent;
        txn[tid].remote_writes   = 1'b1;
      end
      CMD_UPGRADE: begin
        l1_state[snoop.line] = MS_I;
        l1_wb[snoop.line] = WB_NONE;
        remote_sharers.delete(snoop.line);
        remote_owner[snoop.line] = agent;
        remote_write(snoop.line, cycle + 3);
        free(tid);
      end
      CMD_MAKE_INVALID: begin
        l1_state[snoop.line] = MS_I;
        l1_wb[snoop.line] = WB_NONE;
        remote_sharers.delete(snoop.line);
        remote_owner.delete(snoop.line);
        shadow_mem[snoop.line] = memory_line(snoop.line);
        free(tid);
      end
      CMD_WRITE_BACK: begin
        check(owner_of(snoop.line) == agent,
              "remote writeback from an agent that does not own the line");
        txn[tid].data = shadow_line(snoop.line);
        txn[tid].data_src = DATA_REMOTE;
        txn[tid].to_memory = 1'b1;
        remote_owner.delete(snoop.line);
        remote_open[snoop.line] = 1'b1;
        begin
          supply_t supply;
          supply.tid = tid;
          supply.data = txn[tid].data;
          supply.err = 1'b0;
          supply.ready_cycle = cycle + 2;
          remote_queue.push_back(supply);
        end
      end
      default: begin
        check(1'b0, $sformatf("remote %s is not modelled", snoop.cmd.name()));
        free(tid);
      end
    endcase
  endfunction

  // Apply the commit or kill driven in this cycle
  function automatic void apply_commit(input int tid);
    if (tid < 0) return;
    txn[tid].commit_cycle = cycle;
    note($sformatf(
         "bus %s %s tid %0d agent %0d line %h shared %b owner %b",
         txn[tid].killed ? "kill" : "commit",
         txn[tid].snoop.cmd.name(),
         tid,
         txn[tid].snoop.src,
         txn[tid].snoop.line,
         txn[tid].shared,
         txn[tid].owner
         ));
    if (txn[tid].killed) begin
      if (txn[tid].snoop.src == AgentId) begin
        stat_retries++;
      end else begin
        remote_req_t entry;
        entry.agent = int'(txn[tid].snoop.src);
        entry.cmd   = txn[tid].snoop.cmd;
        entry.line  = txn[tid].snoop.line;
        entry.age   = 1;
        remote_reqs.push_front(entry);
      end
      free(tid);
      return;
    end
    if (txn[tid].snoop.src == AgentId) commit_from_l1(tid);
    else commit_from_remote(tid);
  endfunction

  // Finish a transaction once its last beat is taken
  function automatic void finish_data(input int tid);
    line_t line;
    line = txn[tid].snoop.line;
    if (txn[tid].data_src == DATA_L1) begin
      l1_supply_pending--;
      last_supply_done = cycle;
    end
    if (txn[tid].to_memory) begin
      cmpl_entry_t entry;
      backing_mem[line] = txn[tid].data;
      entry.due = cycle + longint'($urandom_range(cfg_cmpl_latency_max, cfg_cmpl_latency_min));
      entry.cmpl = '0;
      entry.cmpl.valid = 1'b1;
      entry.cmpl.dst = txn[tid].snoop.src;
      entry.cmpl.src_tag = txn[tid].snoop.src_tag;
      entry.line = line;
      cmpl_queue.push_back(entry);
    end
    if (txn[tid].l1_receives) begin
      l1_txn_open[line] = 1'b0;
      l1_strict_until[line] = cycle + 1;
      l1_loose_until[line] = cycle + longint'(cfg_install_grace);
      if (txn[tid].err) begin
        l1_state[line] = MS_I;
        drop_stores(line);
      end
    end
    if (txn[tid].remote_receives) remote_open[line] = 1'b0;
    if (txn[tid].remote_writes) remote_write(line, cycle + 3);
    free(tid);
  endfunction

  // Take this cycle's beat and broadcast it in the next
  function automatic bus_beat_t take_beat();
    bus_beat_t beat;
    beat = '0;
    case (beat_grant)
      BEAT_L1: begin
        if (beat_mid == BEAT_L1) begin
          check(
              l1_bus_beat_i.valid && l1_bus_beat_i.beat && l1_bus_beat_i.tid == TxnIdW'(beat_mid_tid),
              $sformatf("second beat of tid %0d not presented right after the first", beat_mid_tid
              ));
        end
        if (l1_bus_beat_i.valid) begin
          int tid;
          beat = l1_bus_beat_i;
          tid  = int'(beat.tid);
          if (!(txn[tid].busy && txn[tid].data_src == DATA_L1 && txn[tid].commit_cycle > 0)) begin
            check(1'b0, $sformatf("beat for tid %0d that this cache does not source", tid));
          end else begin
            check(beat.beat == (beat_mid == BEAT_L1), $sformatf(
                  "beat %0d of tid %0d out of order", beat.beat, tid));
            check(
                beat.data == txn[tid].data[beat.beat*BeatW+:BeatW] && !beat.err && beat.poison == '0,
                $sformatf(
                "beat %0d of tid %0d (%s line %h) data %h, expected %h",
                beat.beat,
                tid,
                txn[tid].snoop.cmd.name(),
                txn[tid].snoop.line,
                beat.data,
                txn[tid].data[beat.beat*BeatW+:BeatW]
                ));
          end
        end
      end
      BEAT_MEM, BEAT_REMOTE: begin
        supply_t supply;
        supply = (beat_grant == BEAT_MEM) ? mem_queue[0] : remote_queue[0];
        beat.valid = 1'b1;
        beat.tid = TxnIdW'(supply.tid);
        beat.beat = (beat_mid != BEAT_NONE);
        beat.err = supply.err;
        beat.data = supply.data[beat.beat*BeatW+:BeatW];
        if (beat.beat) begin
          if (beat_grant == BEAT_MEM) void'(mem_queue.pop_front());
          else void'(remote_queue.pop_front());
        end
      end
      default: ;
    endcase
    if (beat.valid)
      note($sformatf("bus beat %0d tid %0d from %s", beat.beat, beat.tid, beat_grant.name()));
    if (beat.valid && !beat.beat) begin
      beat_mid = beat_grant;
      beat_mid_tid = int'(beat.tid);
    end else begin
      if (beat.valid && beat.beat) finish_data(int'(beat.tid));
      beat_mid = BEAT_NONE;
    end
    return beat;
  endfunction

  // Choose the beat source of the next cycle
  function automatic beat_src_e choose_beat();
    beat_src_e candidates[$];
    if (beat_mid != BEAT_NONE) return beat_mid;
    if (mem_queue.size() > 0 && mem_queue[0].ready_cycle <= cycle + 1 && !cfg_hold_mem_data) begin
      candidates.push_back(BEAT_MEM);
    end
    if (remote_queue.size() > 0 && remote_queue[0].ready_cycle <= cycle + 1)
      candidates.push_back(BEAT_REMOTE);
    if (l1_supply_pending > 0 && $urandom_range(99) < cfg_beat_ready_pct)
      candidates.push_back(BEAT_L1);
    if (candidates.size() == 0) return BEAT_NONE;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Drop a remote request that no longer fits the line's state
  function automatic bit remote_valid(inout remote_req_t entry);
    int          owner;
    logic [15:0] sharers;
    owner   = owner_of(entry.line);
    sharers = sharers_of(entry.line);
    case (entry.cmd)
      CMD_READ_SHARED: return owner != entry.agent && !sharers[entry.agent];
      CMD_READ_UNIQUE: return owner != entry.agent;
      CMD_UPGRADE: begin
        if (owner == entry.agent) return 1'b0;
        if (!sharers[entry.agent]) entry.cmd = CMD_READ_UNIQUE;
        return 1'b1;
      end
      CMD_WRITE_BACK: return owner == entry.agent;
      default: return 1'b1;
    endcase
  endfunction

  // Make up one remote request for a hot line
  function automatic void remote_traffic();
    line_t        line;
    int           agent;
    int           owner;
    logic  [15:0] sharers;
    int           pick;
    if (hot_lines.size() == 0 || remote_reqs.size() >= 3) return;
    line = hot_lines[$urandom_range(hot_lines.size()-1)];
    foreach (remote_reqs[i]) if (remote_reqs[i].line == line) return;
    agent = $urandom_range(MaxCores - 1, 1);
    owner = owner_of(line);
    sharers = sharers_of(line);
    pick = $urandom_range(99);
    if (owner != 0 && pick < 30) remote_request(owner, CMD_WRITE_BACK, line);
    else if (sharers != '0 && pick < 45) begin
      for (int a = 1; a < MaxCores; a++) if (sharers[a]) agent = a;
      remote_request(agent, CMD_UPGRADE, line);
    end else if (pick < 75) remote_request(agent, CMD_READ_SHARED, line);
    else remote_request(agent, CMD_READ_UNIQUE, line);
  endfunction

  // Grant one request for a broadcast in the next cycle
  function automatic int arbitrate();
    int         tid;
    int         pick;
    bit         l1_ok;
    bus_snoop_t snoop;
    snoop = '0;
    if ($urandom_range(99) >= cfg_grant_pct) return -1;
    tid = free_tid();
    if (tid < 0) return -1;
    l1_ok = l1_req_q.valid && !line_in_window(l1_req_q.line) &&
        !(cfg_hold_l1_writeback && l1_req_q.cmd == CMD_WRITE_BACK) &&
        !(cfg_hold_l1_reads && l1_req_q.cmd != CMD_WRITE_BACK);
    pick = -1;
    foreach (remote_reqs[i]) begin
      remote_req_t entry;
      if (line_in_window(remote_reqs[i].line) || remote_busy(remote_reqs[i].line)) continue;
      entry = remote_reqs[i];
      if (!remote_valid(entry)) begin
        remote_reqs.delete(i);
        break;
      end
      remote_reqs[i] = entry;
      pick = i;
      break;
    end
    if (l1_ok && (pick < 0 || l1_first)) begin
      snoop.valid = 1'b1;
      snoop.src = AgentId;
      snoop.src_tag = l1_req_q.src_tag;
      snoop.cmd = l1_req_q.cmd;
      snoop.line = l1_req_q.line;
      l1_req_discard = 2;
    end else if (pick >= 0) begin
      snoop.valid = 1'b1;
      snoop.src = AgentW'(remote_reqs[pick].agent);
      snoop.src_tag = SrcTagW'(remote_reqs[pick].cmd == CMD_WRITE_BACK ? SrcTagWbBase : 0);
      snoop.cmd = remote_reqs[pick].cmd;
      snoop.line = remote_reqs[pick].line;
      remote_reqs.delete(pick);
    end else begin
      return -1;
    end
    l1_first = !l1_first;
    snoop.tid = TxnIdW'(tid);
    txn[tid] = blank_txn();
    txn[tid].busy = 1'b1;
    txn[tid].snoop = snoop;
    txn[tid].bcast_cycle = cycle + 1;
    return tid;
  endfunction

  // Watch what this cache asks for
  function automatic void observe_request();
    line_t line;
    if (!l1_bus_req_i.valid) return;
    line = l1_bus_req_i.line;
    if (l1_bus_req_i.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE}) l1_read_seen[line] = cycle;
    if (l1_bus_req_i.cmd == CMD_WRITE_BACK && wb_of(line) == WB_NONE) begin
      bit raced;
      raced = last_remote_take.exists(line) && last_remote_take[line] + 4 >= cycle;
      check(state_of(line) inside {MS_M, MS_O} || raced, $sformatf(
            "writeback requested for line %h held %s", line, state_of(line).name()));
      if (state_of(line) inside {MS_M, MS_O}) begin
        l1_wb[line] = WB_UNORDERED;
        l1_state[line] = MS_I;
      end
    end
  endfunction

  function automatic void check_deadlines();
    foreach (txn[tid]) begin
      if (txn[tid].busy && txn[tid].data_src == DATA_L1 && !txn[tid].late_reported &&
          cycle - txn[tid].commit_cycle > longint'(cfg_supply_bound)) begin
        txn[tid].late_reported = 1'b1;
        check(1'b0, $sformatf(
              "no data from this cache for tid %0d (%s line %h) after %0d cycles",
              tid,
              txn[tid].snoop.cmd.name(),
              txn[tid].snoop.line,
              cfg_supply_bound
              ));
      end
    end
  endfunction

  function automatic void clear();
    foreach (txn[tid]) txn[tid] = blank_txn();
    for (int k = 0; k < SnoopWindow; k++) pipe[k] = -1;
    mem_queue.delete();
    remote_queue.delete();
    remote_reqs.delete();
    cmpl_queue.delete();
    remote_writes.delete();
    remote_owner.delete();
    remote_sharers.delete();
    remote_open.delete();
    l1_read_seen.delete();
    last_remote_take.delete();
    l1_req_q = '0;
    l1_req_discard = 0;
    beat_grant = BEAT_NONE;
    beat_mid = BEAT_NONE;
    l1_supply_pending = 0;
  endfunction

  initial clear();

  // Run one bus cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
      bus_l1_grant_o <= 1'b0;
      bus_l1_snoop_o <= '0;
      bus_l1_commit_o <= '0;
      bus_l1_beat_ready_o <= 1'b0;
      bus_l1_beat_o <= '0;
      bus_l1_cmpl_o <= '0;
    end else begin
      int          tid;
      bus_commit_t commit;
      bus_beat_t   beat;
      bus_cmpl_t   cmpl;

      apply_remote_writes();
      check_sresp(pipe[SnoopWindow-2], l1_bus_sresp_i);
      apply_commit(pipe[SnoopWindow-1]);
      beat = take_beat();
      observe_request();
      check_deadlines();

      commit = make_commit(pipe[SnoopWindow-2]);
      beat_grant = choose_beat();

      cmpl = '0;
      if (cmpl_queue.size() > 0 && cmpl_queue[0].due <= cycle + 1 && !cfg_hold_cmpl) begin
        cmpl = cmpl_queue[0].cmpl;
        if (cmpl.dst == AgentId) begin
          l1_wb[cmpl_queue[0].line] = WB_NONE;
          l1_strict_until[cmpl_queue[0].line] = cycle + 1;
          l1_loose_until[cmpl_queue[0].line] = cycle + 4;
        end else begin
          remote_open[cmpl_queue[0].line] = 1'b0;
        end
        void'(cmpl_queue.pop_front());
      end

      if (remote_pct > 0 && $urandom_range(99) < remote_pct) remote_traffic();
      tid = arbitrate();
      for (int k = SnoopWindow - 1; k > 0; k--) pipe[k] = pipe[k-1];
      pipe[0] = tid;
      if (tid >= 0) begin
        note($sformatf(
             "bus broadcast %s tid %0d agent %0d line %h",
             txn[tid].snoop.cmd.name(),
             tid,
             txn[tid].snoop.src,
             txn[tid].snoop.line
             ));
      end

      if (l1_req_discard > 0) begin
        l1_req_q = '0;
        l1_req_discard--;
      end else begin
        l1_req_q = l1_bus_req_i;
      end

      bus_l1_grant_o <= tid >= 0 && txn[tid].snoop.src == AgentId;
      bus_l1_snoop_o <= tid >= 0 ? txn[tid].snoop : '0;
      bus_l1_commit_o <= commit;
      bus_l1_beat_ready_o <= beat_grant == BEAT_L1;
      bus_l1_beat_o <= beat;
      bus_l1_cmpl_o <= cmpl;
    end
  end

  // Check that this cache stays quiet in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      check(!l1_bus_req_i.valid && !l1_bus_beat_i.valid, "bus port active in reset");
    end
  end

endmodule
