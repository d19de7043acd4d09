// L1 testbench answers and commits of the other agents

package tsd_l1_commit_pkg;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_l1_tb_pkg::*;
  import tsd_l1_agents_pkg::*;

  // Check the answer to a broadcast three cycles after it
  function automatic void check_sresp(input int tid, input bus_sresp_t sresp);
    bus_snoop_t   snoop;
    line_t        line;
    model_state_e state;
    model_wb_e    wb;
    bit           expect_owner;
    bit           held;
    bit           kill_ok;
    string        name;
    if (tid < 0) begin
      check(!sresp.valid, "snoop response with no broadcast three cycles before");
      return;
    end
    snoop = txn[tid].snoop;
    line = snoop.line;
    state = state_of(line);
    wb = wb_of(line);
    name = $sformatf("%s tid %0d from agent %0d line %h", snoop.cmd.name(), tid, snoop.src, line);
    check(sresp.valid && sresp.tid == TxnIdW'(tid), $sformatf(
          "no snoop answer at T+3 for %s (valid %b tid %0d)", name, sresp.valid, sresp.tid));
    note($sformatf(
         "bus answer %s: kill %b shared %b owner %b, line %s",
         name,
         sresp.kill,
         sresp.shared,
         sresp.owner,
         state.name()
         ));
    txn[tid].l1_kill   = sresp.valid && sresp.kill;
    txn[tid].l1_shared = sresp.valid && sresp.shared;
    txn[tid].l1_owner  = sresp.valid && sresp.owner;
    txn[tid].line_owner = sresp.valid && sresp.owner && (state inside {MS_M, MS_O});
    txn[tid].l1_snarf  = sresp.valid && sresp.snarf;
    if (sresp.kill) stat_l1_kills++;

    // The snarf wire answers only another agent's ReadShared, and only with shared
    if (sresp.snarf) begin
      stat_snarf_wires++;
      check(snoop.src != agent_id && snoop.cmd == CMD_READ_SHARED && sresp.shared && !sresp.kill,
            $sformatf("%s answered snarf with shared %b kill %b", name, sresp.shared, sresp.kill));
    end
    if (snoop.src == agent_id) return;

    // Kill conditions 1 to 3 must kill, 4 and 5 may
    expect_owner = state inside {MS_M, MS_O} || wb == WB_UNORDERED;
    if (strict_kill(line) || wb == WB_ORDERED) begin
      check(sresp.kill, $sformatf("%s not killed while the line is in transition here", name));
      return;
    end
    if (sresp.kill) begin
      kill_ok = loose_kill(line) || ((state inside {MS_M, MS_O}) && supply_busy(tid));
      txn[tid].kill_supply_only = !loose_kill(line);
      if (!kill_ok && state inside {MS_M, MS_O}) begin
        // A dirty victim being copied out kills before its WriteBack shows, so wait for it.
        evict_kill_t entry;
        entry.line = line;
        entry.deadline = cycle + 64;
        entry.name = name;
        evict_kills.push_back(entry);
      end else begin
        check(kill_ok, $sformatf("%s killed with the line stable in %s", name, state.name()));
      end
      return;
    end

    // Owner and shared follow the answer table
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
    held = state != MS_I;
    case (snoop.cmd)
      CMD_READ_SHARED: begin
        if (!held && wb == WB_NONE) begin
          check(!sresp.shared || core_reads_line(line) || l1_read_recent(
                line, txn[tid].bcast_cycle - 4), $sformatf(
                "%s shared asserted for a line not held and not waited on", name));
        end else if (expect_owner) begin
          check(sresp.shared, $sformatf("%s shared not asserted for a line owned here", name));
        end
      end
      CMD_CLEAN_SHARED: begin
        // A dirty line may have become a victim entry, which answers without shared
        if (wb == WB_UNORDERED || !held) begin
          check(!sresp.shared, $sformatf("%s shared asserted for a line not cached here", name));
        end
      end
      default: begin
        check(!sresp.shared, $sformatf("%s shared asserted although the line is given up", name));
      end
    endcase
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
    if (remote_kill && snoop.src == agent_id && remote_cbo_wait.exists(snoop.line) &&
        remote_cbo_wait[snoop.line]) begin
      stat_cbo_wait_kills++;
    end
    mem_kill = stim_range(StreamBus, 99) < cfg_mem_kill_pct;
    if (snoop.src == agent_id) begin
      foreach (kill_lines[i]) mem_kill |= kill_lines[i] == snoop.line;
    end
    commit.valid = 1'b1;
    commit.killed = txn[tid].l1_kill || remote_kill || mem_kill;
    commit.tid = TxnIdW'(tid);
    commit.src = snoop.src;
    commit.src_tag = snoop.src_tag;
    commit.cmd = snoop.cmd;
    commit.line = snoop.line;
    commit.shared = remote_shared || (snoop.src != agent_id && txn[tid].l1_shared);
    // The requester's own owner answer counts for its CleanShared and CleanInvalid
    commit.owner = remote_owner_bit || (txn[tid].l1_owner && ((snoop.src != agent_id) ||
                   (snoop.cmd inside {CMD_CLEAN_SHARED, CMD_CLEAN_INVALID})));
    txn[tid].killed = commit.killed;
    txn[tid].shared = commit.shared;
    txn[tid].owner = commit.owner;
    return commit;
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
      supply.ready_cycle = cycle + longint'(stim_range(StreamBus, 6, 2));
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
      if (stim_range(StreamBus, 99) < mem_error_pct) supply.err = 1'b1;
      txn[tid].err = supply.err;
      supply.ready_cycle = cycle +
          longint'(stim_range(StreamBus, cfg_mem_latency_max, cfg_mem_latency_min));
      mem_queue.push_back(supply);
    end
  endfunction

  // Send the owner's copy of a line to the memory side
  function automatic void source_clean(input int tid, input bit l1_owner);
    line_t line;
    line = txn[tid].snoop.line;
    txn[tid].data = shadow_line(line);
    txn[tid].to_memory = 1'b1;

    // Kill every request to the line until the completion, as the remote requester's MSHR
    // does, also while this cache supplies the data. Memory is stale until the last beat. An
    // own CBO's MSHR kills in this cache instead.
    if (txn[tid].snoop.src != agent_id) begin
      remote_open[line] = 1'b1;
      remote_cbo_wait[line] = 1'b1;
    end
    if (l1_owner) begin
      txn[tid].data_src = DATA_L1;
      l1_supply_pending++;
      stat_l1_supplies++;
    end else begin
      supply_t supply;
      txn[tid].data_src = DATA_REMOTE;
      supply.tid = tid;
      supply.data = txn[tid].data;
      supply.err = 1'b0;
      supply.ready_cycle = cycle + 2;
      remote_queue.push_back(supply);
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
    own_commits[snoop.line].push_back(snoop.cmd);
    own_commit_log[snoop.line].push_back('{cycle: cycle, cmd: snoop.cmd, notice: txn[tid].notice});
    case (snoop.cmd)
      CMD_READ_SHARED, CMD_READ_UNIQUE: begin
        check(!(state inside {MS_M, MS_O}) && wb == WB_NONE, $sformatf(
              "%s committed with the line %s and writeback %s", name, state.name(), wb.name()));

        // The notice names a clean line that left the cache at the allocation, and that no
        // own read has taken back since
        if (txn[tid].notice.valid) begin
          line_t victim;
          victim = txn[tid].notice.line;
          stat_notices++;
          check(!(state_of(victim) inside {MS_M, MS_O}) && wb_of(victim) == WB_NONE,
                $sformatf("%s carries notice %h of a line held %s, writeback %s", name, victim,
                          state_of(victim).name(), wb_of(victim).name()));
          check(!(l1_txn_open.exists(victim) && l1_txn_open[victim]),
                $sformatf("%s carries notice %h while an own read of it is open", name, victim));
          l1_state[victim] = MS_I;
        end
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
          l1_state[snoop.line] = txn[tid].owner ? MS_M : MS_E;
          remote_owner.delete(snoop.line);
          remote_sharers.delete(snoop.line);
        end
      end
      CMD_UPGRADE: begin
        check(state inside {MS_S, MS_O}, $sformatf(
              "%s committed with the line %s", name, state.name()));
        check(!txn[tid].notice.valid, $sformatf("%s carries a notice", name));
        l1_state[snoop.line] = MS_M;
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
      CMD_CLEAN_SHARED, CMD_CLEAN_INVALID: begin
        check(wb == WB_NONE, $sformatf("%s committed with writeback %s", name, wb.name()));
        check(txn[tid].l1_owner == (state inside {MS_M, MS_O}), $sformatf(
              "%s answered owner %b with the line %s", name, txn[tid].l1_owner, state.name()));
        stat_l1_cbos++;

        // An owner anywhere writes the line to memory, and the MSHR kills until the completion
        if (txn[tid].l1_owner || owner_of(snoop.line) != 0) begin
          source_clean(tid, txn[tid].l1_owner);
          l1_txn_open[snoop.line] = 1'b1;
        end else begin
          free(tid);
        end
        l1_loose_until[snoop.line] = cycle + longint'(cfg_install_grace);
        if (snoop.cmd == CMD_CLEAN_INVALID) begin
          l1_state[snoop.line] = MS_I;
          remote_sharers.delete(snoop.line);
          remote_owner.delete(snoop.line);
        end else if (state == MS_M) begin
          l1_state[snoop.line] = MS_E;
        end else if (state == MS_O) begin
          l1_state[snoop.line] = txn[tid].shared ? MS_S : MS_E;
        end
      end
      CMD_MAKE_INVALID: begin
        check(wb == WB_NONE, $sformatf("%s committed with writeback %s", name, wb.name()));
        stat_l1_cbos++;

        // Every copy goes without a copy-out, so memory holds the line's value again
        l1_state[snoop.line] = MS_I;
        l1_loose_until[snoop.line] = cycle + longint'(cfg_install_grace);
        remote_sharers.delete(snoop.line);
        remote_owner.delete(snoop.line);
        shadow_mem[snoop.line] = memory_line(snoop.line);
        free(tid);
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
    line_t        line;
    model_state_e state;
    model_wb_e    wb;
    int           agent;
    bit           dirty;
    snoop = txn[tid].snoop;
    line = snoop.line;
    agent = int'(snoop.src);
    state = state_of(line);
    wb = wb_of(line);
    dirty = state inside {MS_M, MS_O} || wb == WB_UNORDERED;
    stat_remote_commits++;
    if (cmd_moves_data(snoop.cmd)) begin
      check(txn[tid].l1_owner == dirty, $sformatf(
            "%s tid %0d answered owner %b, line %s at commit",
            snoop.cmd.name(),
            tid,
            txn[tid].l1_owner,
            state.name()
            ));
    end
    if (snoop.cmd != CMD_WRITE_BACK) last_remote_take[line] = cycle;

    // A victim that loses its line never asks for its WriteBack
    if (snoop.cmd != CMD_READ_SHARED) begin
      foreach (evict_kills[i]) begin
        if (evict_kills[i].line == line) begin
          evict_kills.delete(i);
          break;
        end
      end
    end

    // Copy-out of a line this cache supplies kills until the last beat
    if (txn[tid].l1_owner) l1_loose_until[line] = cycle + 100000;
    if (txn[tid].l1_owner && (state inside {MS_M, MS_O})) begin
      txn[tid].supply_entry = 1'b1;
      supply_entry_pending++;
    end

    case (snoop.cmd)
      CMD_READ_SHARED: begin
        source_read(tid, txn[tid].l1_owner);
        txn[tid].remote_receives = 1'b1;
        remote_open[line] = 1'b1;

        // A line not held here is answered shared only by an MSHR that snarfs it. A line the
        // model holds clean may have left without a bus transaction, and its miss snarfs too.
        if (state == MS_I && wb == WB_NONE) begin
          check(txn[tid].l1_snarf == txn[tid].l1_shared, $sformatf(
                "%s tid %0d for a line not held: snarf %b, shared %b",
                snoop.cmd.name(), tid, txn[tid].l1_snarf, txn[tid].l1_shared));
        end
        if (state inside {MS_M, MS_O}) begin
          check(!txn[tid].l1_snarf, $sformatf(
                "%s tid %0d answered snarf for a line held %s", snoop.cmd.name(), tid,
                state.name()));
          l1_state[line] = MS_O;
        end else if (txn[tid].l1_snarf) begin
          // Snarf the response of another cache's read
          stat_snarfs++;
          l1_state[line] = MS_S;
          l1_txn_open[line] = 1'b1;
          txn[tid].l1_receives = 1'b1;
        end else if (state inside {MS_S, MS_E}) begin
          l1_state[line] = txn[tid].l1_shared ? MS_S : MS_I;
        end
        remote_sharers[line] = sharers_of(line) | (16'd1 << agent);
      end
      CMD_READ_UNIQUE: begin
        source_read(tid, txn[tid].l1_owner);
        txn[tid].remote_receives = 1'b1;
        remote_open[line] = 1'b1;
        l1_state[line] = MS_I;
        l1_wb[line] = WB_NONE;
        remote_sharers.delete(line);
        remote_owner[line] = agent;
        txn[tid].remote_writes = 1'b1;
      end
      CMD_UPGRADE, CMD_MAKE_UNIQUE: begin
        l1_state[line] = MS_I;
        l1_wb[line] = WB_NONE;
        remote_sharers.delete(line);
        remote_owner[line] = agent;
        remote_write(line, cycle + 3, snoop.cmd == CMD_MAKE_UNIQUE);
        free(tid);
      end
      CMD_MAKE_INVALID: begin
        l1_state[line] = MS_I;
        l1_wb[line] = WB_NONE;
        remote_sharers.delete(line);
        remote_owner.delete(line);
        shadow_mem[line] = memory_line(line);
        free(tid);
      end
      CMD_CLEAN_SHARED, CMD_CLEAN_INVALID: begin
        if (txn[tid].l1_owner || owner_of(line) != 0) source_clean(tid, txn[tid].l1_owner);
        else free(tid);
        if (snoop.cmd == CMD_CLEAN_INVALID) begin
          l1_state[line] = MS_I;
          remote_sharers.delete(line);
          remote_owner.delete(line);
        end else if (state != MS_I && !txn[tid].l1_shared) begin
          l1_state[line] = MS_I;
        end else if (state == MS_M) begin
          l1_state[line] = MS_O;
        end
        l1_wb[line] = WB_NONE;
      end
      CMD_WRITE_BACK: begin
        check(owner_of(line) == agent, "remote writeback from an agent that does not own the line");
        remote_owner.delete(line);
        source_clean(tid, 1'b0);
      end
      default: begin
        check(1'b0, $sformatf("remote %s is not modelled", snoop.cmd.name()));
        free(tid);
      end
    endcase
  endfunction

  // A store in the broadcast cycle itself is ordered before the snoop, so its data must travel
  // with the line. One in a later cycle of the window breaks hazard rule 3, unless this cache
  // killed the snoop for a reason other than a busy supply entry.
  function automatic void check_rule3(input int tid);
    line_t line;
    line = txn[tid].snoop.line;
    if (txn[tid].l1_kill && !txn[tid].kill_supply_only) return;
    if (!last_store_cycle.exists(line) || last_store_cycle[line] <= txn[tid].bcast_cycle) return;
    check(1'b0, $sformatf(
          "store to line %h performed at %0d inside the window of %s broadcast at %0d",
          line,
          last_store_cycle[line],
          txn[tid].snoop.cmd.name(),
          txn[tid].bcast_cycle
          ));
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
    if (txn[tid].snoop.src != agent_id) check_rule3(tid);
    if (txn[tid].killed) begin
      if (txn[tid].snoop.src == agent_id) begin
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
    if (txn[tid].snoop.src == agent_id) commit_from_l1(tid);
    else commit_from_remote(tid);
  endfunction

  // Finish a transaction once its last beat is taken
  function automatic void finish_data(input int tid);
    line_t line;
    line = txn[tid].snoop.line;
    if (txn[tid].supply_entry) begin
      supply_entry_pending--;
      last_supply_entry_done = cycle;
    end
    if (txn[tid].data_src == DATA_L1) begin
      l1_supply_pending--;
      last_supply_done = cycle;
      if (txn[tid].snoop.src != agent_id) l1_loose_until[line] = cycle + 4;
    end
    if (txn[tid].data_src == DATA_REMOTE && txn[tid].to_memory && txn[tid].snoop.src == agent_id) begin
      remote_open[line] = 1'b0;
    end
    if (txn[tid].to_memory) begin
      cmpl_entry_t entry;
      backing_mem[line] = txn[tid].data;
      entry.due = cycle + longint'(stim_range(StreamBus, cfg_cmpl_latency_max, cfg_cmpl_latency_min));
      entry.cmpl = '0;
      entry.cmpl.valid = 1'b1;
      entry.cmpl.dst = txn[tid].snoop.src;
      entry.cmpl.src_tag = txn[tid].snoop.src_tag;
      entry.line = line;
      entry.own_cbo = (txn[tid].snoop.src == agent_id) && (txn[tid].snoop.cmd != CMD_WRITE_BACK);
      cmpl_queue.push_back(entry);
    end
    if (txn[tid].l1_receives) begin
      fill_cycle[line] = cycle + 1;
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
    free(tid, cycle + 1);
  endfunction

endpackage
