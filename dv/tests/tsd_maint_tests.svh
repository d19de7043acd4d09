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

  // Every value each word of the model took from the start of an operation on
  logic [63:0] start_image[longint unsigned];
  logic [63:0] later_values[longint unsigned][$];
  bit watching_stores = 1'b0;


  task automatic watch_stores();
    start_image = u_model.shadow;
    later_values.delete();
    moved_lines.delete();
    watching_moves = 1'b1;
    watching_stores = 1'b1;
    fork
      while (watching_stores) begin
        @(posedge clk_i);
        foreach (u_model.shadow[word]) begin
          bit changed;
          if (later_values.exists(word)) changed = u_model.shadow[word] !== later_values[word][$];
          else if (start_image.exists(word)) changed = u_model.shadow[word] !== start_image[word];
          else changed = 1'b1;
          if (changed) later_values[word].push_back(u_model.shadow[word]);
        end
      end
    join_none
  endtask

  // After a clean or flush of everything, every byte of memory holds its value at the start
  // or one that a store wrote after it. A dirty line that moved between L1s during the walk (a
  // read with an L1 owner, or an Upgrade) is left out, because software must quiesce the other
  // cores to have it cleaned (interface, cleaning whole caches).
  task automatic check_memory_not_older(string what);
    int unsigned mismatches;
    int unsigned words;
    int unsigned moved_words;
    watching_stores = 1'b0;
    watching_moves = 1'b0;
    mismatches = 0;
    words = 0;
    moved_words = 0;
    foreach (u_model.shadow[word]) begin
      logic [63:0] seen;
      logic [63:0] start_value;
      logic [7:0] lost;
      if (shadow_poison.exists(word) && shadow_poison[word]) continue;
      if (moved_lines.exists(word >> (OffsetW - 3))) begin
        moved_words++;
        continue;
      end
      seen = memory_word(word);
      start_value = start_image.exists(word) ? start_image[word] : initial_word(word);
      lost = u_model.unknown_bytes(word);
      words++;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        bit matched;
        if (lost[byte_index]) continue;
        matched = seen[byte_index*8+:8] == start_value[byte_index*8+:8];
        if (later_values.exists(word)) begin
          for (int index = 0; index < later_values[word].size(); index++) begin
            if (seen[byte_index*8+:8] == later_values[word][index][byte_index*8+:8]) matched = 1'b1;
          end
        end
        if (!matched) begin
          mismatches++;
          if (mismatches <= 8) begin
            expect_true(1'b0, $sformatf(
                        "%s: memory word 0x%0x byte %0d holds 0x%02x, older than its value 0x%02x at the start",
                        what, word, byte_index, seen[byte_index*8+:8],
                        start_value[byte_index*8+:8]));
          end
        end
      end
    end
    checks++;
    expect_true(words > 0, $sformatf("%s: no word of memory was checked", what));
    $display("[%0d] maint: %s, %0d words of memory at least as new as at the start, %0d words on %0d lines that moved between L1s left out",
             cycle, what, words, moved_words, moved_lines.size());
  endtask

  // A line clean or flush acts as the CBO of its target L1: that L1 committed CleanShared or
  // CleanInvalid after the start, and memory holds the line as it stood at that commit unless
  // a later write-back of the line superseded it
  task automatic check_line_cleaned(int unsigned core, longint unsigned line, longint started,
                                    string what);
    int unsigned mismatches;
    if (!u_model.cbo_commit[core].exists(line) ||
        (u_model.cbo_commit[core][line].cycle < started)) begin
      expect_true(1'b0, $sformatf("%s: L1 %0d committed no clean of the line", what, core));
      return;
    end
    if (u_model.cbo_commit[core][line].generation != u_model.memory_generation[line]) begin
      $display("[%0d] maint: %s, memory superseded after the commit", cycle, what);
      return;
    end
    mismatches = 0;
    for (int word = 0; word < WordsPerLine; word++) begin
      logic [63:0] mask;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        mask[byte_index*8+:8] = u_model.cbo_commit[core][line].unknown[word][byte_index] ? 8'h00 :
            8'hff;
      end
      if (((memory_word(line * WordsPerLine + word) ^ u_model.cbo_commit[core][line].words[word]) &
           mask) != 0) begin
        mismatches++;
      end
    end
    expect_true(mismatches == 0, $sformatf(
                "%s: %0d words of memory differ from the line at its commit in cycle %0d", what,
                mismatches, u_model.cbo_commit[core][line].cycle));
    $display("[%0d] maint: %s, memory holds the line as at its commit", cycle, what);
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

  // Every operation under random traffic, then whole-memory checks. With memory_under_traffic
  // the clean and flush of everything under traffic also check memory.
  task automatic test_maint(bit memory_under_traffic = 1'b0);
    bit atomics_were_built;
    int unsigned ops_list[2];
    int unsigned scopes[$];
    longint unsigned sample[$];
    ops_list = '{header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_OP_FLUSH")};
    write_expect(RegErrIrqEn, 32'(1) << header("TSD_IRQ_MAINT_DONE"));

    // Clean and flush under traffic, each scope of the build
    foreach (ops_list[choice]) begin
      scopes = '{header("TSD_MAINT_SCOPE_L1"), header("TSD_MAINT_SCOPE_LINE")};
      if (build_l2) scopes.push_back(header("TSD_MAINT_SCOPE_L2"));
      scopes.push_back(header("TSD_MAINT_SCOPE_ALL"));
      foreach (scopes[index]) begin
        int unsigned target;
        longint unsigned line;
        longint started;
        target = stim_range(StreamTest, NumCores - 1);
        start_random(ops / 4);
        wait_cycles(200 + stim_range(StreamTest, 200));
        if (memory_under_traffic && (scopes[index] == header("TSD_MAINT_SCOPE_ALL"))) begin
          watch_stores();
        end
        line = (SharedBase >> OffsetW) + stim_range(StreamTest, shared_lines - 1);
        started = cycle;
        maint_start(ops_list[choice], scopes[index], target, line);
        expect_true(irq_i == 1'b0, "interrupt raised before a maintenance operation ended");
        maint_finish($sformatf("op %0d scope %0d target %0d under traffic", ops_list[choice],
                               scopes[index], target), 50000, 1'b1);
        if (memory_under_traffic && (scopes[index] == header("TSD_MAINT_SCOPE_ALL"))) begin
          check_memory_not_older($sformatf("op %0d of everything under traffic",
                                           ops_list[choice]));
        end
        if (memory_under_traffic && (scopes[index] == header("TSD_MAINT_SCOPE_LINE"))) begin
          check_line_cleaned(target, line, started, $sformatf("op %0d of line 0x%0x under traffic",
                                                             ops_list[choice], line));
        end
      end
    end

    // Invalidate under load-only traffic: the model forgets what may be discarded
    quiesce("traffic before invalidates");
    mix_store_pct = 0;
    atomics_were_built = atomics_built;
    atomics_built = 1'b0;
    scopes = '{header("TSD_MAINT_SCOPE_L1"), header("TSD_MAINT_SCOPE_LINE")};
    if (build_l2) scopes.push_back(header("TSD_MAINT_SCOPE_L2"));
    scopes.push_back(header("TSD_MAINT_SCOPE_ALL"));
    foreach (scopes[index]) begin
      int unsigned target;
      target = stim_range(StreamTest, NumCores - 1);
      u_model.forget_unwritten();
      start_random(ops / 4);
      wait_cycles(100 + stim_range(StreamTest, 200));
      maint_start(header("TSD_MAINT_OP_INVALIDATE"), scopes[index], target,
                  (SharedBase >> OffsetW) + stim_range(StreamTest, shared_lines - 1));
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
                  8'hff, stim_dword(StreamTest)));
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
        push_script(0, 0, make_req(OP_STORE, line_addr(lines[index]), 8'hff, stim_dword(StreamTest)));
      end
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the set");
      maint_start(header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_SCOPE_L1"), 0);
      maint_finish("clean that finds the ways");
      for (int index = 0; index < Ways; index++) begin
        way_of[index] = walk_clean_way[lines[index]];
      end

      // Dirty the set again, since the clean left every line clean. The victim goes first, so
      // the touches below still decide the replacement order.
      for (int index = Ways - 1; index >= 0; index--) begin
        push_script(0, 0, make_req(OP_STORE, line_addr(lines[index]), 8'hff, stim_dword(StreamTest)));
      end
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the set again");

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

  // A walk position whose line has a stale copy of its tag two ways higher in the set. Core 0
  // fills the four ways of a set in order, core 1's stores leave ways 1 and 3 invalid with their
  // tags, and the line of way 3 comes back into way 1. An LR window on it holds that position
  // at the start of the walk, so each rewind puts the pass of way 3 in S2 as the pass of way 1
  // enters S1.
  task automatic test_maint_stale_tag();
    localparam int unsigned Set = 1;
    localparam int unsigned Window = 1000;
    localparam longint unsigned StaleBase = PrivateBase + 64'h0340_0000;
    longint unsigned lines[Ways];
    int unsigned meets_before;
    atomics_built = 1'b1;
    meets_before = walk_stale_meets;
    for (int way = 0; way < Ways; way++) lines[way] = set_line(StaleBase, Set, way);

    // Fill the set in way order
    foreach (lines[way]) begin
      push_op(0, 0, OP_LOAD, lines[way], 0);
      wait_idle("fill the set");
    end

    // Invalidate ways 1 and 3, then bring the line of way 3 back into way 1
    push_op(1, 0, OP_STORE, lines[1], 0, stim_dword(StreamTest));
    push_op(1, 0, OP_STORE, lines[3], 0, stim_dword(StreamTest));
    push_script(1, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("invalidate two ways");
    push_op(0, 0, OP_LOAD, lines[3], 0);
    wait_idle("refill into way 1");

    // Hold the line with an LR window while the walk starts
    write_expect(RegLrscWindow, Window);
    lrsc_window = Window;
    push_op(0, 0, OP_LR, lines[3], 0);
    wait_idle("LR");
    maint_start(header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_SCOPE_L1"), 0);
    maint_finish("clean with a stale tag two ways above a held line", 4 * Window);
    write_expect(RegLrscWindow, 32'd128);
    lrsc_window = 128;

    $display("[%0d] maint: a walk pass met the stale tag of its line in S2 %0d times", cycle,
             walk_stale_meets - meets_before);
    expect_true(walk_stale_meets > meets_before,
                "no walk pass met the stale tag of its line in S2");
  endtask

  // A reset in the middle of an operation stops it; the engine works again afterwards
  task automatic test_maint_reset();
    logic [ApbDataW-1:0] data;
    for (int round = 0; round < 3; round++) begin
      logic [ApbDataW-1:0] status;
      start_random(ops / 4);
      wait_cycles(300 + stim_range(StreamTest, 200));
      write_expect(RegErrIrqEn, 32'(1) << header("TSD_IRQ_MAINT_DONE"));
      maint_start(header("TSD_MAINT_OP_FLUSH"), build_l2 ? header("TSD_MAINT_SCOPE_ALL") :
                  header("TSD_MAINT_SCOPE_L1"), 0);
      wait_cycles(20 + stim_range(StreamTest, 60));
      read_reg(RegMaintStatus, status);
      expect_true(status == header("TSD_MAINT_STATUS_BUSY_MASK"), $sformatf(
                  "MAINT_STATUS reads 0x%08x before the reset, expected BUSY", status));
      $display("[%0d] maint: reset %0d during a flush", cycle, round);
      reset_block(3 + stim_range(StreamTest, 8));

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

  // Lines of the directed operation checks, away from every other test's lines
  localparam longint unsigned MaintBase = PrivateBase + 64'h0300_0000;

  // Load one word after clearing the event log, and say whether the core went to the bus
  // and whether AXI memory was read for it
  task automatic probe_load(int unsigned core, longint unsigned line, int unsigned word,
                            output logic [63:0] data, output bit on_bus, output bit from_memory);
    int unsigned reads_before;
    rsp_status_e status;
    reads_before = reads_of(line);
    event_log.delete();
    push_script(core, 3, make_req(OP_LOAD, line_addr(line, word), 8'hff, '0));
    wait_idle("probe load");
    data = '0;
    if (!find_response(core * ThreadsPerCore + 3, OP_LOAD, line, data, status)) begin
      expect_true(1'b0, $sformatf("the probe load of line 0x%0x got no response", line));
    end
    on_bus = count_commits_cmd(line, core, -1, 0) > 0;
    from_memory = reads_of(line) > reads_before;
  endtask

  // Where the holder's next load finds a line after an operation
  typedef enum int unsigned {
    ResidentL1,
    ResidentL2,
    ResidentMemory,
    ResidentAny
  } maint_resident_e;

  // Check one line after an operation: memory written or not, where the next load finds it, and
  // what it reads. old_word is word 1 as memory held it before the stores.
  task automatic check_maint_effect(string what, longint unsigned line, int unsigned holder,
                                    logic [63:0] old_word, bit written, bit discarded,
                                    maint_resident_e resident);
    logic [63:0] data;
    logic [63:0] expected;
    bit on_bus;
    bit from_memory;
    if (written) begin
      check_memory_line(line, what);
    end else begin
      expect_true(memory_word(line * WordsPerLine + 1) == old_word, $sformatf(
                  "%s: memory word 1 of line 0x%0x was written (0x%016x, was 0x%016x)", what,
                  line, memory_word(line * WordsPerLine + 1), old_word));
    end
    probe_load(holder, line, 1, data, on_bus, from_memory);
    case (resident)
      ResidentL1:
      expect_true(!on_bus, $sformatf("%s: line 0x%0x left L1 %0d", what, line, holder));
      ResidentL2:
      expect_true(on_bus && !from_memory, $sformatf(
                  "%s: the load of line 0x%0x by core %0d went to the bus %0d, read memory %0d, expected an L2 hit",
                  what, line, holder, on_bus, from_memory));
      ResidentMemory:
      expect_true(on_bus && from_memory, $sformatf(
                  "%s: the load of line 0x%0x by core %0d went to the bus %0d, read memory %0d, expected a memory read",
                  what, line, holder, on_bus, from_memory));
      default: ;
    endcase
    expected = discarded ? old_word : u_model.shadow_word(line * WordsPerLine + 1);
    expect_true(data == expected, $sformatf("%s: line 0x%0x word 1 reads 0x%016x, expected 0x%016x%s",
                                            what, line, data, expected,
                                            discarded ? " from before the discarded stores" : ""));
  endtask

  // One operation on lines dirty in the target L1, in another L1 and (L2 build) in the L2 only
  task automatic maint_ops_round(int unsigned round, int unsigned op, int unsigned scope);
    longint unsigned base;
    longint unsigned target_lines[2];
    longint unsigned other_lines[2];
    longint unsigned l2_lines[2];
    logic [63:0] old_target[2];
    logic [63:0] old_other[2];
    logic [63:0] old_l2[2];
    int unsigned target;
    int unsigned other;
    bit clean;
    bit inval;
    bit scope_l1;
    bit scope_line;
    bit scope_all;
    bit scope_l2;
    string what;
    target = round % NumCores;
    other = (round + 1) % NumCores;
    base = (MaintBase >> OffsetW) + 64 * round;
    clean = op == header("TSD_MAINT_OP_CLEAN");
    inval = op == header("TSD_MAINT_OP_INVALIDATE");
    scope_l1 = scope == header("TSD_MAINT_SCOPE_L1");
    scope_line = scope == header("TSD_MAINT_SCOPE_LINE");
    scope_all = scope == header("TSD_MAINT_SCOPE_ALL");
    scope_l2 = scope == header("TSD_MAINT_SCOPE_L2");
    what = $sformatf("op %0d scope %0d target %0d", op, scope, scope_line ? other : target);

    // Dirty two lines in each of two L1s, and in the L2 build two lines held by the L2 alone
    foreach (target_lines[index]) begin
      target_lines[index] = base + index;
      other_lines[index] = base + 8 + index;
      l2_lines[index] = base + 16 + index;
      old_target[index] = memory_word(target_lines[index] * WordsPerLine + 1);
      old_other[index] = memory_word(other_lines[index] * WordsPerLine + 1);
      old_l2[index] = memory_word(l2_lines[index] * WordsPerLine + 1);
      for (int word = 0; word < WordsPerLine; word += 3) begin
        push_script(target, 0, make_req(OP_STORE, line_addr(target_lines[index], word), 8'hff,
                                        stim_dword(StreamTest)));
        push_script(other, 0, make_req(OP_STORE, line_addr(other_lines[index], word), 8'hff,
                                       stim_dword(StreamTest)));
        if (build_l2) begin
          push_script(target, 1, make_req(OP_STORE, line_addr(l2_lines[index], word), 8'hff,
                                          stim_dword(StreamTest)));
        end
      end
    end
    quiesce("dirty the lines of a maintenance round");
    if (build_l2) begin
      foreach (l2_lines[index]) evict_from_l1(target, 1, l2_lines[index]);
    end
    wait_cycles(100);

    // Run the operation; the model is told of the loss before an invalidate
    if (inval) u_model.forget_unwritten();
    maint_start(op, scope, scope_line ? other : target, target_lines[0]);
    maint_finish(what);
    wait_cycles(50);

    // Lines dirty in the target L1. A line operation from another core leaves the holder's
    // copy after a clean unspecified. An L2 clean leaves L1 copies alone.
    foreach (target_lines[index]) begin
      bit reached;
      maint_resident_e resident;
      reached = scope_l1 || scope_all || (scope_line && (index == 0)) || (scope_l2 && !clean);
      if (!reached) resident = ResidentL1;
      else if (clean) resident = scope_line ? ResidentAny : ResidentL1;
      else if (inval && scope_l1 && build_l2) resident = ResidentL2;
      else resident = ResidentMemory;
      check_maint_effect($sformatf("%s, line dirty in the target L1", what), target_lines[index],
                         target, old_target[index], reached && !inval, reached && inval, resident);
    end

    // Lines dirty in another L1, which only the whole-cache scopes reach
    foreach (other_lines[index]) begin
      bit reached;
      maint_resident_e resident;
      reached = scope_all || (scope_l2 && !clean);
      if (!reached || clean) resident = ResidentL1;
      else resident = ResidentMemory;
      check_maint_effect($sformatf("%s, line dirty in another L1", what), other_lines[index],
                         other, old_other[index], reached && !inval, reached && inval, resident);
    end

    // Lines dirty in the L2 alone, which only the L2 walk reaches
    if (build_l2) begin
      foreach (l2_lines[index]) begin
        bit reached;
        maint_resident_e resident;
        reached = scope_all || scope_l2;
        if (!reached || clean) resident = ResidentL2;
        else resident = ResidentMemory;
        check_maint_effect($sformatf("%s, line dirty in the L2", what), l2_lines[index], target,
                           old_l2[index], reached && !inval, reached && inval, resident);
      end
    end
    $display("[%0d] maint: %s, memory and every line's next load checked", cycle, what);
  endtask

  // Every operation at every scope of the build, each on freshly dirtied lines with no traffic
  task automatic test_maint_ops();
    int unsigned ops_list[3];
    int unsigned scopes[$];
    int unsigned round;
    log_events = 1'b1;
    ops_list = '{header("TSD_MAINT_OP_CLEAN"), header("TSD_MAINT_OP_FLUSH"),
                 header("TSD_MAINT_OP_INVALIDATE")};

    // The L1 and line scopes come first, so the L2 build checks them before any L2 walk
    scopes = '{header("TSD_MAINT_SCOPE_L1"), header("TSD_MAINT_SCOPE_LINE"),
               header("TSD_MAINT_SCOPE_ALL")};
    if (build_l2) scopes = '{scopes[0], scopes[1], header("TSD_MAINT_SCOPE_L2"), scopes[2]};
    round = 0;
    foreach (scopes[index]) begin
      foreach (ops_list[choice]) begin
        maint_ops_round(round, ops_list[choice], scopes[index]);
        round++;
      end
    end
    log_events = 1'b0;
  endtask
