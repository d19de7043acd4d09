// Maintenance engine tests, included in the test runner

  // An L1 walk issues at most one of its 512 positions a cycle, so DONE comes no sooner
  localparam int unsigned MaintWalkPositions = 512;
  longint maint_started;
  bit maint_whole_l1;

  // Start one operation; a line scope takes its address first
  task automatic maint_start(int unsigned op, int unsigned scope, int unsigned target,
                             longint unsigned line = 0);
    if (scope == header("TSD_MAINT_SCOPE_LINE")) begin
      write_expect(RegMaintAddrLo, 32'(line << OffsetW));
      write_expect(RegMaintAddrHi, 32'((line << OffsetW) >> 32));
    end
    maint_started = cycle;
    maint_whole_l1 = (scope == header("TSD_MAINT_SCOPE_L1")) ||
                     (scope == header("TSD_MAINT_SCOPE_ALL"));
    write_expect(RegMaintCtrl, header("TSD_MAINT_CTRL_START_MASK") |
                 maint_fields(op, scope, target));
  endtask

  // Poll until the operation is done, then check and clear DONE and the interrupt
  task automatic maint_finish(string what, longint limit = 50000, bit irq_enabled = 1'b0);
    logic [ApbDataW-1:0] status;
    longint started;
    started = cycle;
    do begin
      read_reg(RegMaintStatus, status);
    end while (((status & header("TSD_MAINT_STATUS_BUSY_MASK")) != 0) &&
               (cycle - started < limit));
    expect_true(status == header("TSD_MAINT_STATUS_DONE_MASK"), $sformatf(
                "%s: MAINT_STATUS reads 0x%08x after %0d cycles, expected DONE", what, status,
                cycle - started));
    if ((status & header("TSD_MAINT_STATUS_BUSY_MASK")) != 0) begin
      $fatal(1, "[%0d] %s: the operation did not end within %0d cycles", cycle, what, limit);
    end
    expect_true(!maint_whole_l1 || (cycle - maint_started > MaintWalkPositions), $sformatf(
                "%s: DONE read %0d cycles after the start, before a walk of %0d positions", what,
                cycle - maint_started, MaintWalkPositions));
    read_expect(RegErrStatus, 32'(1) << header("TSD_IRQ_MAINT_DONE"),
                32'(1) << header("TSD_IRQ_MAINT_DONE"));

    // Clearing DONE clears ERR_STATUS.MAINT_DONE, the same bit, so the interrupt falls
    if (irq_enabled) begin
      expect_true(irq_i == 1'b1, $sformatf("%s: no interrupt while DONE is set", what));
    end
    write_expect(RegMaintStatus, header("TSD_MAINT_STATUS_DONE_MASK"));
    read_expect(RegMaintStatus, '0);
    wait_cycles(2);
    expect_true(irq_i == 1'b0, $sformatf("%s: interrupt still raised after DONE was cleared",
                                         what));
    $display("[%0d] maint: %s done in %0d cycles", cycle, what, cycle - started);
  endtask

  // Quiet every thread and let every buffered store perform
  task automatic quiesce(string what);
    wait_idle(what);
    for (int gid = 0; gid < Threads; gid++) begin
      push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_fence(4'b0011, 4'b0011));
    end
    wait_idle({what, ", fences"});
  endtask

  // Clean or flush every cache of the build with no traffic, then compare all of memory
  task automatic maint_everything(int unsigned op, string what);
    quiesce("traffic before a clean of everything");
    if (build_l2) begin
      maint_start(op, header("TSD_MAINT_SCOPE_ALL"), 0);
      maint_finish({what, " of everything"});
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        maint_start(op, header("TSD_MAINT_SCOPE_L1"), core);
        maint_finish($sformatf("%s of L1 %0d", what, core));
      end
    end
    wait_cycles(50);
    checks++;
    if (u_model.check_memory_image({what, " of everything"}) != 0) directed_fails++;
  endtask

  // Every operation under random traffic, then whole-memory checks
  task automatic test_maint();
    bit atomics_were_built;
    int unsigned ops_list[2];
    int unsigned scopes[$];
    longint unsigned sample[$];
    ops_list = '{header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_OP_FLUSH")};
    write_expect(RegErrIrqEn, 32'(1) << header("TSD_IRQ_MAINT_DONE"));

    // Clean and flush under traffic, each scope of the build
    foreach (ops_list[choice]) begin
      scopes = '{header("TSD_MAINT_SCOPE_L1"), header("TSD_MAINT_SCOPE_LINE")};
      if (build_l2) begin
        scopes.push_back(header("TSD_MAINT_SCOPE_L2"));
        scopes.push_back(header("TSD_MAINT_SCOPE_ALL"));
      end
      foreach (scopes[index]) begin
        int unsigned target;
        target = $urandom_range(NumCores - 1);
        start_random(ops / 4);
        wait_cycles(200 + $urandom_range(200));
        maint_start(ops_list[choice], scopes[index], target,
                    (SharedBase >> OffsetW) + $urandom_range(shared_lines - 1));
        expect_true(irq_i == 1'b0, "interrupt raised before a maintenance operation ended");
        maint_finish($sformatf("op %0d scope %0d target %0d under traffic", ops_list[choice],
                               scopes[index], target), 50000, 1'b1);
      end
    end

    // Invalidate under load-only traffic: the model forgets what may be discarded
    quiesce("traffic before invalidates");
    mix_store_pct = 0;
    atomics_were_built = atomics_built;
    atomics_built = 1'b0;
    scopes = '{header("TSD_MAINT_SCOPE_L1"), header("TSD_MAINT_SCOPE_LINE")};
    if (build_l2) begin
      scopes.push_back(header("TSD_MAINT_SCOPE_L2"));
      scopes.push_back(header("TSD_MAINT_SCOPE_ALL"));
    end
    foreach (scopes[index]) begin
      int unsigned target;
      target = $urandom_range(NumCores - 1);
      u_model.forget_unwritten();
      start_random(ops / 4);
      wait_cycles(100 + $urandom_range(200));
      maint_start(header("TSD_MAINT_OP_INVALIDATE"), scopes[index], target,
                  (SharedBase >> OffsetW) + $urandom_range(shared_lines - 1));
      maint_finish($sformatf("invalidate scope %0d target %0d under loads", scopes[index], target));
      quiesce("loads after an invalidate");
    end
    mix_store_pct = 35;
    atomics_built = atomics_were_built;
    start_random(ops / 2);
    wait_cycles(500);

    // Clean, then flush, everything with no traffic: memory equals the model
    maint_everything(header("TSD_MAINT_OP_CLEAN"), "clean");
    start_random(ops / 2);
    wait_cycles(500);
    maint_everything(header("TSD_MAINT_OP_FLUSH"), "flush");

    // After the flush no cache holds a line, so each load reads memory
    for (int index = 0; index < shared_lines; index++) begin
      sample.push_back((SharedBase >> OffsetW) + index);
    end
    foreach (sample[index]) begin
      int unsigned reads_before;
      reads_before = axi_reads_of_line.exists(sample[index]) ? axi_reads_of_line[sample[index]] : 0;
      load_word(index % NumCores, 0, sample[index] * WordsPerLine);
      expect_true(axi_reads_of_line[sample[index]] > reads_before, $sformatf(
                  "line 0x%0x was still cached after a flush of everything", sample[index]));
    end
    write_expect(RegErrIrqEn, '0);
    clear_error_log();
  endtask

  // Bound on one walk position's wait for an MSHR: every waiter ahead of the walk leaves within
  // the response bound plus the 64-cycle lapse, then the walk's own pass comes back
  localparam int unsigned WalkWaitersAhead = 24;
  localparam int unsigned WaiterLapse = 64;
  localparam int unsigned WalkReturn = 11;

  function automatic longint walk_wait_bound();
    return (WalkWaitersAhead + 1) * response_bound() + WalkWaitersAhead * WaiterLapse + WalkReturn;
  endfunction

  // Clean dirty lines out of L1 0 while every thread of every core streams read misses. The
  // dirty lines sit in two ways of the first 32 sets and the streams start at set 64, so the
  // walk reaches the lines before a stream evicts them.
  task automatic test_maint_stream();
    localparam int unsigned DirtyLines = 64;
    longint limit;
    longint started;
    longint length;
    longint unsigned cleans_before;
    longint unsigned writebacks_before;
    for (int index = 0; index < DirtyLines; index++) begin
      push_script(0, index % ThreadsPerCore, make_req(OP_STORE, line_addr(
                  set_line(PrivateBase + 64'h0200_0000, index % 32, index / 32), index % WordsPerLine),
                  8'hff, {$urandom, $urandom}));
    end
    quiesce("dirty lines in L1 0");
    $display("[%0d] maint: %0d dirty lines in L1 0, streaming misses on %0d threads", cycle,
             DirtyLines, Threads);
    stream_offset = Sets / 2;
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenStream;
      random_left[gid] = 1_000_000;
    end
    wait_cycles(300);

    // Walk under the stream
    cleans_before = commits_of_cmd.exists(CMD_CLEAN_SHARED) ? commits_of_cmd[CMD_CLEAN_SHARED] : 0;
    writebacks_before = commits_of_cmd.exists(CMD_WRITE_BACK) ? commits_of_cmd[CMD_WRITE_BACK] : 0;
    for (int core = 0; core < NumCores; core++) begin
      walk_busy_cycles[core] = 0;
      walk_crowded_cycles[core] = 0;
      walk_waits[core] = 0;
      walk_wait_longest[core] = 0;
      walk_overtaken_most[core] = 0;
    end
    limit = MaintWalkPositions * 9 + DirtyLines * (walk_wait_bound() + WalkReturn) +
        response_bound();
    started = cycle;
    maint_start(header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_SCOPE_L1"), 0);
    maint_finish("clean of L1 0 under a miss stream", limit);
    length = cycle - started;
    $display("[%0d] maint: %0d CleanShared and %0d WriteBack commits during the walk, a pass waited for an MSHR in %0d of its %0d cycles",
             cycle, commits_of_cmd[CMD_CLEAN_SHARED] - cleans_before,
             commits_of_cmd[CMD_WRITE_BACK] - writebacks_before, walk_crowded_cycles[0],
             walk_busy_cycles[0]);
    $display("[%0d] maint: %0d MSHR waits of the walk, longest %0d cycles (bound %0d), at most %0d other MSHRs taken during one (bound %0d), walk of %0d cycles",
             cycle, walk_waits[0], walk_wait_longest[0], walk_wait_bound(), walk_overtaken_most[0],
             WalkWaitersAhead, length);
    expect_true(walk_waits[0] > 0, "the walk never waited for an MSHR behind the miss stream");
    expect_true(walk_overtaken_most[0] > 0,
                "no other pass took an MSHR while the walk waited, so it never waited behind one");
    expect_true(walk_overtaken_most[0] <= WalkWaitersAhead, $sformatf(
                "%0d other passes took an MSHR during one wait of the walk, more than %0d",
                walk_overtaken_most[0], WalkWaitersAhead));
    expect_true(walk_wait_longest[0] <= walk_wait_bound(), $sformatf(
                "the walk waited %0d cycles for an MSHR, more than the bound of %0d",
                walk_wait_longest[0], walk_wait_bound()));

    // Stop the stream; memory then holds every line that was dirty in L1 0
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
    quiesce("stream after the clean");
    checks++;
    if (u_model.check_memory_image("clean of L1 0 under a miss stream") != 0) directed_fails++;
  endtask

  // A miss that reaches S1 while a walk pass of its set hands a dirty line to a new MSHR. Each
  // round dirties a whole set and cleans it once to learn the way of every line, then touches
  // the lines so that the last one is the pseudo-LRU victim. A second clean then runs with a miss
  // to the set offered at one walk position of a sweep from half a set before the set to just
  // past it.
  task automatic test_maint_miss_behind();
    localparam int unsigned Set = 4;
    localparam int unsigned Rounds = 14;
    int unsigned meets_before;
    meets_before = walk_miss_meets;
    for (int round = 0; round < Rounds; round++) begin
      longint unsigned lines[Ways+1];
      int unsigned way_of[Ways];
      int unsigned victim_way;
      int unsigned order[$];
      int unsigned offer_at;
      for (int index = 0; index <= Ways; index++) begin
        lines[index] = set_line(PrivateBase + 64'h0300_0000, Set, (Ways + 1) * round + index);
      end

      // Dirty the set and learn where each line sits
      for (int index = 0; index < Ways; index++) begin
        push_script(0, 0, make_req(OP_STORE, line_addr(lines[index]), 8'hff, {$urandom, $urandom}));
      end
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the set");
      maint_start(header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_SCOPE_L1"), 0);
      maint_finish("clean that finds the ways");
      for (int index = 0; index < Ways; index++) begin
        way_of[index] = walk_clean_way[lines[index]];
      end

      // Touch the victim's sibling, then the other half, so that lines[Ways-1] is the victim
      victim_way = way_of[Ways-1];
      for (int index = 0; index < Ways - 1; index++) begin
        if (way_of[index] == (victim_way ^ 1)) order.push_front(index);
        else order.push_back(index);
      end
      foreach (order[index]) begin
        push_script(0, 1, make_req(OP_LOAD, line_addr(lines[order[index]]), 8'hff, '0));
        wait_idle("touch the set");
      end

      // Clean again with the miss offered as the walk comes near the set
      offer_at = Set * Ways + round - 8;
      maint_start(header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_SCOPE_L1"), 0);
      while (!walk_busy[0] || (walk_position[0] < offer_at)) @(posedge clk_i);
      push_script(0, 2, make_req(OP_LOAD, line_addr(lines[Ways]), 8'hff, '0));
      maint_finish($sformatf("clean with a miss offered at position %0d", offer_at));
      wait_idle("miss behind the walk");
    end
    checks++;
    if (u_model.check_memory_image("cleans with misses behind the walk") != 0) directed_fails++;
    $display("[%0d] maint: a core pass was in S1 while a walk pass of its set took an MSHR %0d times in %0d rounds",
             cycle, walk_miss_meets - meets_before, Rounds);
    expect_true(walk_miss_meets > meets_before,
                "no core pass was in S1 while a walk pass of its set took an MSHR");
  endtask

  // A reset in the middle of an operation stops it; the engine works again afterwards
  task automatic test_maint_reset();
    logic [ApbDataW-1:0] data;
    for (int round = 0; round < 3; round++) begin
      logic [ApbDataW-1:0] status;
      start_random(ops / 4);
      wait_cycles(300 + $urandom_range(200));
      write_expect(RegErrIrqEn, 32'(1) << header("TSD_IRQ_MAINT_DONE"));
      maint_start(header("TSD_MAINT_OP_FLUSH"), build_l2 ? header("TSD_MAINT_SCOPE_ALL") :
                  header("TSD_MAINT_SCOPE_L1"), 0);
      wait_cycles(20 + $urandom_range(60));
      read_reg(RegMaintStatus, status);
      expect_true(status == header("TSD_MAINT_STATUS_BUSY_MASK"), $sformatf(
                  "MAINT_STATUS reads 0x%08x before the reset, expected BUSY", status));
      $display("[%0d] maint: reset %0d during a flush", cycle, round);
      reset_block(3 + $urandom_range(8));

      // An APB read offered in the first cycle after the release
      read_reg(RegMaintStatus, data);
      expect_true(data == 0, $sformatf("MAINT_STATUS reads 0x%08x after a reset", data));
      read_expect(RegErrStatus, '0);
      read_expect(RegErrIrqEn, '0);
      expect_true(irq_i == 1'b0, "interrupt raised after a reset in mid-operation");

      // A new operation runs to its end
      maint_start(header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_SCOPE_L1"), NumCores - 1);
      maint_finish($sformatf("clean of L1 %0d after reset %0d", NumCores - 1, round));
      clear_error_log();
    end
  endtask
