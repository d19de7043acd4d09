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

  // Log queries for the merge cases
  function automatic int count_commits_cmd(longint unsigned line, int src, int cmd, int killed,
                                           longint after = -1);
    int count;
    count = 0;
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind != LogCommit) || (record.line != line) || (record.cycle <= after)) continue;
      if ((src >= 0) && (record.commit.src != AgentW'(src))) continue;
      if ((cmd >= 0) && (record.commit.cmd != bus_cmd_e'(cmd))) continue;
      if ((killed >= 0) && (record.commit.killed != killed[0])) continue;
      count++;
    end
    return count;
  endfunction

  function automatic int reads_of(longint unsigned line);
    return axi_reads_of_line.exists(line) ? axi_reads_of_line[line] : 0;
  endfunction

  // Perform events of one core on one line, in record order
  function automatic void performs_on(longint unsigned line, int unsigned core,
                                      ref log_rec_t found[$]);
    found.delete();
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogPerfRecord) && (event_log[index].line == line) &&
          (event_log[index].agent == core)) begin
        found.push_back(event_log[index]);
      end
    end
  endfunction

  // Line-buffer perform events of one core on one line
  function automatic int targets_of(longint unsigned line, int unsigned core);
    log_rec_t found[$];
    int count;
    performs_on(line, core, found);
    count = 0;
    foreach (found[index]) count += from_line_buffer_slot(found[index].slot, found[index].perf);
    return count;
  endfunction

  // The perform event of one request from the given cycle on, or a record with cycle -1
  function automatic log_rec_t perform_of(int unsigned gid, logic [ReqTagW-1:0] tag,
                                          longint unsigned line, longint from_cycle = 0);
    log_rec_t none;
    none.cycle = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogPerfRecord) && (event_log[index].gid == gid) &&
          (event_log[index].tag == tag) && (event_log[index].line == line) &&
          (event_log[index].cycle >= from_cycle)) begin
        return event_log[index];
      end
    end
    return none;
  endfunction

  // Accept and response cycles and the answer of a thread's only request to a line
  function automatic bit request_times(int unsigned gid, longint unsigned line, core_op_e op,
                                       output longint accepted_at, output longint answered_at,
                                       output logic [ReqTagW-1:0] tag, output logic [63:0] data,
                                       output rsp_status_e status);
    accepted_at = -1;
    answered_at = -1;
    tag = '0;
    data = '0;
    status = RSP_OKAY;
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.gid != gid) || (record.line != line) || (record.op != op)) continue;
      if ((record.kind == LogAccept) && (accepted_at < 0)) begin
        accepted_at = record.cycle;
        tag = record.tag;
      end
      if ((record.kind == LogResponse) && (answered_at < 0) && (record.tag == tag) &&
          (accepted_at >= 0)) begin
        answered_at = record.cycle;
        data = record.data;
        status = record.status;
      end
    end
    return (accepted_at >= 0) && (answered_at >= 0);
  endfunction

  // Whether an L1 snarfed a committed ReadShared of another agent: it asked for the line with
  // its own ReadShared, answered shared, and never had a transaction of its own committed
  function automatic bit snarfed(longint unsigned line, int unsigned core, longint commit_cycle,
                                 logic [TxnIdW-1:0] tid);
    bit asked;
    bit answered;
    asked = 1'b0;
    answered = 1'b0;
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.agent != core) || (record.line != line)) continue;
      if ((record.kind == LogRequest) && record.bus_req.valid &&
          (record.bus_req.cmd == CMD_READ_SHARED) && (record.cycle <= commit_cycle)) begin
        asked = 1'b1;
      end
      if ((record.kind == LogAnswer) && (record.tid == tid) && record.sresp.shared &&
          (record.cycle < commit_cycle) && (record.cycle >= commit_cycle - 2)) begin
        answered = 1'b1;
      end
    end
    return asked && answered && (count_commits_cmd(line, core, -1, 0) == 0);
  endfunction

  // Print the perform records of the event log when +dump_log is given
  function automatic void dump_performs(string what);
    if (!$test$plusargs("dump_log")) return;
    $display("perform records of %s:", what);
    foreach (event_log[index]) begin
      if (event_log[index].kind != LogPerfRecord) continue;
      $display("  [%0d] core %0d slot %0d %s thread %0d tag %0d line 0x%0x data 0x%016x",
               event_log[index].cycle, event_log[index].agent, event_log[index].slot,
               event_log[index].perf.kind.name(), event_log[index].perf.thread,
               event_log[index].tag, event_log[index].line, event_log[index].data);
    end
  endfunction

  // Report the merge counters of every L1 and fail on an entry with more than four targets
  task automatic report_merges();
    close_all_groups();
    $display("merge: %0d line-buffer performs, MSHRs with 1/2/3/4 targets %0d/%0d/%0d/%0d",
             line_buffer_events, merged_groups[1], merged_groups[2], merged_groups[3],
             merged_groups[4]);
    $display("merge: %0d requests turned unique before the grant, %0d snarfs", unique_turns,
             snarfs);
    expect_true(over_full == 0, $sformatf("%0d MSHRs served more than %0d targets", over_full,
                                          MshrTargets));
    if ($test$plusargs("expect_merges")) begin
      expect_true(groups_with_targets(2) > 0, "no MSHR served two or more targets");
    end
    if ($test$plusargs("expect_snarfs")) begin
      expect_true(snarfs > 0, "no L1 snarfed another cache's fill");
    end
  endtask

  // Dirty a line in core 0, evict it with four lines of its set, and send core 1 at it after
  // a delay, so core 1's request meets the copyback at a different point each round
  task automatic copyback_round(int unsigned set, int unsigned delay, bit store,
                                output bit met_copyback, output bit wb_killed_reissued);
    longint unsigned victim;
    longint wb_commit;
    longint wb_done;
    longint wb_kill;
    longint touch;
    logic [SrcTagW-1:0] wb_entry;
    victim = set_line(SetBase, set, 0);
    wb_entry = '0;
    push_script(0, 0, make_req(OP_STORE, line_addr(victim), 8'hff, stim_dword(StreamTest)));
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the victim");
    event_log.delete();
    for (int way = 1; way <= Ways; way++) begin
      push_script(0, way % ThreadsPerCore, make_req(OP_LOAD, line_addr(set_line(SetBase, set,
                                                                                way)), 8'hff,
                                                    '0));
    end
    push_script(1, 0, make_req(store ? OP_STORE : OP_LOAD, line_addr(victim, 1), 8'hff,
                               stim_dword(StreamTest)), delay);
    push_script(1, 1, make_req(OP_LOAD, line_addr(victim, 2), 8'hff, '0), delay + 3);
    wait_idle("copyback round");
    push_script(1, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("copyback fence");
    dump_log($sformatf("copyback round set %0d delay %0d", set, delay));

    // Core 1 broadcast between the WriteBack's commit and the memory side's acknowledgment
    // on the completion channel must be killed there and commit after the acknowledgment
    wb_commit = find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 0, -1);
    wb_done = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == wb_commit) &&
          (event_log[index].line == victim)) begin
        wb_entry = event_log[index].commit.src_tag;
      end
    end
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCompletion) && (event_log[index].agent == 0) &&
          (event_log[index].bus_req.src_tag == wb_entry) && (event_log[index].cycle > wb_commit) &&
          (wb_commit >= 0) && (wb_done < 0)) begin
        wb_done = event_log[index].cycle;
      end
    end
    touch = find_event(LogCommit, victim, 1, -1, -1, wb_commit);
    note($sformatf("copyback round: WriteBack committed %0d, acknowledged %0d, core 1 at %0d",
                   wb_commit, wb_done, touch));
    met_copyback = (wb_commit >= 0) && (touch > wb_commit) && ((wb_done < 0) || (touch <= wb_done));
    if (met_copyback) begin
      expect_true(find_event(LogCommit, victim, 1, -1, 0, wb_commit) > wb_done, $sformatf(
                  "core 1 committed on line 0x%0x while its WriteBack was in flight (%0d to %0d)",
                  victim, wb_commit, wb_done));
      expect_true(find_event(LogCommit, victim, 1, -1, 1, wb_commit) == touch, $sformatf(
                  "core 1 met the copyback of line 0x%0x at %0d and was not killed", victim,
                  touch));
    end

    // The WriteBack killed once and ordered later
    wb_kill = find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 1, -1);
    wb_killed_reissued = (wb_kill >= 0) &&
        (find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 0, wb_kill) > wb_kill);
    if (wb_kill >= 0) begin
      expect_true((find_event(LogCommit, victim, 0, CMD_WRITE_BACK, 0, wb_kill) > wb_kill) ||
                  (find_event(LogCommit, victim, 1, -1, 0, -1) >= 0), $sformatf(
                  "the killed WriteBack of line 0x%0x was neither ordered nor cancelled", victim));
    end
  endtask

  // The L2 acknowledges a WriteBack 8 cycles after its commit, so the L2 build sweeps every
  // delay from 0 to 31 once with a load and once with a store; steps of 2 jump over the window.
  task automatic copyback_sweep(bit want_met, bit want_kill);
    int unsigned met_rounds;
    int unsigned kill_rounds;
    int unsigned rounds;
    steady_memory();
    log_events = 1'b1;
    met_rounds = 0;
    kill_rounds = 0;
    rounds = build_l2 ? 64 : 32;
    for (int round = 0; round < rounds; round++) begin
      bit met;
      bit killed;
      int unsigned delay;
      delay = build_l2 ? round / 2 : 2 * round;
      copyback_round(8 + round, delay, round[0], met, killed);
      met_rounds += met;
      kill_rounds += killed;
      note($sformatf("round %0d delay %0d: copyback met %0d, WriteBack killed %0d", round, delay,
                     met, killed));
    end
    $display("corner: core 1 met the copyback on the bus in %0d of %0d rounds", met_rounds,
             rounds);
    $display("corner: the WriteBack was killed and reissued in %0d of %0d rounds", kill_rounds,
             rounds);
    if (want_met) expect_true(met_rounds > 0, "no round put a snoop on a copyback in flight");
    if (want_kill) begin
      expect_true(kill_rounds > 0, "no round killed and reissued a victim's WriteBack");
    end
    log_events = 1'b0;
  endtask

  // A third core's request meets the supply copy of a dirty line that core 1's ReadShared
  // took: it is broadcast between the read's commit and its last beat, killed, and committed
  // later. Core 0's threads keep the line's low bank busy so the copy-out waits.
  task automatic copy_in_flight_sweep();
    int unsigned killed_rounds;
    steady_memory();
    log_events = 1'b1;
    killed_rounds = 0;
    for (int round = 0; round < 32; round++) begin
      longint unsigned line;
      longint read_commit;
      longint last_beat;
      longint killed_at;
      logic [TxnIdW-1:0] read_tid;
      line = (SharedBase >> OffsetW) + 600 + round;
      push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, stim_dword(StreamTest)));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line in core 0");
      event_log.delete();
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
      for (int count = 0; count < 8; count++) begin
        push_script(0, 2, make_req(OP_LOAD, line_addr(line, count % 4), 8'hff, '0));
      end
      push_script(2, 1, make_req(round[0] ? OP_STORE : OP_LOAD, line_addr(line, 2), 8'hff,
                                 stim_dword(StreamTest)), round / 2);
      push_script(2, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("read and a third request");
      read_commit = find_event(LogCommit, line, 1, CMD_READ_SHARED, 0, -1);
      if (read_commit < 0) continue;
      read_tid = '0;
      last_beat = -1;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == read_commit) &&
            (event_log[index].line == line)) begin
          read_tid = event_log[index].tid;
        end
        if ((event_log[index].kind == LogBeat) && (event_log[index].tid == read_tid) &&
            event_log[index].beat && (event_log[index].cycle > read_commit) && (last_beat < 0)) begin
          last_beat = event_log[index].cycle;
        end
      end
      killed_at = find_event(LogCommit, line, -1, -1, 1, read_commit);
      note($sformatf("copy round %0d: read commit %0d, last beat %0d, first kill after it %0d",
                     round, read_commit, last_beat, killed_at));
      if ((killed_at > read_commit) && (last_beat >= 0) && (killed_at <= last_beat + SnoopWindow))
      begin
        int killed_src;
        killed_src = -1;
        foreach (event_log[index]) begin
          if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == killed_at) &&
              (event_log[index].line == line)) begin
            killed_src = event_log[index].commit.src;
          end
        end
        killed_rounds++;
        expect_true(find_event(LogCommit, line, killed_src, -1, 0, killed_at) > killed_at,
                    $sformatf("the request of core %0d killed at %0d on line 0x%0x never committed",
                              killed_src, killed_at, line));
      end
    end
    $display("corner: a request met the supply copy and was killed in %0d of 32 rounds",
             killed_rounds);
    expect_true(killed_rounds > 0, "no request was killed by a supply copy in flight");
    log_events = 1'b0;
  endtask

  // The supply-copy rounds need a third core, so only the eight-core bench runs them
  task automatic test_copyback_snoop();
    copyback_sweep(1'b1, 1'b0);
    if (num_cores > 2) copy_in_flight_sweep();
    else $display("corner: the supply-copy rounds need a third core and run at eight cores");
  endtask

  task automatic test_victim_kill();
    copyback_sweep(1'b0, 1'b1);
  endtask

  // A load from thread 1 merges into thread 0's write miss on the same line. A round counts
  // only when both perform from the line buffer of the MSHR whose ReadUnique committed, the
  // store first, and that ReadUnique is the line's only transaction.
  task automatic test_load_merge();
    int unsigned merged_rounds;
    int unsigned load_first_rounds;
    steady_memory();
    log_events = 1'b1;
    merged_rounds = 0;
    load_first_rounds = 0;
    for (int round = 0; round < 24; round++) begin
      longint unsigned line;
      longint unsigned reads_before;
      longint commit_at;
      int mshr;
      int load_word;
      logic [63:0] store_data;
      logic [63:0] load_data;
      logic [ReqTagW-1:0] load_tag;
      logic [ReqTagW-1:0] store_tag;
      longint accepted_at;
      longint answered_at;
      rsp_status_e status;
      log_rec_t store_perf;
      log_rec_t load_perf;
      line = (SharedBase >> OffsetW) + 256 + round;
      load_word = 2 + round % 2;
      store_data = stim_dword(StreamTest);
      reads_before = reads_of(line);
      event_log.delete();
      push_script(0, 0, make_req(OP_STORE, line_addr(line, 2), 8'hff, store_data));
      push_script(0, 1, make_req(OP_LOAD, line_addr(line, load_word), 8'hff, '0), round);
      wait_idle("write miss and load");
      dump_log($sformatf("load merge round %0d", round));
      void'(request_times(0, line, OP_STORE, accepted_at, answered_at, store_tag, load_data,
                          status));
      if (!request_times(1, line, OP_LOAD, accepted_at, answered_at, load_tag, load_data, status))
      begin
        expect_true(1'b0, $sformatf("round %0d: the load got no response", round));
        continue;
      end
      commit_at = find_event(LogCommit, line, 0, CMD_READ_UNIQUE, 0, -1);
      mshr = -1;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at) &&
            (event_log[index].line == line)) begin
          mshr = event_log[index].commit.src_tag;
        end
      end
      store_perf = perform_of(0, store_tag, line);
      load_perf = perform_of(1, load_tag, line);
      note($sformatf("round %0d: ReadUnique at %0d MSHR %0d, store perform %0d, load perform %0d",
                     round, commit_at, mshr, store_perf.cycle, load_perf.cycle));
      if ((commit_at < 0) || (store_perf.cycle < 0) || (load_perf.cycle < 0)) continue;
      if (!from_line_buffer(load_perf) || !from_line_buffer(store_perf)) continue;
      if ((load_perf.cycle < store_perf.cycle) ||
          ((load_perf.cycle == store_perf.cycle) && (load_perf.slot < store_perf.slot))) begin
        load_first_rounds++;
        continue;
      end

      // The merge happened: one ReadUnique, one AXI read, the store's bytes over the fill
      merged_rounds++;
      expect_true(count_commits_cmd(line, -1, -1, 0) == 1, $sformatf(
                  "round %0d: %0d transactions committed on a line with one merged miss", round,
                  count_commits_cmd(line, -1, -1, 0)));
      expect_true(reads_of(line) == reads_before + 1, $sformatf(
                  "round %0d: %0d AXI reads for one merged miss", round,
                  reads_of(line) - reads_before));
      expect_true((status == RSP_OKAY) && (load_data == ((load_word == 2) ? store_data :
                  memory_word(line * WordsPerLine + load_word))), $sformatf(
                  "round %0d: the merged load of word %0d answered 0x%016x", round, load_word,
                  load_data));
    end
    $display("corner: the load was a target behind the other thread's write miss in %0d of 24 rounds",
             merged_rounds);
    $display("corner: the load was the first target in %0d rounds", load_first_rounds);
    expect_true(merged_rounds > 0, "no load merged into the other thread's write miss");
    log_events = 1'b0;
  endtask

  // Fill errors: four loads of at least three threads merge on a failing line, and loads of
  // another L1 snarf the fill or follow it. Every failing read is logged once and answers each
  // of its targets ERROR; nothing is installed.
  task automatic test_fill_error(longint unsigned base);
    int unsigned snarf_rounds;
    int unsigned merged_rounds;
    int unsigned both_rounds;
    longint unsigned line;
    steady_memory();
    log_events = 1'b1;
    snarf_rounds = 0;
    merged_rounds = 0;
    both_rounds = 0;
    for (int round = 0; round < 8; round++) begin
      longint unsigned reads_before;
      longint commit_at;
      logic [TxnIdW-1:0] tid;
      int requester;
      int errors_seen;
      int reads;
      int threads[4];
      bit merged;
      bit snarf;
      line = (base >> OffsetW) + 16 * round;

      // Put the line in L2 bank 0, whose first MSHR reads with AXI ID 0, so that the logged
      // address of the first read slot is checked too
      if (build_l2) line ^= l2_slice_of(line) & 3;
      clear_error_log();
      event_log.delete();
      reads_before = reads_of(line);

      // Four targets in core 0, threads 0 to 3 or 0, 1, 2 and 0 again; core 1 a little later
      threads = round[0] ? '{0, 1, 2, 0} : '{0, 1, 2, 3};
      foreach (threads[index]) begin
        push_script(0, threads[index], make_req(OP_LOAD, line_addr(line, index), 8'hff, '0));
      end
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 5), 8'hff, '0), 1 + round % 4);
      push_script(1, 1, make_req(OP_LOAD, line_addr(line, 6), 8'hff, '0), 2 + round % 4);
      wait_idle("merged loads on a failing line");
      dump_log($sformatf("fill error round %0d", round));

      // Every load answered ERROR, one AXI read per committed read, none more
      commit_at = find_event(LogCommit, line, -1, -1, 0, -1);
      requester = -1;
      tid = '0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at) &&
            (event_log[index].line == line)) begin
          requester = event_log[index].commit.src;
          tid = event_log[index].tid;
        end
      end
      errors_seen = 0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogResponse) && (event_log[index].line == line) &&
            (event_log[index].op == OP_LOAD) && (event_log[index].status == RSP_ERROR)) begin
          errors_seen++;
        end
      end
      reads = reads_of(line) - reads_before;
      expect_true(errors_seen == 6, $sformatf("round %0d: %0d of 6 loads answered ERROR", round,
                                              errors_seen));
      expect_true(reads == count_commits_cmd(line, -1, -1, 0), $sformatf(
                  "round %0d: %0d AXI reads of line 0x%0x for %0d committed transactions",
                  round, reads, line, count_commits_cmd(line, -1, -1, 0)));
      expect_true(count_commits_cmd(line, 0, -1, 0) <= 1, $sformatf(
                  "round %0d: core 0's four loads took %0d transactions", round,
                  count_commits_cmd(line, 0, -1, 0)));
      merged = (requester == 0) && (count_commits_cmd(line, 0, -1, 0) == 1);
      snarf = (requester >= 0) && snarfed(line, 1 - requester, commit_at, tid);
      if (snarf) begin
        expect_true(reads == 1, $sformatf(
                    "round %0d: a snarfed failing fill of line 0x%0x took %0d AXI reads", round,
                    line, reads));
      end
      merged_rounds += merged;
      snarf_rounds += snarf;
      both_rounds += merged && snarf;
      note($sformatf("fill error round %0d: requester %0d, %0d reads, merged %0d, snarf %0d",
                     round, requester, reads, merged, snarf));

      // Each failing read is logged once, the first with its address
      wait_cycles(4);
      read_expect(RegErrCount, 32'(reads));
      read_expect(RegErrFirstAddrLo, 32'(line_addr(line)), 32'hffff_ffc0);

      // No cache installed the line, so each core's next load reads it again
      event_log.delete();
      reads_before = reads_of(line);
      push_script(1, 2, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
      wait_idle("core 1 loads the failing line again");
      push_script(0, 3, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
      wait_idle("core 0 loads the failing line again");
      expect_true(reads_of(line) == reads_before + 2, $sformatf(
                  "round %0d: failing line 0x%0x read %0d times by two later loads", round, line,
                  reads_of(line) - reads_before));
      expect_true((count_commits_cmd(line, 0, -1, 0) == 1) &&
                  (count_commits_cmd(line, 1, -1, 0) == 1),
                  $sformatf("round %0d: a core did not fetch failing line 0x%0x again", round,
                            line));

      // A store to the line is dropped, and the next fence reports it
      push_script(0, round % ThreadsPerCore, make_req(
                  OP_STORE, line_addr(line, 4), 8'hff, 64'h0123_4567_89ab_cdef));
      push_script(0, round % ThreadsPerCore, make_fence(4'b0011, 4'b0011));
      push_script(0, round % ThreadsPerCore, make_fence(4'b0011, 4'b0011));
      wait_idle("dropped store");
    end
    $display("corner: four loads merged on one failing fill of core 0 in %0d of 8 rounds",
             merged_rounds);
    $display("corner: the other L1 snarfed the failing fill in %0d of 8 rounds, %0d of them with four merged targets",
             snarf_rounds, both_rounds);
    expect_true(both_rounds > 0, "no round had four merged targets and a snarfer on one failing fill");

    // With the error gone the line fills normally
    axi_regions_on = 1'b0;
    push_script(0, 0, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
    wait_idle("load after the error cleared");
    axi_regions_on = 1'b1;
    log_events = 1'b0;
  endtask

  // A load to a line waiting for its Upgrade, or to a line being copied out for a supply,
  // hits in three cycles. A round counts when the load's S1 cycle falls where the line must be
  // in transition: from the Upgrade request to its commit, or from two cycles after a
  // supplying commit to three cycles before its first beat.
  task automatic transit_round(longint unsigned line, bit owned, int unsigned delay,
                               output bit in_transition, output longint latency);
    longint accepted_at;
    longint answered_at;
    longint from_cycle;
    longint to_cycle;
    logic [ReqTagW-1:0] tag;
    logic [63:0] data;
    rsp_status_e status;

    // Both cores share the line, core 0 as its owner when asked
    if (owned) begin
      push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, stim_dword(StreamTest)));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("core 0 writes the line");
    end else begin
      push_script(0, 0, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
      wait_idle("core 0 reads the line");
    end
    push_script(1, 0, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
    wait_idle("core 1 reads the line");
    wait_cycles(20);
    event_log.delete();

    // Store in thread 0 of core 0, load in thread 1 after a delay
    push_script(0, 0, make_req(OP_STORE, line_addr(line, 2), 8'hff, stim_dword(StreamTest)));
    push_script(0, 1, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0), delay, 1'b1);
    wait_idle("store and load");
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("fence");
    dump_log($sformatf("transit round line 0x%0x delay %0d", line, delay));
    in_transition = 1'b0;
    latency = -1;
    if (!request_times(1, line, OP_LOAD, accepted_at, answered_at, tag, data, status)) return;
    latency = answered_at - accepted_at;
    from_cycle = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogRequest) && (event_log[index].agent == 0) &&
          event_log[index].bus_req.valid && (event_log[index].bus_req.cmd == CMD_UPGRADE) &&
          (event_log[index].line == line) && (from_cycle < 0)) begin
        from_cycle = event_log[index].cycle;
      end
    end
    to_cycle = find_event(LogCommit, line, 0, CMD_UPGRADE, 0, -1);
    in_transition = (from_cycle >= 0) && (to_cycle >= 0) && (accepted_at + 1 >= from_cycle) &&
        (accepted_at + 1 < to_cycle);
    note($sformatf("upgrade round: load accepted %0d, Upgrade requested %0d, committed %0d",
                   accepted_at, from_cycle, to_cycle));
  endtask

  task automatic copy_transit_round(longint unsigned line, int unsigned delay,
                                    output bit in_transition, output longint latency);
    longint accepted_at;
    longint answered_at;
    longint commit_at;
    longint first_beat;
    logic [TxnIdW-1:0] tid;
    logic [ReqTagW-1:0] tag;
    logic [63:0] data;
    rsp_status_e status;
    push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, stim_dword(StreamTest)));
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("core 0 writes the line");
    wait_cycles(20);
    event_log.delete();

    // Thread 2 keeps the low bank of the line busy with a few hits, so the copy-out waits,
    // but not long enough for a starvation bubble. The measured load reads the high bank.
    push_script(1, 0, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
    for (int count = 0; count < 6; count++) begin
      push_script(0, 2, make_req(OP_LOAD, line_addr(line, count % 4), 8'hff, '0), 8);
    end
    push_script(0, 1, make_req(OP_LOAD, line_addr(line, 5), 8'hff, '0), delay, 1'b1);
    wait_idle("supply and load");
    dump_log($sformatf("copy transit round line 0x%0x delay %0d", line, delay));
    in_transition = 1'b0;
    latency = -1;
    if (!request_times(1, line, OP_LOAD, accepted_at, answered_at, tag, data, status)) return;
    latency = answered_at - accepted_at;
    commit_at = find_event(LogCommit, line, 1, CMD_READ_SHARED, 0, -1);
    tid = '0;
    first_beat = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at)) begin
        tid = event_log[index].tid;
      end
      if ((event_log[index].kind == LogBeat) && (event_log[index].tid == tid) &&
          (event_log[index].cycle > commit_at) && (commit_at >= 0) && (first_beat < 0)) begin
        first_beat = event_log[index].cycle;
      end
    end
    in_transition = (commit_at >= 0) && (first_beat >= 0) &&
        (accepted_at + 1 >= commit_at + 2) && (accepted_at + 1 <= first_beat - 3);
    note($sformatf("copy round: load accepted %0d, supplying commit %0d, first beat %0d",
                   accepted_at, commit_at, first_beat));
  endtask

  task automatic test_transit_hit();
    int unsigned upgrade_rounds;
    int unsigned owned_rounds;
    int unsigned copy_rounds;
    steady_memory();
    log_events = 1'b1;
    upgrade_rounds = 0;
    owned_rounds = 0;
    copy_rounds = 0;
    for (int round = 0; round < 60; round++) begin
      bit in_transition;
      longint latency;
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1400 + round;
      case (round % 3)
        0, 1: transit_round(line, round % 3 == 1, round / 3, in_transition, latency);
        default: copy_transit_round(line, round / 3, in_transition, latency);
      endcase
      note($sformatf("transit round %0d: latency %0d, in transition %0d", round, latency,
                     in_transition));
      if (in_transition) begin
        expect_true(latency == 3, $sformatf(
                    "round %0d: a load of an idle thread to line 0x%0x in transition took %0d cycles, not 3",
                    round, line, latency));
        case (round % 3)
          0: upgrade_rounds++;
          1: owned_rounds++;
          default: copy_rounds++;
        endcase
      end
    end
    $display("corner: loads met a pending Upgrade from S in %0d, from O in %0d, a supply copy in %0d rounds",
             upgrade_rounds, owned_rounds, copy_rounds);
    expect_true(upgrade_rounds > 0, "no load met a line waiting for its Upgrade from S");
    expect_true(owned_rounds > 0, "no load met a line waiting for its Upgrade from O");
    expect_true(copy_rounds > 0, "no load met a line whose supply copy was in flight");
    log_events = 1'b0;
  endtask

  // MSHR index of the first committed transaction of a core on a line, or -1
  function automatic int committed_mshr(longint unsigned line, int unsigned core, int cmd,
                                        output longint commit_at);
    commit_at = find_event(LogCommit, line, core, cmd, 0, -1);
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at) &&
          (event_log[index].line == line)) begin
        return event_log[index].commit.src_tag;
      end
    end
    return -1;
  endfunction

  function automatic bit from_line_buffer(log_rec_t record);
    return (record.cycle >= 0) && from_line_buffer_slot(record.slot, record.perf);
  endfunction

  function automatic log_rec_t perform_of_request(int unsigned gid, longint unsigned line,
                                                  core_op_e op, int unsigned nth = 0);
    log_rec_t none;
    int seen;
    none.cycle = -1;
    seen = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogAccept) && (event_log[index].gid == gid) &&
          (event_log[index].line == line) && (event_log[index].op == op)) begin
        if (seen == nth) return perform_of(gid, event_log[index].tag, line);
        seen++;
      end
    end
    return none;
  endfunction

  // Four loads fill an entry; a fifth of the same line is no target and waits for the install
  task automatic test_merge_full();
    int unsigned full_rounds;
    steady_memory();
    log_events = 1'b1;
    full_rounds = 0;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      longint unsigned reads_before;
      longint commit_at;
      int mshr;
      log_rec_t fifth;
      line = (SharedBase >> OffsetW) + 1700 + round;
      reads_before = reads_of(line);
      event_log.delete();
      for (int thread = 0; thread < ThreadsPerCore; thread++) begin
        push_script(0, thread, make_req(OP_LOAD, line_addr(line, thread), 8'hff, '0));
      end
      push_script(0, round % ThreadsPerCore, make_req(OP_LOAD, line_addr(line, 4), 8'hff, '0),
                  round);
      wait_idle("five loads to one missing line");
      dump_log($sformatf("full entry round %0d", round));
      mshr = committed_mshr(line, 0, CMD_READ_SHARED, commit_at);
      fifth = perform_of_request(round % ThreadsPerCore, line, OP_LOAD, 1);
      expect_true((count_commits_cmd(line, -1, -1, 0) == 1) && (reads_of(line) == reads_before + 1),
                  $sformatf("round %0d: five loads to line 0x%0x took %0d transactions", round,
                            line, count_commits_cmd(line, -1, -1, 0)));
      expect_true(targets_of(line, 0) <= MshrTargets, $sformatf(
                  "round %0d: MSHR %0d served %0d targets", round, mshr,
                  targets_of(line, 0)));
      if ((targets_of(line, 0) == MshrTargets) && (fifth.cycle >= 0) &&
          !from_line_buffer(fifth)) begin
        full_rounds++;
      end
    end
    $display("corner: four targets filled the entry and a fifth load waited in %0d of 8 rounds",
             full_rounds);
    expect_true(full_rounds > 0, "no round filled an MSHR with four targets");
    log_events = 1'b0;
  endtask

  // Stores merge into a ReadUnique, and into a ReadShared before its grant, which turns unique
  task automatic test_merge_stores();
    int unsigned unique_rounds;
    int unsigned turned_rounds;
    steady_memory();
    log_events = 1'b1;
    unique_rounds = 0;
    turned_rounds = 0;
    for (int round = 0; round < 24; round++) begin
      longint unsigned line;
      longint commit_at;
      int mshr;
      bit turned;
      bit shared_seen;
      log_rec_t second;
      line = (SharedBase >> OffsetW) + 1800 + round;
      event_log.delete();
      push_script(0, 0, make_req(round[0] ? OP_LOAD : OP_STORE, line_addr(line), 8'hff,
                                 stim_dword(StreamTest)));
      push_script(0, 1, make_req(OP_STORE, line_addr(line, 1), 8'hff, stim_dword(StreamTest)),
                  round / 2);
      push_script(0, 2, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0), round / 2 + 3);
      wait_idle("two requests to one missing line");
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("fence");
      dump_log($sformatf("store merge round %0d", round));
      dump_performs($sformatf("store merge round %0d", round));
      mshr = committed_mshr(line, 0, CMD_READ_UNIQUE, commit_at);
      second = perform_of_request(1, line, OP_STORE);
      expect_true((count_commits_cmd(line, -1, -1, 0) == 1) ||
                  ((count_commits_cmd(line, 0, CMD_READ_SHARED, 0) == 1) &&
                   (count_commits_cmd(line, 0, CMD_UPGRADE, 0) == 1)), $sformatf(
                  "round %0d: %0d transactions on line 0x%0x for one merged miss", round,
                  count_commits_cmd(line, -1, -1, 0), line));
      if (!from_line_buffer(second) || (mshr < 0)) continue;
      if (!round[0]) begin
        unique_rounds++;
        continue;
      end

      // The ReadShared request of the same MSHR turned into a ReadUnique before its grant
      // The MSHR asked for the line with a ReadShared and then, under the same source tag,
      // with a ReadUnique; any grant of the ReadShared was killed
      turned = 1'b0;
      shared_seen = 1'b0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind != LogRequest) || (event_log[index].agent != 0) ||
            !event_log[index].bus_req.valid || (event_log[index].line != line) ||
            (event_log[index].bus_req.src_tag != SrcTagW'(mshr))) begin
          continue;
        end
        if (event_log[index].bus_req.cmd == CMD_READ_SHARED) shared_seen = 1'b1;
        if (shared_seen && (event_log[index].bus_req.cmd == CMD_READ_UNIQUE)) turned = 1'b1;
      end
      turned = turned && (count_commits_cmd(line, 0, CMD_READ_SHARED, 0) == 0);
      turned_rounds += turned;
    end
    $display("corner: a store merged into a ReadUnique in %0d, into an ungranted ReadShared in %0d rounds",
             unique_rounds, turned_rounds);
    expect_true(unique_rounds > 0, "no store merged into a ReadUnique");
    expect_true(turned_rounds > 0, "no store merged into a ReadShared before its grant");
    log_events = 1'b0;
  endtask

  // A store meets a granted ReadShared on a line that core 1 shares: the MSHR installs S,
  // issues its own Upgrade and performs the store after it
  task automatic test_merge_store_granted();
    int unsigned granted_rounds;
    steady_memory();
    log_events = 1'b1;
    granted_rounds = 0;
    for (int round = 0; round < 24; round++) begin
      longint unsigned line;
      longint read_at;
      longint upgrade_at;
      longint accepted_at;
      int read_mshr;
      int upgrade_mshr;
      log_rec_t store_perf;
      line = (SharedBase >> OffsetW) + 1900 + round;
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 7), 8'hff, '0));
      wait_idle("core 1 shares the line");
      event_log.delete();
      push_script(0, 0, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
      push_script(0, 1, make_req(OP_STORE, line_addr(line, 1), 8'hff, stim_dword(StreamTest)),
                  2 + round);
      wait_idle("load miss and a later store");
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("fence");
      dump_log($sformatf("store after grant round %0d", round));
      read_mshr = committed_mshr(line, 0, CMD_READ_SHARED, read_at);
      upgrade_mshr = committed_mshr(line, 0, CMD_UPGRADE, upgrade_at);
      store_perf = perform_of_request(1, line, OP_STORE);
      accepted_at = -1;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogAccept) && (event_log[index].gid == 1) &&
            (event_log[index].op == OP_STORE)) begin
          accepted_at = event_log[index].cycle;
        end
      end
      if ((read_at < 0) || (upgrade_at < 0) || (accepted_at < read_at - SnoopWindow) ||
          (accepted_at > read_at) || !from_line_buffer(store_perf)) begin
        continue;
      end
      granted_rounds++;
      expect_true((upgrade_mshr == read_mshr) && (store_perf.cycle > upgrade_at), $sformatf(
                  {"round %0d: the store merged into MSHR %0d was performed at %0d, the ",
                   "Upgrade of MSHR %0d committed at %0d"}, round, read_mshr, store_perf.cycle,
                  upgrade_mshr, upgrade_at));
    end
    $display("corner: a store merged into a granted ReadShared and upgraded in %0d of 24 rounds",
             granted_rounds);
    expect_true(granted_rounds > 0, "no store merged into a granted ReadShared");
    log_events = 1'b0;
  endtask

  // Two loads of thread 0 and a load of thread 1 merge on one missing line, then thread 0
  // stores and loads the word again: thread 0's targets answer in its order, and its last
  // load returns its own store
  task automatic test_merge_order();
    int unsigned ordered_rounds;
    steady_memory();
    log_events = 1'b1;
    ordered_rounds = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      logic [63:0] value;
      log_rec_t first_load;
      log_rec_t second_load;
      log_rec_t other_load;
      log_rec_t last_load;
      line = (SharedBase >> OffsetW) + 2000 + round;
      value = stim_dword(StreamTest);
      event_log.delete();
      push_script(0, 0, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0));
      push_script(0, 0, make_req(OP_LOAD, line_addr(line, 4), 8'hff, '0), round % 4);
      push_script(0, 1, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0), round / 4);
      push_script(0, 0, make_req(OP_STORE, line_addr(line, 3), 8'hff, value));
      push_script(0, 0, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0));
      wait_idle("loads of two threads, then a store and a load");
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("fence");
      dump_log($sformatf("merge order round %0d", round));
      dump_performs($sformatf("merge order round %0d", round));
      first_load = perform_of_request(0, line, OP_LOAD, 0);
      second_load = perform_of_request(0, line, OP_LOAD, 1);
      last_load = perform_of_request(0, line, OP_LOAD, 2);
      other_load = perform_of_request(1, line, OP_LOAD);
      expect_true((last_load.cycle >= 0) && (last_load.data == value), $sformatf(
                  "round %0d: thread 0 reloaded 0x%016x after storing 0x%016x", round,
                  last_load.data, value));
      if (from_line_buffer(first_load) && from_line_buffer(second_load) &&
          from_line_buffer(other_load) && (count_commits_cmd(line, -1, -1, 0) == 1)) begin
        ordered_rounds++;
        expect_true((first_load.cycle < second_load.cycle) ||
                    ((first_load.cycle == second_load.cycle) &&
                     (first_load.slot < second_load.slot)), $sformatf(
                    "round %0d: thread 0's second target performed before its first", round));
      end
    end
    $display("corner: two loads of thread 0 and one of thread 1 were targets of one MSHR in %0d of 16 rounds",
             ordered_rounds);
    expect_true(ordered_rounds > 0, "no round merged two loads of one thread with another thread's");
    log_events = 1'b0;
  endtask

  // Loads of core 1 merge into an MSHR that snarfs core 0's fill and complete from its data
  task automatic test_merge_snarf();
    int unsigned snarf_rounds;
    steady_memory();
    log_events = 1'b1;
    snarf_rounds = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      longint unsigned reads_before;
      longint commit_at;
      int mshr;
      logic [TxnIdW-1:0] tid;
      line = (SharedBase >> OffsetW) + 2100 + round;
      reads_before = reads_of(line);
      event_log.delete();
      for (int thread = 0; thread < 3; thread++) begin
        push_script(0, thread, make_req(OP_LOAD, line_addr(line, thread), 8'hff, '0));
      end
      for (int thread = 0; thread < ThreadsPerCore; thread++) begin
        push_script(1, thread, make_req(OP_LOAD, line_addr(line, 4 + thread), 8'hff, '0),
                    1 + round / 2 + thread);
      end
      wait_idle("loads of two cores to one line");
      dump_log($sformatf("merge snarf round %0d", round));
      mshr = committed_mshr(line, 0, CMD_READ_SHARED, commit_at);
      tid = '0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at) &&
            (event_log[index].line == line)) begin
          tid = event_log[index].tid;
        end
      end
      if ((commit_at < 0) || !snarfed(line, 1, commit_at, tid)) continue;
      expect_true(reads_of(line) == reads_before + 1, $sformatf(
                  "round %0d: a snarfed fill of line 0x%0x took %0d AXI reads", round, line,
                  reads_of(line) - reads_before));
      if (targets_of(line, 1) >= 2) snarf_rounds++;
    end
    $display("corner: two or more targets completed from a snarfed fill in %0d of 16 rounds",
             snarf_rounds);
    expect_true(snarf_rounds > 0, "no snarfing MSHR completed two or more targets");
    log_events = 1'b0;
  endtask
