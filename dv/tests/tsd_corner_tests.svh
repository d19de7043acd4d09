// Directed corner cases, included in the test runner

  // Memory with a fixed latency, so the sweeps below step through the timing
  task automatic steady_memory();
    axi_fixed = 1'b0;
    axi_lat_min = 60;
    axi_lat_max = 60;
    axi_ready_pct = 100;
    axi_gap_pct = 0;
  endtask

  // Cycle of the first matching event in the log, or -1
  function automatic longint find_event(log_kind_e kind, longint unsigned line, int src,
                                        int cmd, int killed, longint after);
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind != kind) || (record.line != line) || (record.cycle <= after)) continue;
      if (kind == LogCommit) begin
        if ((src >= 0) && (record.commit.src != AgentW'(src))) continue;
        if ((cmd >= 0) && (record.commit.cmd != bus_cmd_e'(cmd))) continue;
        if ((killed >= 0) && (record.commit.killed != killed[0])) continue;
      end
      return record.cycle;
    end
    return -1;
  endfunction

  function automatic int count_commits(longint unsigned line, int src, int killed);
    int count;
    count = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].line == line) &&
          ((src < 0) || (event_log[index].commit.src == AgentW'(src))) &&
          ((killed < 0) || (event_log[index].commit.killed == killed[0]))) begin
        count++;
      end
    end
    return count;
  endfunction

  // Dirty a line in core 0, evict it with four lines of its set, and send core 1 at it after
  // a delay, so core 1's request meets the copyback at a different point each round
  task automatic copyback_round(int unsigned set, int unsigned delay, bit store,
                                output bit met_copyback, output bit wb_killed_reissued);
    longint unsigned victim;
    longint wb_commit;
    longint wb_done;
    longint wb_kill;
    longint touch;
    victim = set_line(SetBase, set, 0);
    push_script(0, 0, make_req(OP_STORE, line_addr(victim), 8'hff, {$urandom, $urandom}));
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the victim");
    event_log.delete();
    for (int way = 1; way <= Ways; way++) begin
      push_script(0, way % ThreadsPerCore, make_req(OP_LOAD, line_addr(set_line(SetBase, set,
                                                                                way)), 8'hff,
                                                    '0));
    end
    push_script(1, 0, make_req(store ? OP_STORE : OP_LOAD, line_addr(victim, 1), 8'hff,
                               {$urandom, $urandom}), delay);
    push_script(1, 1, make_req(OP_LOAD, line_addr(victim, 2), 8'hff, '0), delay + 3);
    wait_idle("copyback round");
    push_script(1, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("copyback fence");

    // Core 1 on the bus between the WriteBack's commit and its acknowledgment
    wb_commit = find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 0, -1);
    wb_done = find_event(LogWriteDone, victim, -1, -1, -1, wb_commit);
    touch = find_event(LogCommit, victim, 1, -1, -1, wb_commit);
    met_copyback = (wb_commit >= 0) && (touch > wb_commit) && ((wb_done < 0) || (touch <= wb_done));

    // The WriteBack killed once and ordered later
    wb_kill = find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 1, -1);
    wb_killed_reissued = (wb_kill >= 0) &&
        (find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 0, wb_kill) > wb_kill);
  endtask

  task automatic copyback_sweep(bit want_met, bit want_kill);
    int unsigned met_rounds;
    int unsigned kill_rounds;
    steady_memory();
    log_events = 1'b1;
    met_rounds = 0;
    kill_rounds = 0;
    for (int round = 0; round < 32; round++) begin
      bit met;
      bit killed;
      copyback_round(8 + round, 2 * round, round[0], met, killed);
      met_rounds += met;
      kill_rounds += killed;
      note($sformatf("round %0d delay %0d: copyback met %0d, WriteBack killed %0d", round,
                     2 * round, met, killed));
    end
    $display("corner: core 1 met the copyback on the bus in %0d of 32 rounds", met_rounds);
    $display("corner: the WriteBack was killed and reissued in %0d of 32 rounds", kill_rounds);
    if (want_met) expect_true(met_rounds > 0, "no round put a snoop on a copyback in flight");
    if (want_kill) begin
      expect_true(kill_rounds > 0, "no round killed and reissued a victim's WriteBack");
    end
    log_events = 1'b0;
  endtask

  // A third request meets the supply copy of a dirty line that a ReadShared took
  task automatic copy_in_flight_sweep();
    int unsigned killed_rounds;
    steady_memory();
    log_events = 1'b1;
    killed_rounds = 0;
    for (int round = 0; round < 32; round++) begin
      longint unsigned line;
      longint read_commit;
      line = (SharedBase >> OffsetW) + 600 + round;
      push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, {$urandom, $urandom}));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line in core 0");
      event_log.delete();
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
      push_script(round[0], 1, make_req(OP_STORE, line_addr(line, 2), 8'hff,
                                        {$urandom, $urandom}), round / 2);
      push_script(round[0], 1, make_fence(4'b0011, 4'b0011));
      wait_idle("read and a third request");
      read_commit = find_event(LogCommit, line, 1, CMD_READ_SHARED, 0, -1);
      if ((read_commit >= 0) && (find_event(LogCommit, line, -1, -1, 1, read_commit) >= 0)) begin
        killed_rounds++;
      end
    end
    $display("corner: a request met the supply copy and was killed in %0d of 32 rounds",
             killed_rounds);
    expect_true(killed_rounds > 0, "no request was killed by a supply copy in flight");
    log_events = 1'b0;
  endtask

  task automatic test_copyback_snoop();
    copyback_sweep(1'b1, 1'b0);
    copy_in_flight_sweep();
  endtask

  task automatic test_victim_kill();
    copyback_sweep(1'b0, 1'b1);
  endtask

  // A load from thread 1 merges into thread 0's write miss on the same line
  task automatic test_load_merge();
    int unsigned merged_rounds;
    steady_memory();
    log_events = 1'b1;
    merged_rounds = 0;
    for (int round = 0; round < 24; round++) begin
      longint unsigned line;
      longint store_accept;
      longint load_accept;
      longint last_beat;
      line = (SharedBase >> OffsetW) + 256 + round;
      event_log.delete();
      push_script(0, 0, make_req(OP_STORE, line_addr(line, 2), 8'hff, {$urandom, $urandom}));
      push_script(0, 1, make_req(OP_LOAD, line_addr(line, 2 + round % 2), 8'hff, '0), round);
      wait_idle("write miss and load");
      store_accept = -1;
      load_accept = -1;
      last_beat = -1;
      foreach (event_log[index]) begin
        log_rec_t record;
        record = event_log[index];
        if ((record.kind == LogAccept) && (record.op == OP_STORE)) store_accept = record.cycle;
        if ((record.kind == LogAccept) && (record.op == OP_LOAD)) load_accept = record.cycle;
        if ((record.kind == LogBeat) && (record.line == line) && record.beat) begin
          last_beat = record.cycle;
        end
      end
      if ((store_accept >= 0) && (load_accept > store_accept) && (load_accept < last_beat) &&
          (count_commits(line, 0, 0) == 1) &&
          (find_event(LogCommit, line, 0, CMD_READ_UNIQUE, 0, -1) >= 0)) begin
        merged_rounds++;
      end
    end
    $display("corner: a load met the other thread's pending write miss in %0d of 24 rounds",
             merged_rounds);
    expect_true(merged_rounds > 0, "no load arrived during another thread's write miss");
    log_events = 1'b0;
  endtask
