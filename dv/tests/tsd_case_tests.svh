// Top-level rule cases, included in the test runner

  // ECC errors found by a supply read: corrected or poisoned on the bus, logged at full address
  task automatic test_supply_log();
    localparam int unsigned Rounds = 4;
    longint unsigned words[Rounds];
    int unsigned flips[Rounds];
    int unsigned seconds[Rounds];
    int unsigned supplies;
    words = '{64'h82_0fe4_1038 >> 3, 64'h82_0fe4_1038 >> 3, 64'h27_5a31_c6e8 >> 3,
              64'h27_5a31_c6e8 >> 3};
    flips = '{5, 5, 66, 66};
    seconds = '{5, 40, 66, 12};
    supplies = 0;
    log_events = 1'b1;
    for (int round = 0; round < Rounds; round++) begin
      longint unsigned word;
      longint unsigned line;
      int unsigned offset;
      bit double;
      logic [63:0] data;
      rsp_status_e status;
      double = flips[round] != seconds[round];
      word = words[round] + 64'h40_0000 * round;
      line = word / WordsPerLine;
      offset = word % WordsPerLine;

      // Own the line in L1 0, then write the flipped word
      clear_log(0);
      push_op(0, 0, OP_STORE, line, (offset + 3) % WordsPerLine, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("own the line in L1 0");
      arm_flip(0, offset, flips[round], seconds[round]);
      push_op(0, 0, OP_STORE, line, offset, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("store the word that takes the flip");
      expect_fired(0, line % Sets);
      if (double) shadow_poison[word] = 1'b1;

      // Load the word from core 1, which L1 0 supplies
      event_log.delete();
      push_op(1, 0, OP_LOAD, line, offset);
      wait_idle("load from core 1");
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && (event_log[index].line == line) &&
            (event_log[index].commit.src == AgentW'(1)) && !event_log[index].commit.killed &&
            (event_log[index].commit.cmd == CMD_READ_SHARED) && event_log[index].commit.owner) begin
          supplies++;
        end
      end
      if (find_response(ThreadsPerCore, OP_LOAD, line, data, status)) begin
        expect_true(status == (double ? RSP_POISON : RSP_OKAY), $sformatf(
                    "round %0d: core 1's load of word 0x%0x answered %s", round, word * 8,
                    status.name()));
      end else begin
        expect_true(1'b0, $sformatf("round %0d: core 1's load got no response", round));
      end
      expect_log(0, double ? header("TSD_ERR_ECC_UNCORR") : header("TSD_ERR_ECC_CORR"),
                 header("TSD_ORIGIN_COPY"), word, double ? 0 : 1, double ? 1 : 0);
      $display("[%0d] supply log: round %0d, %s error in word 0x%0x supplied by L1 0", cycle,
               round, double ? "double" : "single", word * 8);
    end
    $display("supply log: L1 0 supplied the flipped line in %0d of %0d rounds", supplies, Rounds);
    expect_true(supplies == Rounds, $sformatf(
                "L1 0 supplied the line in only %0d of %0d rounds", supplies, Rounds));
    clear_log(0);
    log_events = 1'b0;
  endtask

  // The sticky store error waits for a fence or an rl operation, not an aq one
  task automatic test_aq_sticky();
    core_op_e probe_ops[9] = '{OP_STORE, OP_STORE, OP_LOAD, OP_AMO, OP_LR, OP_STORE, OP_CBO_CLEAN,
                               OP_STORE, OP_AMO};
    bit probe_aq[9] = '{1, 1, 1, 1, 1, 0, 0, 1, 0};
    bit probe_rl[9] = '{0, 0, 0, 0, 0, 0, 0, 1, 1};
    int unsigned dropped;
    atomics_built = 1'b1;
    log_events = 1'b1;
    dropped = 0;
    foreach (probe_ops[round]) begin
      int unsigned core;
      int unsigned thread;
      int unsigned gid;
      int unsigned errors_before;
      longint unsigned bad_line;
      longint unsigned line;
      bit releases;
      core_req_t req;
      core = round % NumCores;
      thread = (round + 1) % ThreadsPerCore;
      gid = core * ThreadsPerCore + thread;
      bad_line = (SlvErrBase >> OffsetW) + 4 * (200 + round);
      line = (SharedBase >> OffsetW) + 2900 + round;
      releases = probe_rl[round];

      // Drop a store on a fill that fails on both beats
      event_log.delete();
      errors_before = axi_read_errors;
      push_op(core, thread, OP_STORE, bad_line, round % WordsPerLine, stim_dword(StreamTest));
      wait_idle("store to a failing line");
      for (int waited = 0; (waited < 2000) && (axi_read_errors < errors_before + 2); waited++) begin
        @(posedge clk_i);
      end
      wait_cycles(30);
      if (axi_read_errors >= errors_before + 2) dropped++;

      // The probe, then a fence
      req = make_req(probe_ops[round], line_addr(line, 2), 8'hff, stim_dword(StreamTest));
      if (probe_ops[round] == OP_AMO) req.amo_fn = AMO_ADD;
      req.aq = probe_aq[round];
      req.rl = probe_rl[round];
      push_script(core, thread, req);
      push_script(core, thread, make_fence(4'b0011, 4'b0011));
      wait_idle("probe and fence");
      expect_status(gid, probe_ops[round], line, releases ? RSP_ERROR : RSP_OKAY, $sformatf(
                    "round %0d: %s aq %0d rl %0d after a dropped store", round,
                    probe_ops[round].name(), probe_aq[round], probe_rl[round]));
      expect_status(gid, OP_FENCE, 0, releases ? RSP_OKAY : RSP_ERROR, $sformatf(
                    "round %0d: the fence behind %s aq %0d rl %0d", round, probe_ops[round].name(),
                    probe_aq[round], probe_rl[round]));
      $display("[%0d] aq sticky: round %0d, %s aq %0d rl %0d on thread %0d", cycle, round,
               probe_ops[round].name(), probe_aq[round], probe_rl[round], gid);
    end
    $display("aq sticky: %0d of %0d stores were dropped on a failed fill before their probe",
             dropped, $size(probe_ops));
    expect_true(dropped == $size(probe_ops), $sformatf(
                "only %0d of %0d failing stores read memory", dropped, $size(probe_ops)));
    log_events = 1'b0;
  endtask

  task automatic expect_status(int unsigned gid, core_op_e op, longint unsigned line,
                               rsp_status_e status, string what);
    logic [63:0] data;
    rsp_status_e seen;
    bit found;
    found = find_response(gid, op, line, data, seen);
    expect_true(found && (seen == status), $sformatf("%s: answered %s, expected %s", what,
                                                      found ? seen.name() : "nothing",
                                                      status.name()));
  endtask

  // A load to a line waiting for another thread's Upgrade hits
  task automatic test_upgrade_load();
    localparam int unsigned Delays = 12;
    localparam longint unsigned UpgradeBase = 64'h12_3607_1100;
    int unsigned met;
    int unsigned checked;
    int unsigned slow;
    steady_memory();
    log_events = 1'b1;
    met = 0;
    checked = 0;
    slow = 0;
    for (int round = 0; round < 2 * Delays; round++) begin
      longint unsigned line;
      longint accepted_at;
      longint answered_at;
      longint requested_at;
      longint committed_at;
      logic [ReqTagW-1:0] tag;
      logic [63:0] data;
      rsp_status_e status;
      int unsigned delay;
      delay = round % Delays;
      line = (UpgradeBase >> OffsetW) + 8 * round;

      // Share the line between L1 0 and L1 1
      push_op(0, 1, OP_LOAD, line, 0);
      wait_idle("load into L1 0");
      push_op(1, 1, OP_LOAD, line, 0);
      wait_idle("load into L1 1");
      wait_cycles(10);

      // Store from thread 0, load from thread 2 a few cycles later
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 1, stim_dword(StreamTest));
      push_op(0, 2, OP_LOAD, line, 2, '0, delay);
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("store and load");
      if (!request_times(2, line, OP_LOAD, accepted_at, answered_at, tag, data, status)) begin
        expect_true(1'b0, $sformatf("round %0d: the load of thread 2 got no response", round));
        continue;
      end
      requested_at = first_request(0, CMD_UPGRADE, line, -1);
      committed_at = find_event(LogCommit, line, 0, CMD_UPGRADE, 0, -1);
      $display("%s", $sformatf({"[%0d] upgrade load: round %0d delay %0d: load accepted %0d ",
                                "answered %0d, Upgrade requested %0d committed %0d"}, cycle,
                               round, delay, accepted_at, answered_at, requested_at,
                               committed_at));

      // Hold the load to the hit latency while the Upgrade stays uncommitted past its S2
      if ((requested_at < 0) || (requested_at > answered_at)) continue;
      met++;
      if ((committed_at >= 0) && (committed_at <= accepted_at + 6)) continue;
      checked++;
      if (answered_at - accepted_at > 7) slow++;
      expect_true(answered_at - accepted_at <= 7, $sformatf(
                  {"round %0d: the load of thread 2 accepted in cycle %0d answered after %0d ",
                   "cycles behind an uncommitted Upgrade (committed %0d), expected at most 7"},
                  round, accepted_at, answered_at - accepted_at, committed_at));
    end
    $display("upgrade load: %0d loads met an Upgrade on the bus, %0d of them before its commit, %0d answered late",
             met, checked, slow);
    expect_true(checked > 0, "no load met an uncommitted Upgrade of its line");
    log_events = 1'b0;
  endtask

  // An LR that sets no reservation still replaces its thread's older one
  task automatic test_lr_lost();
    localparam int unsigned Offsets = 16;
    localparam int Earliest = -6;
    localparam longint unsigned LostBase = 64'h3c_0324_0000;
    int unsigned met;
    int unsigned succeeded;
    atomics_built = 1'b1;
    log_events = 1'b1;
    met = 0;
    succeeded = 0;
    for (int round = 0; round < 2 * Offsets; round++) begin
      longint unsigned line_a;
      longint unsigned line_b;
      longint unsigned line_c;
      longint lr_performed;
      longint store_performed;
      logic [63:0] data;
      rsp_status_e status;
      int offset;
      offset = Earliest + int'(round % Offsets);
      line_a = (LostBase >> OffsetW) + 4 * round;
      line_b = line_a + 1;
      line_c = line_a + 2;

      // Own both lines in L1 0, then reserve line A
      push_op(0, 0, OP_STORE, line_a, 1, stim_dword(StreamTest));
      push_op(0, 0, OP_STORE, line_b, 1, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("own lines A and B");
      event_log.delete();
      push_op(0, 0, OP_LR, line_a, 3);
      wait_idle("LR of line A");

      // LR of line B while thread 1 writes it, then the SC of line A
      push_op(0, 0, OP_LR, line_b, 7, '0, (offset < 0) ? -offset : 0);
      push_op(0, 1, OP_STORE, line_b, 2, stim_dword(StreamTest), (offset > 0) ? offset : 0);
      if (round >= Offsets) begin
        push_op(0, 0, OP_LOAD, line_c, 0);
        push_op(0, 0, OP_STORE, line_c, 1, stim_dword(StreamTest));
      end
      push_op(0, 0, OP_SC, line_a, 3, stim_dword(StreamTest));
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("LR of line B against a store, SC of line A");

      // Count the rounds whose store performed as the LR entered the atomics unit
      lr_performed = first_event(LogPerfRecord, 0, OP_LR, line_b, -1);
      store_performed = first_event(LogPerfRecord, 1, OP_STORE, line_b, -1);
      if ((lr_performed >= 0) && (store_performed >= 0) && (store_performed >= lr_performed - 3) &&
          (store_performed <= lr_performed + 1)) begin
        met++;
      end
      if (!find_response(0, OP_SC, line_a, data, status)) begin
        expect_true(1'b0, $sformatf("round %0d: the SC of line A got no response", round));
        continue;
      end
      if (data == 64'd0) succeeded++;
      expect_true((status == RSP_OKAY) && (data == 64'd1), $sformatf(
                  {"round %0d offset %0d: the SC of line A 0x%0x behind an LR of line B answered ",
                   "0x%0x %s, expected 1 (LR B performed %0d, thread 1's store to B %0d)"},
                  round, offset, line_addr(line_a, 3), data, status.name(), lr_performed,
                  store_performed));
      expect_true(first_event(LogPerfRecord, 0, OP_SC, line_a, -1) < 0, $sformatf(
                  "round %0d: the SC of line A wrote the line", round));
      $display("[%0d] lr lost: round %0d offset %0d, LR B performed %0d, store to B %0d, SC A 0x%0x",
               cycle, round, offset, lr_performed, store_performed, data);
    end
    $display("lr lost: thread 1's store met LR B at its entry in %0d of %0d rounds, SC A succeeded in %0d",
             met, 2 * Offsets, succeeded);
    expect_true(met > 0, "no store of thread 1 met the LR of line B at its entry");
    log_events = 1'b0;
  endtask

  // A window that replayed another thread's CBO blocks no later window once the CBO has
  // answered, nor once another agent's transaction on the line has committed
  task automatic window_pair(int unsigned thread, longint unsigned line, int unsigned sc_gap,
                             string what, ref int unsigned kills);
    logic [63:0] data;
    rsp_status_e status;
    push_op(0, thread, OP_LR, line, 0);
    wait_idle({what, ", LR"});
    push_op(1, thread, OP_STORE, line, 4, stim_dword(StreamTest));
    push_op(0, thread, OP_SC, line, 0, stim_dword(StreamTest), sc_gap);
    push_script(1, thread, make_fence(4'b0011, 4'b0011));
    wait_idle({what, ", SC against core 1's store"});
    if (first_kill(0, 1, -1, line, -1) >= 0) kills++;
    if (!find_response(thread, OP_SC, line, data, status)) begin
      expect_true(1'b0, $sformatf("%s: the SC got no response", what));
      return;
    end
    expect_true((status == RSP_OKAY) && (data == 64'd0), $sformatf(
                "%s: the SC %0d cycles behind its LR answered 0x%0x %s, expected 0 (core 1's store killed %0d times)",
                what, sc_gap, data, status.name(), count_commits(line, 1, 1)));
  endtask

  // Each round takes a window thread of its own, since a block left by one round would
  // otherwise decide the next
  task automatic test_window_cbo();
    core_op_e ops[3] = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL};
    localparam longint unsigned WindowBase = SharedBase + 64'h0004_0000;
    int unsigned held;
    int unsigned kills;
    int unsigned control_kills;
    atomics_built = 1'b1;
    log_events = 1'b1;
    held = 0;
    kills = 0;
    control_kills = 0;
    foreach (ops[round]) begin
      longint unsigned line_x;
      longint unsigned line_y;
      longint unsigned line_z;
      longint unsigned line_w;
      longint lr_answered;
      longint cbo_answered;
      int unsigned thread;
      int unsigned other;
      string what;
      thread = round;
      other = (round + 2) % ThreadsPerCore;
      line_x = (WindowBase >> OffsetW) + 4 * round;
      line_y = line_x + 1;
      line_z = line_x + 2;
      line_w = line_x + 3;
      what = $sformatf("round %0d thread %0d %s", round, thread, ops[round].name());

      // Own the four lines in L1 0
      for (int index = 0; index < 4; index++) begin
        push_op(0, thread, OP_STORE, line_x + index, 1, stim_dword(StreamTest));
      end
      push_script(0, thread, make_fence(4'b0011, 4'b0011));
      wait_idle("own lines x, y, z and w");

      // A pair on w before any CBO, whose window must kill core 1's store
      event_log.delete();
      window_pair(thread, line_w, 20, {what, ", pair on w before the CBO"}, control_kills);

      // LR of x, then a CBO of x from another thread that the window replays
      event_log.delete();
      push_op(0, thread, OP_LR, line_x, 0);
      wait_idle("LR of x");
      push_op(0, other, ops[round], line_x, 0);
      wait_idle("CBO of x under the window");
      lr_answered = first_event(LogResponse, thread, OP_LR, line_x, -1);
      cbo_answered = first_event(LogResponse, other, ops[round], line_x, -1);
      if ((lr_answered >= 0) && (cbo_answered >= lr_answered + lrsc_window / 2)) held++;
      push_op(0, thread, OP_SC, line_x, 0, stim_dword(StreamTest));
      wait_idle("SC of x");
      wait_cycles(300);
      $display("[%0d] window cbo: %s answered %0d cycles after the LR", cycle, what,
               cbo_answered - lr_answered);

      // A pair on y against core 1's store, then a load of x by core 1, then a pair on z
      event_log.delete();
      window_pair(thread, line_y, 12 + 14 * round, {what, ", pair on y"}, kills);
      push_op(1, other, OP_LOAD, line_x, 2);
      wait_idle("core 1 loads x");
      event_log.delete();
      window_pair(thread, line_z, 40 - 14 * round, {what, ", pair on z after core 1's load of x"},
                  kills);
    end
    $display("window cbo: a window killed core 1's store in %0d of 3 pairs before the CBO",
             control_kills);
    $display("window cbo: the window held the CBO in %0d of 3 rounds, and a later window killed core 1's store in %0d of 6 pairs",
             held, kills);
    expect_true(held > 0, "no window held the CBO of another thread");
    log_events = 1'b0;
  endtask

  // A FLUSH or INVALIDATE walk of an idle L1 finishes although a snoop changes the state of a
  // line in the set it is walking. Ways 0 to 2 hold lines shared with L1 1 and way 3 a line
  // that L1 0 alone holds, and core 1 stores to or reads the way-3 line at a sweep of delays
  // after the start, so that the snoop's state write meets the walk passes of the set.
  localparam int unsigned WalkSet = 'h44;
  localparam int unsigned WalkEarliest = 16;
  localparam int unsigned WalkDelays = 24;
  localparam int unsigned WalkLimit = 2000;
  localparam int unsigned WalkHang = 6000;
  int unsigned walk_seen_position[longint];
  int unsigned walk_rewinds;
  int unsigned walk_last_position;
  bit walk_stimulus_sent;
  bit walk_sampled;

  task automatic test_walk_idle();
    localparam longint unsigned WalkBase = 64'h3c_0090_0000;
    int unsigned met;
    int unsigned rounds;
    longint longest;
    string only;
    met = 0;
    walk_rewinds = 0;
    rounds = 0;
    longest = 0;
    if (!$value$plusargs("walk_op=%s", only)) only = "";
    for (int round = 0; round < 4 * WalkDelays; round++) begin
      longint unsigned lines[Ways];
      longint started;
      longint commit_at;
      longint elapsed;
      int unsigned delay;
      int unsigned op;
      bit store;
      bit busy;
      logic [ApbDataW-1:0] status;
      string what;
      delay = WalkSet * Ways - WalkEarliest + round / 4;
      store = round[0];
      op = round[1] ? header("TSD_MAINT_OP_INVALIDATE") : header("TSD_MAINT_OP_FLUSH");
      for (int way = 0; way < Ways; way++) begin
        lines[way] = set_line(WalkBase + 64'h0100_0000 * round, WalkSet, way);
      end
      if (((only == "flush") && round[1]) || ((only == "invalidate") && !round[1])) continue;
      rounds++;
      what = $sformatf("round %0d, %s of L1 0 with core 1's %s of the way-3 line %0d cycles after the start",
                       round, round[1] ? "INVALIDATE" : "FLUSH", store ? "store" : "load", delay);

      // Fill the set of L1 0 in way order, and share ways 0 to 2 with L1 1
      foreach (lines[way]) begin
        push_op(0, 0, OP_LOAD, lines[way], 0);
        wait_idle("fill the walked set");
      end
      for (int way = 0; way < Ways - 1; way++) push_op(1, 0, OP_LOAD, lines[way], 1);
      quiesce("share three ways");
      wait_cycles(20);

      // Start the walk, then the snoop of the way-3 line at the round's delay
      event_log.delete();
      log_events = 1'b1;
      walk_seen_position.delete();
      if (op == header("TSD_MAINT_OP_INVALIDATE")) u_model.forget_unwritten();
      maint_start(op, header("TSD_MAINT_SCOPE_L1"), 0);
      started = cycle;
      walk_stimulus_sent = 1'b0;
      walk_sampled = 1'b0;
      fork
        begin
          while (cycle - started < delay) @(posedge clk_i);
          if (store) push_op(1, 1, OP_STORE, lines[Ways-1], 2, stim_dword(StreamTest));
          else push_op(1, 1, OP_LOAD, lines[Ways-1], 2);
          walk_stimulus_sent = 1'b1;
        end
        begin
          walk_last_position = 0;
          while (cycle - started < WalkHang) begin
            @(posedge clk_i);
            if (walk_busy[0]) begin
              walk_seen_position[cycle] = walk_position[0];
              if (walk_position[0] < walk_last_position) walk_rewinds++;
              walk_last_position = walk_position[0];
            end else if (cycle - started > 8) begin
              break;
            end
          end
          walk_sampled = 1'b1;
        end
      join_none

      // Wait for DONE, and stop at a walk that does not end
      do begin
        read_reg(RegMaintStatus, status);
        busy = (status & header("TSD_MAINT_STATUS_BUSY_MASK")) != 0;
      end while (busy && (cycle - started < WalkHang));
      elapsed = cycle - started;
      if (busy) begin
        expect_true(1'b0, $sformatf("%s: MAINT_STATUS.BUSY still reads 1 after %0d cycles, walk of L1 0 at position %0d, gone back %0d times",
                                    what, elapsed, walk_position[0], walk_rewinds));
        $fatal(1, "[%0d] walk idle: the walk of L1 0 did not end", cycle);
      end
      maint_finish(what);
      while (!walk_stimulus_sent || !walk_sampled) @(posedge clk_i);
      wait_idle("core 1's request");
      if (elapsed > longest) longest = elapsed;
      expect_true(elapsed <= WalkLimit, $sformatf("%s: DONE after %0d cycles, limit %0d", what,
                                                  elapsed, WalkLimit));

      // Count the rounds whose snoop committed while the walk was at the set
      commit_at = find_event(LogCommit, lines[Ways-1], 1, -1, 0, started);
      if (walk_seen_position.exists(commit_at) &&
          (walk_seen_position[commit_at] >= WalkSet * Ways) &&
          (walk_seen_position[commit_at] < (WalkSet + 1) * Ways + 2)) begin
        met++;
      end
      $display("[%0d] walk idle: %s, snoop committed in cycle %0d at walk position %0d, DONE after %0d cycles",
               cycle, what, commit_at - started,
               walk_seen_position.exists(commit_at) ? int'(walk_seen_position[commit_at]) : -1,
               elapsed);
      log_events = 1'b0;
    end
    $display({"walk idle: the snoop met the walk at set 0x%0x in %0d of %0d rounds, the walk ",
              "went back %0d times, the longest operation took %0d cycles"},
             WalkSet, met, rounds, walk_rewinds, longest);
    expect_true(met > 0, $sformatf("no snoop committed while the walk was at set 0x%0x", WalkSet));
  endtask
