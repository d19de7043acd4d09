// Directed tests for cover points, included in the test runner

  int unsigned cover_line_next = 0;

  // One kind of race on a transient line
  typedef struct {
    int unsigned state;
    core_op_e    first;
    core_op_e    other;
    core_op_e    local_cbo;
    string       what;
  } race_t;

  // Take a line of its own for every round
  function automatic longint unsigned cover_line();
    cover_line_next++;
    return (SharedBase >> OffsetW) + 8192 + cover_line_next;
  endfunction

  // Commit or kill of one agent's command on a line within a span of cycles
  function automatic longint commit_within(longint unsigned line, int src, int cmd,
                                           longint after, longint ending);
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind != LogCommit) || (record.line != line) || (record.cycle <= after) ||
          (record.cycle > ending)) begin
        continue;
      end
      if ((record.commit.src == AgentW'(src)) && (record.commit.cmd == bus_cmd_e'(cmd))) begin
        return record.cycle;
      end
    end
    return -1;
  endfunction

  // Last beat of the transaction that committed at a cycle on a line, or -1
  function automatic longint last_beat_of(longint unsigned line, longint commit_at);
    logic [TxnIdW-1:0] tid;
    bit found;
    found = 1'b0;
    tid = '0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at) &&
          (event_log[index].line == line)) begin
        tid = event_log[index].tid;
        found = 1'b1;
      end
    end
    if (!found) return -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogBeat) && (event_log[index].tid == tid) &&
          event_log[index].beat && (event_log[index].cycle > commit_at)) begin
        return event_log[index].cycle;
      end
    end
    return -1;
  endfunction

  function automatic bus_cmd_e command_of(core_op_e op, bit holds_line);
    case (op)
      OP_LOAD: return CMD_READ_SHARED;
      OP_STORE: return holds_line ? CMD_UPGRADE : CMD_READ_UNIQUE;
      OP_CBO_CLEAN: return CMD_CLEAN_SHARED;
      OP_CBO_FLUSH: return CMD_CLEAN_INVALID;
      OP_CBO_INVAL: return CMD_MAKE_INVALID;
      default: return CMD_MAKE_UNIQUE;
    endcase
  endfunction

  // Every AXI error kind on a fill with one to four targets of one MSHR
  task automatic test_cover_fill_error_targets();
    int unsigned rounds_of[2][5];
    steady_memory();
    log_events = 1'b1;
    rounds_of = '{default: 0};
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      longint unsigned base;
      int unsigned targets;
      int unsigned kind;
      int errors_seen;
      kind = round % 2;
      base = kind ? DecErrBase : SlvErrBase;
      targets = 1 + (round / 2) % 4;
      line = (base >> OffsetW) + 4096 + round;
      clear_error_log();
      event_log.delete();

      // Send one load of each of the first threads to the failing line
      for (int thread = 0; thread < targets; thread++) begin
        push_script(0, thread, make_req(OP_LOAD, line_addr(line, thread), 8'hff, '0));
      end
      wait_idle("loads on a failing line");

      errors_seen = 0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogResponse) && (event_log[index].line == line) &&
            (event_log[index].status == RSP_ERROR)) begin
          errors_seen++;
        end
      end
      expect_true(errors_seen == targets, $sformatf(
                  "fill error round %0d: %0d of %0d loads answered ERROR", round, errors_seen,
                  targets));
      if ((count_commits_cmd(line, 0, int'(CMD_READ_SHARED), 0) == 1) &&
          (errors_seen == targets)) begin
        rounds_of[kind][targets]++;
      end
    end
    for (int kind = 0; kind < 2; kind++) begin
      for (int targets = 1; targets <= 4; targets++) begin
        string name;
        name = (kind != 0) ? "DECERR" : "SLVERR";
        $display("cover: %s fill with %0d targets in one MSHR in %0d of 2 rounds", name, targets,
                 rounds_of[kind][targets]);
        expect_true(rounds_of[kind][targets] > 0, $sformatf(
                    "no %s fill reached one MSHR with %0d targets", name, targets));
      end
    end
    log_events = 1'b0;
  endtask

  // A load between two stores of its thread to one word of a missing line takes the older store
  task automatic test_cover_forward_older();
    int unsigned rounds;
    steady_memory();
    log_events = 1'b1;
    rounds = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      logic [63:0] first;
      logic [63:0] second;
      longint load_accepted;
      longint load_answered;
      longint second_accepted;
      logic [ReqTagW-1:0] tag;
      logic [63:0] data;
      rsp_status_e status;
      int unsigned thread;
      line = cover_line();
      thread = round % ThreadsPerCore;
      first = stim_dword(StreamTest);
      second = stim_dword(StreamTest);
      event_log.delete();

      // Store, load and store of one word, the second store a few cycles behind the load
      push_script(0, thread, make_req(OP_STORE, line_addr(line, 3), 8'hff, first));
      push_script(0, thread, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0));
      push_script(0, thread, make_req(OP_STORE, line_addr(line, 3), 8'hff, second), round % 4);
      wait_idle("store, load, store");

      void'(request_times(thread, line, OP_LOAD, load_accepted, load_answered, tag, data, status));
      second_accepted = last_event(LogAccept, thread, OP_STORE, line);
      expect_true((status == RSP_OKAY) && (data == first), $sformatf(
                  "round %0d: the load between two stores answered 0x%016x %s, expected 0x%016x",
                  round, data, status.name(), first));
      if ((second_accepted > load_accepted) && (second_accepted < load_answered) &&
          (data == first)) begin
        rounds++;
      end
    end
    $display("cover: a younger store was buffered before the load answered in %0d of 16 rounds",
             rounds);
    expect_true(rounds > 0, "no load met a younger buffered store of its thread");
    log_events = 1'b0;
  endtask

  // Another core's command while an LR/SC window is open, and the SC close behind it
  task automatic test_cover_window_kills();
    core_op_e ops[6];
    int unsigned killed[6];
    int unsigned closed_inside;
    ops = '{OP_LOAD, OP_STORE, OP_CBO_ZERO, OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL};
    killed = '{default: 0};
    closed_inside = 0;
    steady_memory();
    atomics_built = 1'b1;
    log_events = 1'b1;
    for (int kind = 0; kind < 6; kind++) begin
      for (int round = 0; round < 12; round++) begin
        longint unsigned line;
        longint lr_accepted;
        longint sc_answered;
        longint kill_at;
        bus_cmd_e command;
        line = cover_line();
        command = command_of(ops[kind], 1'b0);

        // Make the line M in core 0 so the LR opens its window at once
        push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, stim_dword(StreamTest)));
        push_script(0, 0, make_fence(4'b0011, 4'b0011));
        wait_idle("dirty the line");
        event_log.delete();

        push_script(0, 0, make_req(OP_LR, line_addr(line, 1), 8'hff, '0));
        push_script(0, 0, make_req(OP_SC, line_addr(line, 1), 8'hff, stim_dword(StreamTest)),
                    2 + round);
        push_script(1, 0, make_req(ops[kind], line_addr(line, 2), 8'hff, stim_dword(StreamTest)),
                    round / 2);
        wait_idle("window and another core");
        push_script(1, 0, make_fence(4'b0011, 4'b0011));
        wait_idle("fence");

        lr_accepted = first_event(LogAccept, 0, OP_LR, line, -1);
        sc_answered = last_event(LogResponse, 0, OP_SC, line);
        kill_at = first_kill(0, 1, command, line, lr_accepted);
        if ((kill_at > lr_accepted) && (kill_at <= sc_answered + SnoopWindow)) begin
          killed[kind]++;
          if (kill_at > sc_answered - SnoopWindow) closed_inside++;
        end
      end
    end
    foreach (ops[kind]) begin
      $display("cover: core 0's window killed core 1's %s in %0d of 12 rounds",
               command_of(ops[kind], 1'b0).name(), killed[kind]);
      expect_true(killed[kind] > 0, $sformatf("no window killed core 1's %s",
                                              command_of(ops[kind], 1'b0).name()));
    end
    $display("cover: the SC answered within the window of a killed command in %0d rounds",
             closed_inside);
    expect_true(closed_inside > 0, "no SC closed its window while a killed command was in it");
    log_events = 1'b0;
    atomics_built = 1'b0;
  endtask

  // Put line X into one state in core 0: 0 E, 1 M, 2 O with core 1 S, 3 S in both cores
  task automatic prepare_line(longint unsigned line, int unsigned state);
    case (state)
      0: push_script(0, 3, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
      1: push_script(0, 3, make_req(OP_STORE, line_addr(line), 8'hff, stim_dword(StreamTest)));
      2: begin
        push_script(0, 3, make_req(OP_STORE, line_addr(line), 8'hff, stim_dword(StreamTest)));
        push_script(0, 3, make_fence(4'b0011, 4'b0011));
        push_script(1, 3, make_req(OP_LOAD, line_addr(line, 7), 8'hff, '0), 40);
      end
      default: begin
        push_script(0, 3, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
        push_script(1, 3, make_req(OP_LOAD, line_addr(line, 7), 8'hff, '0), 40);
      end
    endcase
    push_script(0, 3, make_fence(4'b0011, 4'b0011));
    wait_idle("prepare the line");
    push_script(1, 3, make_fence(4'b0011, 4'b0011));
    wait_idle("prepare the line");
  endtask

  // One race on a line in a transient state of core 0. Core 0's thread 0 starts the state
  // with its own request, core 1's thread 0 sends another command, and core 0's thread 1 a CBO
  // of its own, both after a delay. Core 0's thread 2 keeps the low bank busy with hits so
  // that a copy-out waits.
  task automatic cover_race(int unsigned state, core_op_e first, core_op_e other,
                            core_op_e local_cbo, int unsigned delay, output bit other_met,
                            output bit local_met, output bit other_first,
                            input int unsigned local_gap = 0, input int unsigned first_gap = 0);
    longint unsigned line;
    longint start;
    longint ending;
    longint other_at;
    longint local_at;
    longint clean_at;
    bus_cmd_e first_cmd;
    line = cover_line();
    prepare_line(line, state);
    event_log.delete();

    push_script(0, 0, make_req(first, line_addr(line, 1), 8'hff, stim_dword(StreamTest)),
                first_gap);
    for (int count = 0; count < 8; count++) begin
      push_script(0, 2, make_req(OP_LOAD, line_addr(line, count % 4), 8'hff, '0));
    end
    push_script(1, 0, make_req(other, line_addr(line, 2), 8'hff, stim_dword(StreamTest)), delay);
    push_script(0, 1, make_req(local_cbo, line_addr(line, 3), 8'hff, '0), delay + local_gap);
    wait_idle("race on a transient line");
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    push_script(1, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("race fences");

    // Find the span in which core 0 held the line in the transient state
    first_cmd = command_of(first, state >= 2);
    if ((first == OP_CBO_CLEAN) || (first == OP_CBO_FLUSH)) begin
      start = find_event(LogCommit, line, 0, first_cmd, 0, -1);
      ending = last_beat_of(line, start);
      if (ending >= 0) ending += SnoopWindow;
    end else begin
      start = first_request(0, first_cmd, line, -1);
      ending = find_event(LogCommit, line, 0, first_cmd, 0, start);
      if (ending < 0) ending = cycle;
    end
    other_at = commit_within(line, 1, command_of(other, state >= 2), start + SnoopWindow,
                             ending + SnoopWindow);
    local_at = first_event(LogAccept, 1, local_cbo, line, -1);
    other_met = (start >= 0) && (ending >= 0) && (other_at >= 0);

    // Core 1's command committed unkilled while core 0's Upgrade waited, so its snoop found
    // the line in the upgrade state. A grant takes at least four cycles to its commit.
    clean_at = find_event(LogCommit, line, 1, int'(command_of(other, state >= 2)), 0,
                          start + 3);
    other_first = (state >= 2) && (start >= 0) && (clean_at >= 0) &&
                  (clean_at < find_event(LogCommit, line, 0, first_cmd, 0, start));
    local_met = (start >= 0) && (ending >= 0) && (local_at > start - SnoopWindow) &&
                (local_at < ending);
    note($sformatf("race %s then %s and %s after %0d: span %0d to %0d, other %0d, local %0d%s",
                   first.name(), other.name(), local_cbo.name(), delay, start, ending, other_at,
                   local_at, other_first ? ", other first" : ""));
  endtask

  // Other agents' commands and this core's CBOs on lines in copy-out and upgrade states
  task automatic test_cover_transient_races();
    race_t races[$];
    steady_memory();
    atomics_built = 1'b1;
    log_events = 1'b1;
    races = '{
        '{1, OP_CBO_CLEAN, OP_CBO_CLEAN, OP_CBO_INVAL, "copy-out to O"},
        '{1, OP_CBO_CLEAN, OP_CBO_INVAL, OP_CBO_INVAL, "copy-out to O"},
        '{1, OP_CBO_CLEAN, OP_CBO_ZERO, OP_CBO_ZERO, "copy-out to O"},
        '{1, OP_CBO_FLUSH, OP_CBO_FLUSH, OP_CBO_INVAL, "copy-out to I"},
        '{1, OP_CBO_FLUSH, OP_CBO_INVAL, OP_CBO_ZERO, "copy-out to I"},
        '{1, OP_CBO_FLUSH, OP_CBO_ZERO, OP_CBO_INVAL, "copy-out to I"},
        '{3, OP_STORE, OP_CBO_ZERO, OP_CBO_ZERO, "upgrade from S"},
        '{2, OP_STORE, OP_CBO_INVAL, OP_CBO_CLEAN, "upgrade from O"},
        '{2, OP_STORE, OP_CBO_ZERO, OP_CBO_INVAL, "upgrade from O"},
        '{2, OP_STORE, OP_CBO_INVAL, OP_CBO_ZERO, "upgrade from O"},
        '{2, OP_STORE, OP_CBO_CLEAN, OP_CBO_FLUSH, "upgrade from O"},
        '{0, OP_CBO_CLEAN, OP_CBO_INVAL, OP_CBO_CLEAN, "clean of an E line"},
        '{1, OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_CLEAN, "copy-out to O"},
        '{1, OP_CBO_FLUSH, OP_CBO_CLEAN, OP_CBO_FLUSH, "copy-out to I"},
        '{3, OP_STORE, OP_CBO_CLEAN, OP_CBO_CLEAN, "upgrade from S"},
        '{3, OP_STORE, OP_CBO_FLUSH, OP_CBO_FLUSH, "upgrade from S"},
        '{3, OP_STORE, OP_CBO_INVAL, OP_CBO_INVAL, "upgrade from S"},
        '{2, OP_STORE, OP_CBO_FLUSH, OP_CBO_CLEAN, "upgrade from O"}
    };
    foreach (races[index]) begin
      int unsigned other_rounds;
      int unsigned local_rounds;
      int unsigned first_rounds;
      other_rounds = 0;
      local_rounds = 0;
      first_rounds = 0;
      for (int delay = 0; delay < 16; delay++) begin
        bit other_met;
        bit local_met;
        bit other_first;
        cover_race(races[index].state, races[index].first, races[index].other,
                   races[index].local_cbo, delay, other_met, local_met, other_first);
        other_rounds += other_met;
        local_rounds += local_met;
        first_rounds += other_first;
      end

      // Hold back core 0's store and its own CBO in a second sweep, so that core 1's clean can
      // win the grant over the Upgrade that the store starts
      if ((races[index].state >= 2) && (races[index].other == OP_CBO_CLEAN)) begin
        for (int lead = 0; lead < 8; lead++) begin
          bit other_met;
          bit local_met;
          bit other_first;
          cover_race(races[index].state, races[index].first, races[index].other,
                     races[index].local_cbo, 0, other_met, local_met, other_first, 24, lead);
          first_rounds += other_first;
        end
        $display("cover: %s: core 1's %s committed while the Upgrade waited in %0d of 24 rounds",
                 races[index].what, races[index].other.name(), first_rounds);
        expect_true(first_rounds > 0, $sformatf("core 1's %s never committed ahead of the %s",
                                                races[index].other.name(), races[index].what));
      end
      $display("cover: %s by %s: core 1's %s met it in %0d, core 0's %s in %0d of 16 rounds",
               races[index].what, races[index].first.name(), races[index].other.name(),
               other_rounds, races[index].local_cbo.name(), local_rounds);
      expect_true(other_rounds > 0, $sformatf("core 1's %s never met the %s",
                                              races[index].other.name(), races[index].what));
      expect_true(local_rounds > 0, $sformatf("core 0's %s never met the %s",
                                              races[index].local_cbo.name(), races[index].what));
    end
    log_events = 1'b0;
    atomics_built = 1'b0;
  endtask

  // A reset while core 0 snarfs core 1's ReadShared and waits for its beats
  task automatic test_cover_reset_snarf();
    int unsigned rounds;
    steady_memory();
    log_events = 1'b1;
    rounds = 0;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      longint commit_at;
      longint wait_start;
      logic [TxnIdW-1:0] tid;
      bit beat_seen;
      line = cover_line();
      event_log.delete();
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
      push_script(0, 0, make_req(OP_LOAD, line_addr(line, 2), 8'hff, '0), 1 + round % 3);

      // Wait for core 1's commit, then reset before the memory answers
      commit_at = -1;
      wait_start = cycle;
      while ((commit_at < 0) && (cycle - wait_start < 200)) begin
        @(posedge clk_i);
        commit_at = find_event(LogCommit, line, 1, CMD_READ_SHARED, 0, -1);
      end
      wait_cycles(4 + round);
      tid = '0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && (event_log[index].cycle == commit_at) &&
            (event_log[index].line == line)) begin
          tid = event_log[index].tid;
        end
      end
      beat_seen = 1'b0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogBeat) && (event_log[index].tid == tid) &&
            (event_log[index].cycle > commit_at)) begin
          beat_seen = 1'b1;
        end
      end
      if ((commit_at >= 0) && !beat_seen && snarfed(line, 0, commit_at, tid)) rounds++;
      note($sformatf("reset round %0d: core 1 committed at %0d, reset at %0d", round, commit_at,
                     cycle));
      reset_block(4);
      wait_cycles(20 + (build_l2 ? l2_sweep_cycles : 0));
      wait_idle("after the reset");
    end
    $display("cover: a reset fell while core 0 snarfed in %0d of 8 rounds", rounds);
    expect_true(rounds > 0, "no reset fell while an MSHR snarfed");
    log_events = 1'b0;
  endtask

  // A load that could take the acceptance-cycle bypass but for an older request of its thread
  // to its line: behind an AMO, or behind a load miss and a store
  task automatic test_cover_bypass_same_line();
    int unsigned rounds;
    steady_memory();
    atomics_built = 1'b1;
    log_events = 1'b1;
    rounds = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      longint older_answered;
      longint load_accepted;
      longint load_answered;
      logic [ReqTagW-1:0] tag;
      logic [63:0] data;
      logic [63:0] value;
      rsp_status_e status;
      int unsigned thread;
      core_op_e older;
      line = cover_line();
      thread = round % ThreadsPerCore;
      value = stim_dword(StreamTest);
      older = round[0] ? OP_AMO : OP_STORE;
      if (round[1]) prepare_line(line, 1);
      event_log.delete();

      // Send the older request, then the load of its word right behind it
      if (older == OP_AMO) begin
        push_script(0, thread, make_amo(AMO_SWAP, line_addr(line, 4), 8'hff, value));
      end else begin
        push_script(0, thread, make_req(OP_LOAD, line_addr(line, 5), 8'hff, '0));
        push_script(0, thread, make_req(OP_STORE, line_addr(line, 4), 8'hff, value));
      end
      push_script(0, thread, make_req(OP_LOAD, line_addr(line, 4), 8'hff, '0), round / 4 % 2);
      wait_idle("older request and load");

      void'(request_times(thread, line, OP_LOAD, load_accepted, load_answered, tag, data, status));
      load_accepted = last_event(LogAccept, thread, OP_LOAD, line);
      load_answered = last_event(LogResponse, thread, OP_LOAD, line);
      older_answered = last_event(LogResponse, thread, older, line);
      if (older == OP_STORE) begin
        older_answered = first_event(LogResponse, thread, OP_LOAD, line, -1);
      end
      expect_true(load_answered > older_answered, $sformatf(
                  "round %0d: the load answered at %0d, before the older %s at %0d", round,
                  load_answered, older.name(), older_answered));
      expect_response(thread, OP_LOAD, line, value, RSP_OKAY, "the load behind the older request");
      if (load_accepted < older_answered) rounds++;
    end
    $display("cover: a load was taken behind an open request to its line in %0d of 16 rounds",
             rounds);
    expect_true(rounds > 0, "no load arrived behind an open request of its thread to its line");
    log_events = 1'b0;
    atomics_built = 1'b0;
  endtask
