// L2 presence tests, included in the test runner

  // Lines of the presence tests, from tags of their own. Each case takes L2 slices (bank and
  // set) that no other line of the test uses, and L1 sets that its own L1 has not used before.
  localparam longint unsigned PresenceTagBase = 64'h3_0000;
  localparam int unsigned PresenceEvictLimit = 48;

  longint unsigned presence_tag = PresenceTagBase;
  longint unsigned presence_slice_next = 5;
  bit presence_slice_taken[longint unsigned];
  int unsigned presence_set_use[MaxCores][Sets];
  bit presence_set_owned[MaxCores][Sets];
  bit presence_set_touched[MaxCores][Sets];

  function automatic void presence_round_start();
    for (int core = 0; core < MaxCores; core++) begin
      for (int set = 0; set < Sets; set++) presence_set_use[core][set] = 0;
    end
    event_log.delete();
  endfunction

  function automatic int unsigned other_core(int unsigned core);
    return (core + NumCores / 2) % NumCores;
  endfunction

  // An L2 slice no line of the test has used
  function automatic longint unsigned presence_slice();
    while (presence_slice_taken.exists(presence_slice_next)) begin
      presence_slice_next = (presence_slice_next + 37) % L2Slices;
    end
    presence_slice_taken[presence_slice_next] = 1'b1;
    return presence_slice_next;
  endfunction

  // A line of a slice for one L1. An owned line takes an L1 set that its L1 has never used and
  // keeps the set to itself, so the case decides which lines the set holds. Other lines share
  // a set with at most one more line of the round, so their L1 keeps them.
  function automatic longint unsigned presence_line(int unsigned core, longint unsigned slice,
                                                    bit owned = 1'b0);
    forever begin
      longint unsigned line;
      int unsigned set;
      line = l2_slice_line(slice, presence_tag);
      presence_tag++;
      set = line % Sets;
      if (owned && (presence_set_use[core][set] == 0) && !presence_set_owned[core][set] &&
          !presence_set_touched[core][set]) begin
        presence_set_owned[core][set] = 1'b1;
        presence_set_use[core][set] = Ways;
        return line;
      end
      if (!owned && (presence_set_use[core][set] < 2) && !presence_set_owned[core][set]) begin
        presence_set_use[core][set]++;
        return line;
      end
    end
  endfunction

  // A line of a given L1 set in a slice of its own, to push lines out of that set
  function automatic longint unsigned presence_filler(int unsigned set);
    forever begin
      longint unsigned tag;
      tag = presence_tag;
      presence_tag++;
      for (int high = 0; high < 8; high++) begin
        longint unsigned low;
        longint unsigned slice;
        low = (high << IndexW) | set;
        slice = low ^ (l2_index_fold(tag, 8) << 2) ^ l2_index_fold(tag, 2);
        if (!presence_slice_taken.exists(slice)) begin
          presence_slice_taken[slice] = 1'b1;
          return (tag << 10) | low;
        end
      end
    end
  endfunction

  // Every load of the tests goes through here, so that an owned set is one its L1 never used
  function automatic void push_load(int unsigned core, int unsigned thread, longint unsigned line,
                                    int unsigned word = 0, int unsigned gap = 0,
                                    bit wait_idle = 1'b0);
    presence_set_touched[core][line % Sets] = 1'b1;
    push_script(core, thread, make_req(OP_LOAD, line_addr(line, word), 8'hff, '0), gap, wait_idle);
  endfunction

  // Load lines one at a time in one thread, so that they are installed in this order
  task automatic load_in_order(int unsigned core, longint unsigned lines[$]);
    foreach (lines[index]) begin
      push_load(core, 0, lines[index], 0, 0, 1'b1);
    end
    wait_idle("loads in order");
  endtask

  // Cycle of the first commit after a cycle that carries a clean-eviction notice of a line
  function automatic longint notice_commit(longint unsigned victim, int src, int killed,
                                           longint after);
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind != LogCommit) || (record.cycle <= after)) continue;
      if (!record.commit.victim_valid || (record.commit.victim_line != LineAddrW'(victim))) continue;
      if ((src >= 0) && (record.commit.src != AgentW'(src))) continue;
      if ((killed >= 0) && (record.commit.killed != killed[0])) continue;
      return record.cycle;
    end
    return -1;
  endfunction

  // Unkilled commits of a command, of any line, after a cycle
  function automatic int unsigned commits_after(bus_cmd_e cmd, longint after);
    int unsigned count;
    count = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle > after) &&
          !event_log[index].commit.killed && (event_log[index].commit.cmd == cmd)) begin
        count++;
      end
    end
    return count;
  endfunction

  // First unkilled BackInvalidate after a cycle, as its log record, or cycle -1
  function automatic log_rec_t back_inval_after(longint after);
    log_rec_t none;
    none.cycle = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle > after) &&
          !event_log[index].commit.killed &&
          (event_log[index].commit.cmd == CMD_BACK_INVALIDATE)) begin
        return event_log[index];
      end
    end
    return none;
  endfunction

  // Cycle of the last beat of a transaction after its commit, or -1
  function automatic longint last_beat(logic [TxnIdW-1:0] tid, longint after);
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogBeat) && (event_log[index].tid == tid) &&
          (event_log[index].cycle > after) && event_log[index].beat) begin
        return event_log[index].cycle;
      end
    end
    return -1;
  endfunction

  function automatic logic [TxnIdW-1:0] commit_tid(longint unsigned line, longint at);
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == at) &&
          (event_log[index].line == line)) begin
        return event_log[index].tid;
      end
    end
    return '0;
  endfunction

  function automatic int unsigned own_commits_after(longint unsigned line, int unsigned src,
                                                    longint after);
    int unsigned count;
    count = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle > after) &&
          (event_log[index].line == line) && !event_log[index].commit.killed &&
          (event_log[index].commit.src == AgentW'(src))) begin
        count++;
      end
    end
    return count;
  endfunction

  // An L1 that asked for a line after a cycle, answered shared to another L1's ReadShared of it
  // and committed no request of its own has snarfed that ReadShared
  function automatic bit snarfed_after(longint unsigned line, int unsigned core,
                                       longint commit_cycle, logic [TxnIdW-1:0] tid,
                                       longint after);
    bit asked;
    bit answered;
    asked = 1'b0;
    answered = 1'b0;
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.agent != core) || (record.line != line) || (record.cycle <= after)) continue;
      if ((record.kind == LogRequest) && record.bus_req.valid &&
          (record.bus_req.cmd == CMD_READ_SHARED) && (record.cycle <= commit_cycle)) begin
        asked = 1'b1;
      end
      if ((record.kind == LogAnswer) && (record.tid == tid) && record.sresp.shared &&
          (record.cycle < commit_cycle) && (record.cycle >= commit_cycle - 2)) begin
        answered = 1'b1;
      end
    end
    return asked && answered && (own_commits_after(line, core, after) == 0);
  endfunction

  function automatic bit commit_snarf(longint unsigned line, longint at, int unsigned core);
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == at) &&
          (event_log[index].line == line)) begin
        return event_log[index].commit.snarf[core];
      end
    end
    return 1'b0;
  endfunction

  // A load of a line that must hit in its L1: no bus transaction of that L1 on the line
  task automatic expect_l1_hit(int unsigned core, longint unsigned line, string what);
    longint start;
    start = cycle;
    push_load(core, 2, line, 5, 0, 1'b1);
    wait_idle("load that must hit");
    expect_true(count_commits_after(line, core, start) == 0, $sformatf(
                "%s: L1 %0d no longer held line 0x%0x, its load went to the bus", what, core,
                line));
  endtask

  function automatic int unsigned count_commits_after(longint unsigned line, int unsigned src,
                                                      longint after);
    int unsigned count;
    count = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle > after) &&
          (event_log[index].line == line) && (event_log[index].commit.src == AgentW'(src))) begin
        count++;
      end
    end
    return count;
  endfunction

  // Miss into a slice from one L1 until the L2 evicts a line held by another L1. The eviction
  // must back-invalidate the holder, whose next load of the line then misses. A line that
  // leaves the L2 without one is read from memory again by the loader's check load.
  task automatic expect_back_invalidate(longint unsigned slice, longint unsigned line,
                                        int unsigned holder, int unsigned loader, string what);
    longint start;
    longint found;
    int unsigned misses;
    start = cycle;
    found = -1;
    misses = 0;
    while ((found < 0) && (misses < PresenceEvictLimit)) begin
      for (int thread = 0; thread < ThreadsPerCore; thread++) begin
        push_load(loader, thread, presence_line(loader, slice));
      end
      misses += ThreadsPerCore;
      wait_idle("misses into the slice");
      found = find_event(LogCommit, line, MemAgent, CMD_BACK_INVALIDATE, 0, start);
    end
    if (found < 0) begin
      int reads_before;
      reads_before = reads_of(line);
      push_load(loader, 0, line, 1, 0, 1'b1);
      wait_idle("check load of the line");
      expect_true(1'b0, $sformatf(
                  "%s: line 0x%0x of L1 %0d %s after %0d misses into its set, with no BackInvalidate",
                  what, line, holder, (reads_of(line) > reads_before) ?
                  "left the L2" : "was still not evicted from the L2", misses));
      return;
    end
    start = cycle;
    push_load(holder, 3, line, 2, 0, 1'b1);
    wait_idle("load after the BackInvalidate");
    expect_true(find_event(LogCommit, line, holder, CMD_READ_SHARED, 0, start) >= 0, $sformatf(
                "%s: L1 %0d still held line 0x%0x after its BackInvalidate at %0d", what, holder,
                line, found));
    $display("[%0d] %s: BackInvalidate of line 0x%0x at %0d after %0d misses into its set",
             cycle, what, line, found, misses);
  endtask

  // A clean line evicted from its L1 by a miss leaves the L2 with no BackInvalidate, and a
  // line still held is back-invalidated
  task automatic test_presence_notice();
    int unsigned notices;
    int unsigned silent;
    if (!build_l2) $fatal(1, "test presence_notice needs the L2 build");
    steady_memory();
    log_events = 1'b1;
    notices = 0;
    silent = 0;
    for (int round = 0; round < 4; round++) begin
      int unsigned core;
      int unsigned other;
      longint unsigned slice;
      longint unsigned line;
      longint unsigned held[$];
      longint unsigned fillers[$];
      longint notice_at;
      longint step;
      int reads_before;
      log_rec_t back;
      string what;
      core = round % NumCores;
      other = other_core(core);
      what = $sformatf("notice round %0d", round);
      presence_round_start();
      slice = presence_slice();
      line = presence_line(core, slice, 1'b1);

      // Take X into L1 c alone, then push it out by four misses to its L1 set
      load_in_order(core, '{line});
      for (int way = 0; way < Ways; way++) fillers.push_back(presence_filler(line % Sets));
      load_in_order(core, fillers);
      notice_at = notice_commit(line, core, 0, -1);
      expect_true(notice_at >= 0, $sformatf(
                  "%s: no commit of L1 %0d carried the clean-eviction notice of line 0x%0x",
                  what, core, line));
      if (notice_at >= 0) notices++;

      // Fill the other 15 ways of the slice with lines L1 d holds
      for (int way = 1; way < L2Ways; way++) held.push_back(presence_line(other, slice));
      foreach (held[index]) begin
        push_load(other, index % ThreadsPerCore, held[index]);
      end
      wait_idle("fill the slice");
      expect_true(commits_after(CMD_BACK_INVALIDATE, -1) == 0, $sformatf(
                  "%s: a BackInvalidate came while the slice still had invalid ways", what));

      // The next miss must take X, the only way without presence
      step = cycle;
      held.push_back(presence_line(other, slice));
      push_load(other, 0, held[$], 0, 0, 1'b1);
      wait_idle("miss into the full slice");
      back = back_inval_after(step);
      expect_true(back.cycle < 0, $sformatf(
                  "%s: the miss into the full slice back-invalidated line 0x%0x at %0d, X 0x%0x had no holder",
                  what, back.line, back.cycle, line));

      // The slice now holds only lines of L1 d, so the next miss back-invalidates one of them
      step = cycle;
      held.push_back(presence_line(other, slice));
      push_load(other, 1, held[$], 0, 0, 1'b1);
      wait_idle("miss into the held slice");
      back = back_inval_after(step);
      expect_true((back.cycle >= 0) && (back.line inside {held}), $sformatf(
                  "%s: the miss into a slice of held lines sent no BackInvalidate of one of them",
                  what));
      if (back.cycle >= 0) begin
        step = cycle;
        push_load(other, 2, back.line, 6, 0, 1'b1);
        wait_idle("load the back-invalidated line");
        expect_true(find_event(LogCommit, back.line, other, CMD_READ_SHARED, 0, step) >= 0,
                    $sformatf("%s: L1 %0d still held line 0x%0x after its BackInvalidate",
                              what, other, back.line));
      end

      // X was never back-invalidated and is no longer in the L2
      expect_true(find_event(LogCommit, line, MemAgent, CMD_BACK_INVALIDATE, -1, -1) < 0, $sformatf(
                  "%s: line 0x%0x, dropped clean by L1 %0d, was back-invalidated", what, line, core));
      reads_before = reads_of(line);
      push_load(other, 3, line, 4, 0, 1'b1);
      wait_idle("load X again");
      expect_true(reads_of(line) > reads_before, $sformatf(
                  "%s: line 0x%0x was still in the L2 after the miss that should have evicted it",
                  what, line));
      if ((find_event(LogCommit, line, MemAgent, CMD_BACK_INVALIDATE, -1, -1) < 0) &&
          (reads_of(line) > reads_before)) begin
        silent++;
      end
      $display("[%0d] %s: notice of 0x%0x at %0d, held line 0x%0x back-invalidated at %0d",
               cycle, what, line, notice_at, back.line, back.cycle);
      dump_log(what);
    end
    $display("presence: %0d of 4 rounds carried the notice, %0d evicted X with no BackInvalidate",
             notices, silent);
    log_events = 1'b0;
  endtask

  // PR-1: L1 c misses X again while its miss on Y carries the notice of X. Y is killed round
  // after round because the L2 is filling Y for L1 d with the AXI reads held.
  task automatic test_presence_refetch();
    int unsigned reached;
    int unsigned in_window;
    int unsigned before_grant;
    if (!build_l2) $fatal(1, "test presence_refetch needs the L2 build");
    steady_memory();
    log_events = 1'b1;
    reached = 0;
    in_window = 0;
    before_grant = 0;
    for (int round = 0; round < 24; round++) begin
      int unsigned core;
      int unsigned other;
      int unsigned delay;
      bit store;
      longint unsigned slice;
      longint unsigned line_x;
      longint unsigned line_y;
      longint unsigned lines[$];
      longint other_commit;
      longint first_kill;
      longint next_y;
      longint started;
      longint accepted_at;
      longint refetch_at;
      longint y_done;
      longint late_notice;
      bit window_hit;
      string what;
      core = round % NumCores;
      other = other_core(core);
      delay = round / 2 % 12;
      store = (round % 4) == 3;
      what = $sformatf("refetch round %0d", round);
      presence_round_start();
      slice = presence_slice();
      line_x = presence_line(core, slice, 1'b1);
      line_y = presence_filler(line_x % Sets);

      // X is installed first, so that the miss on Y takes its way
      lines = '{line_x};
      for (int way = 1; way < Ways; way++) lines.push_back(presence_filler(line_x % Sets));
      load_in_order(core, lines);

      // L1 d starts the L2 fill of Y and holds it; c's miss on Y is then killed at every try
      axi_hold_reads = 1'b1;
      push_load(other, 0, line_y);
      started = cycle;
      other_commit = -1;
      while ((other_commit < 0) && (cycle - started < 400)) begin
        @(posedge clk_i);
        other_commit = find_event(LogCommit, line_y, other, CMD_READ_SHARED, 0, -1);
      end
      push_load(core, 0, line_y, 1);
      first_kill = -1;
      while ((first_kill < 0) && (cycle - started < 800)) begin
        @(posedge clk_i);
        first_kill = find_event(LogCommit, line_y, core, CMD_READ_SHARED, 1, -1);
      end

      // Touch X again from another thread of c, swept over the kill rounds of Y
      wait_cycles(delay);
      push_script(core, 1, make_req(store ? OP_STORE : OP_LOAD, line_addr(line_x, 3), 8'hff,
                                    stim_dword(StreamTest)));
      wait_cycles(200);
      axi_hold_reads = 1'b0;
      wait_idle("refetch race");
      push_script(core, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("fence");

      // Find the race on the bus
      accepted_at = first_event(LogAccept, core * ThreadsPerCore + 1, store ? OP_STORE : OP_LOAD,
                                line_x, -1);
      refetch_at = find_event(LogCommit, line_x, core, store ? CMD_READ_UNIQUE : CMD_READ_SHARED,
                              0, first_kill);
      y_done = find_event(LogCommit, line_y, core, CMD_READ_SHARED, 0, -1);
      next_y = find_event(LogCommit, line_y, core, CMD_READ_SHARED, -1, accepted_at + 1);
      window_hit = (next_y >= 0) && (accepted_at + 2 >= next_y - 4);
      if ((notice_commit(line_x, core, -1, -1) >= 0) && (refetch_at >= 0) && (y_done > refetch_at))
      begin
        reached++;
        if (window_hit) in_window++;
        else before_grant++;
      end
      $display("%s", $sformatf({"[%0d] %s: %s of X 0x%0x accepted at %0d, next commit of Y at ",
                                "%0d, X committed at %0d, Y first killed at %0d and committed at ",
                                "%0d, notice seen %0d"}, cycle, what, store ? "store" : "load",
                               line_x, accepted_at, next_y, refetch_at, first_kill, y_done,
                               notice_commit(line_x, core, -1, -1) >= 0));

      // No notice of X may take effect after c took X again
      late_notice = notice_commit(line_x, core, 0, refetch_at);
      expect_true((refetch_at < 0) || (late_notice < 0), $sformatf(
                  "%s: the notice of X 0x%0x committed at %0d, after L1 %0d took X again at %0d",
                  what, line_x, late_notice, core, refetch_at));

      // c still holds X, and the L2 must back-invalidate it there
      expect_l1_hit(core, line_x, what);
      expect_back_invalidate(slice, line_x, core, other, what);
      dump_log(what);
    end
    $display("presence: PR-1 reached in %0d of 24 rounds, %0d with X missed in the window of Y, %0d before its grant",
             reached, in_window, before_grant);
    expect_true((in_window > 0) && (before_grant > 0), $sformatf(
                "PR-1: X was missed again in the window of Y in %0d rounds and before its grant in %0d",
                in_window, before_grant));
    log_events = 1'b0;
  endtask

  // PR-2: the notice of X from L1 c commits, then c takes X again by snarfing L1 d's
  // ReadShared of X. d then drops X, and the L2 must still back-invalidate c.
  task automatic test_presence_snarf();
    int unsigned reached;
    int unsigned wire_checked;
    longint closest;
    if (!build_l2) $fatal(1, "test presence_snarf needs the L2 build");
    wire_checked = 0;
    steady_memory();
    log_events = 1'b1;
    reached = 0;
    closest = -1;
    for (int round = 0; round < 32; round++) begin
      int unsigned core;
      int unsigned other;
      int unsigned gap_core;
      int unsigned gap_other;
      longint unsigned slice;
      longint unsigned line_x;
      longint unsigned line_y;
      longint unsigned lines[$];
      longint notice_at;
      longint snarf_at;
      longint dropped_at;
      longint started;
      string what;
      core = round % NumCores;
      other = other_core(core);
      gap_core = 5 + 2 * (round / 8);
      gap_other = 6 + round % 8;
      what = $sformatf("snarf round %0d", round);
      presence_round_start();
      slice = presence_slice();
      line_x = presence_line(core, slice, 1'b1);
      line_y = presence_filler(line_x % Sets);
      lines = '{line_x};
      for (int way = 1; way < Ways; way++) lines.push_back(presence_filler(line_x % Sets));
      load_in_order(core, lines);

      // Y takes the way of X, then c and d load X close behind it. c's second load of X comes
      // in Y's window (it replays until Y commits) or just after Y's commit, so it never clears
      // the notice. d's load is swept so that its ReadShared of X is broadcast while c's new
      // MSHR for X waits for its grant, which is the only time c can snarf it.
      started = cycle;
      push_load(core, 0, line_y);
      push_load(core, 1, line_x, 1, gap_core);
      push_load(other, 0, line_x, 2, gap_other);
      wait_idle("notice and snarf");

      // The case: the notice commits, then d's ReadShared of X commits with c snarfing it
      notice_at = notice_commit(line_x, core, 0, -1);
      snarf_at = -1;
      foreach (event_log[index]) begin
        log_rec_t record;
        record = event_log[index];
        if ((record.kind == LogCommit) && (record.line == line_x) && !record.commit.killed &&
            (record.commit.src == AgentW'(other)) && (record.commit.cmd == CMD_READ_SHARED) &&
            record.commit.snarf[core] && (record.cycle > notice_at) && (notice_at >= 0)) begin
          snarf_at = record.cycle;
        end
      end
      if ((snarf_at >= 0) && (own_commits_after(line_x, core, notice_at) == 0)) begin
        reached++;
        if ((closest < 0) || (snarf_at - notice_at < closest)) closest = snarf_at - notice_at;
      end else begin
        longint other_at;
        other_at = find_event(LogCommit, line_x, other, CMD_READ_SHARED, 0, started);
        if ((other_at >= 0) &&
            snarfed_after(line_x, core, other_at, commit_tid(line_x, other_at), started)) begin
          wire_checked++;
          expect_true(commit_snarf(line_x, other_at, core), $sformatf(
                      "%s: L1 %0d snarfed L1 %0d's ReadShared of X at %0d, but the commit's snarf bit is clear",
                      what, core, other, other_at));
        end
        $display("%s", $sformatf({"[%0d] %s: case not reached, notice at %0d, snarf commit at ",
                                  "%0d, ReadShared of L1 %0d at %0d, L1 %0d %s, Y committed at %0d"},
                                 cycle, what, notice_at, snarf_at, other, other_at, core,
                                 snarfed_after(line_x, core, other_at,
                                               commit_tid(line_x, other_at), started) ?
                                 "snarfed it" : "did not snarf it",
                                 find_event(LogCommit, line_y, core, CMD_READ_SHARED, 0, -1)));
        dump_log(what);
        continue;
      end
      $display("[%0d] %s: notice of X 0x%0x at %0d, L1 %0d snarfed L1 %0d's ReadShared at %0d",
               cycle, what, line_x, notice_at, core, other, snarf_at);

      // d drops X clean, and c must still be back-invalidated
      lines.delete();
      for (int way = 0; way < 2 * Ways; way++) lines.push_back(presence_filler(line_x % Sets));
      dropped_at = -1;
      foreach (lines[index]) begin
        push_load(other, 0, lines[index], 0, 0, 1'b1);
        wait_idle("push X out of L1 d");
        dropped_at = notice_commit(line_x, other, 0, snarf_at);
        if ((dropped_at >= 0) || (index + 1 >= Ways + 2)) break;
      end
      expect_true(dropped_at >= 0, $sformatf(
                  "%s: L1 %0d dropped X 0x%0x with no notice on the bus", what, other, line_x));
      expect_l1_hit(core, line_x, what);
      expect_back_invalidate(slice, line_x, core, other, what);
      dump_log(what);
    end
    $display("%s", $sformatf({"presence: PR-2 reached in %0d of 32 rounds, closest snarf %0d ",
                              "cycles after the notice, snarf wire checked in %0d rounds not reached"},
                             reached, closest, wire_checked));
    expect_true(reached > 0, "PR-2: no snarf of X by L1 c committed after its notice of X");
    log_events = 1'b0;
  endtask

  // PR-3: a ReadShared of L1 c misses in a slice whose every way L1 e holds, so the fill of M
  // and the BackInvalidate of the victim overlap. M must keep c in its presence.
  task automatic test_presence_fill();
    int unsigned reached;
    if (!build_l2) $fatal(1, "test presence_fill needs the L2 build");
    steady_memory();
    log_events = 1'b1;
    reached = 0;
    for (int round = 0; round < 4; round++) begin
      int unsigned core;
      int unsigned other;
      longint unsigned slice;
      longint unsigned line_m;
      longint unsigned held[$];
      longint miss_at;
      longint filled_at;
      log_rec_t back;
      string what;
      core = round % NumCores;
      other = other_core(core);
      what = $sformatf("fill round %0d", round);
      presence_round_start();
      slice = presence_slice();
      for (int way = 0; way < L2Ways; way++) held.push_back(presence_line(other, slice));
      foreach (held[index]) begin
        push_load(other, index % ThreadsPerCore, held[index]);
      end
      wait_idle("fill the slice");

      // M misses; its victim's BackInvalidate must commit between M's commit and its fill
      line_m = presence_line(core, slice);
      push_load(core, 0, line_m, 0, 0, 1'b1);
      wait_idle("miss of M");
      miss_at = find_event(LogCommit, line_m, core, CMD_READ_SHARED, 0, -1);
      filled_at = (miss_at >= 0) ? last_beat(commit_tid(line_m, miss_at), miss_at) : -1;
      back = back_inval_after(miss_at);
      if ((miss_at >= 0) && (back.cycle > miss_at) && (back.cycle < filled_at) &&
          (back.line inside {held})) begin
        reached++;
      end
      $display("[%0d] %s: M 0x%0x committed at %0d, victim 0x%0x back-invalidated at %0d, last beat at %0d",
               cycle, what, line_m, miss_at, back.line, back.cycle, filled_at);
      expect_true((back.cycle > miss_at) && (back.cycle < filled_at), $sformatf(
                  "%s: no BackInvalidate of a held victim between the commit of M and its fill",
                  what));
      expect_l1_hit(core, line_m, what);
      expect_back_invalidate(slice, line_m, core, other, what);
      dump_log(what);
    end
    $display("presence: PR-3 reached in %0d of 4 rounds", reached);
    log_events = 1'b0;
  endtask

  // PR-4: L1 e's ReadShared of V hits while L1 c's ReadShared of M misses in the same set one to
  // three broadcasts later. V has no presence, so it would be the victim if the hit were not
  // seen, and e must keep an L2 copy of V.
  task automatic test_presence_pipeline();
    int unsigned reached;
    int unsigned notices;
    if (!build_l2) $fatal(1, "test presence_pipeline needs the L2 build");
    steady_memory();
    log_events = 1'b1;
    reached = 0;
    notices = 0;
    for (int round = 0; round < 16; round++) begin
      int unsigned core;
      int unsigned other;
      int unsigned gap;
      longint unsigned slice;
      longint unsigned line_v;
      longint unsigned line_m;
      longint unsigned held[$];
      longint unsigned fillers[$];
      longint hit_at;
      longint miss_at;
      longint filled_at;
      int reads_before;
      log_rec_t back;
      string what;
      core = round % NumCores;
      other = other_core(core);
      gap = round / 2 % 8;
      what = $sformatf("pipeline round %0d", round);
      presence_round_start();
      slice = presence_slice();

      // V is read by c and dropped clean, so it stays in the L2 with no presence
      line_v = presence_line(core, slice, 1'b1);
      load_in_order(core, '{line_v});
      for (int way = 0; way < Ways; way++) fillers.push_back(presence_filler(line_v % Sets));
      load_in_order(core, fillers);
      if (notice_commit(line_v, core, 0, -1) >= 0) notices++;

      // Every other way holds a line of c
      for (int way = 1; way < L2Ways; way++) held.push_back(presence_line(core, slice));
      foreach (held[index]) begin
        push_load(core, index % ThreadsPerCore, held[index]);
      end
      wait_idle("fill the slice");

      // e hits V, and c misses M behind it in the same set
      reads_before = reads_of(line_v);
      line_m = presence_line(core, slice);
      event_log.delete();
      push_load(other, 0, line_v, 2);
      push_load(core, 1, line_m, 3, gap);
      wait_idle("hit and miss in one set");
      hit_at = find_event(LogCommit, line_v, other, CMD_READ_SHARED, 0, -1);
      miss_at = find_event(LogCommit, line_m, core, CMD_READ_SHARED, 0, -1);
      filled_at = (miss_at >= 0) ? last_beat(commit_tid(line_m, miss_at), miss_at) : -1;
      back = back_inval_after(miss_at);
      $display("[%0d] %s: V 0x%0x hit at %0d, M 0x%0x missed at %0d, BackInvalidate of 0x%0x at %0d",
               cycle, what, line_v, hit_at, line_m, miss_at, back.line, back.cycle);
      if ((hit_at < 0) || (miss_at - hit_at < 1) || (miss_at - hit_at > 3) ||
          (reads_of(line_v) != reads_before)) begin
        continue;
      end
      reached++;

      // The miss must take a held way and back-invalidate it, never V
      expect_true((back.cycle > miss_at) && (back.cycle < filled_at) && (back.line inside {held}),
                  $sformatf("%s: the miss of M behind the hit of V back-invalidated no held line",
                            what));
      expect_l1_hit(other, line_v, what);
      expect_back_invalidate(slice, line_v, other, core, what);
      dump_log(what);
    end
    $display("presence: PR-4 reached in %0d of 16 rounds, %0d with the notice of V seen",
             reached, notices);
    expect_true(notices == 16, $sformatf(
                "PR-4: only %0d of 16 rounds left V without presence by a clean-eviction notice",
                notices));
    expect_true(reached > 0, "PR-4: no miss came one to three broadcasts behind a hit in its set");
    log_events = 1'b0;
  endtask

  // A cbo.inval completes on a line that a waiting miss of its own L1 carries as its
  // clean-eviction notice. Core 0's miss on M evicts V clean and is killed while core 1's
  // cbo.flush of M waits 400 cycles for its write response, and core 0 invalidates V meanwhile.
  task automatic test_cbo_notice();
    localparam int unsigned Set = 9;
    localparam longint unsigned NoticeBase = PrivateBase + 64'h0380_0000;
    longint unsigned line_m;
    longint unsigned line_v;
    longint unsigned others[Ways];
    logic [63:0] value;
    int unsigned installs_before;
    longint flush_at;
    longint miss_at;
    longint first_kill;
    longint done_at;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    line_m = set_line(NoticeBase, Set, 0);
    foreach (others[way]) others[way] = set_line(NoticeBase, Set, way + 1);

    // Dirty M in core 1
    value = stim_dword(StreamTest);
    push_op(1, 0, OP_STORE, line_m, 2, value);
    push_script(1, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("store to M");

    // Fill M's set in L1 0 with four clean lines
    foreach (others[way]) push_op(0, 0, OP_LOAD, others[way], 0);
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("fill the set");

    // Flush M with every write response held back, then miss on M and invalidate the set
    event_log.delete();
    installs_before = cbo_notice_installs[0];
    axi_bresp_delay = 400;
    push_op(1, 0, OP_CBO_FLUSH, line_m, 0);
    wait_cycles(30);
    push_op(0, 1, OP_LOAD, line_m, 2);
    wait_cycles(4);
    foreach (others[way]) push_op(0, 2 + way % 2, OP_CBO_INVAL, others[way], 0);
    wait_idle("flush, miss and invals");
    axi_bresp_delay = 0;

    // Find the case on the bus
    flush_at = find_event(LogCommit, line_m, 1, CMD_CLEAN_INVALID, 0, -1);
    first_kill = find_event(LogCommit, line_m, 0, CMD_READ_SHARED, 1, -1);
    miss_at = find_event(LogCommit, line_m, 0, CMD_READ_SHARED, 0, -1);
    done_at = first_event(LogResponse, ThreadsPerCore, OP_CBO_FLUSH, line_m, -1);
    line_v = '1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == miss_at) &&
          (event_log[index].line == line_m) && event_log[index].commit.victim_valid) begin
        line_v = event_log[index].commit.victim_line;
      end
    end
    $display("%s", $sformatf({"[%0d] cbo notice: flush of M 0x%0x committed at %0d and answered at ",
                              "%0d, miss on M first killed at %0d and committed at %0d with ",
                              "notice 0x%0x, %0d CBO installs on a notice line"}, cycle, line_m,
                             flush_at, done_at, first_kill, miss_at, line_v,
                             cbo_notice_installs[0] - installs_before));
    dump_log("cbo notice");
    expect_true((first_kill >= 0) && (first_kill < miss_at), $sformatf(
                "cbo notice: the miss on M 0x%0x was never killed before its commit at %0d",
                line_m, miss_at));
    expect_true(line_v inside {others},
                "cbo notice: the commit of the miss on M carried no notice of a line of its set");
    expect_true(cbo_notice_installs[0] > installs_before,
                "cbo notice: no CBO of L1 0 installed a line another MSHR held as its notice");

    // Read M back from both cores
    push_op(0, 1, OP_LOAD, line_m, 2);
    push_op(1, 1, OP_LOAD, line_m, 2);
    wait_idle("load M again");
    expect_response(1, OP_LOAD, line_m, value, RSP_OKAY, "load of M by core 0");
    log_events = 1'b0;
  endtask
