// L2 build tests and memory checks, included in the test runner

  localparam int unsigned L2Ways = 16;
  localparam int unsigned L2Slices = 1024;

  // Bank and set of a line as the specification folds them: the two and eight low bits above
  // the line offset, each XORed with every like-sized field of the tag (line bits 33 to 10)
  function automatic longint unsigned l2_index_fold(longint unsigned tag, int unsigned width);
    longint unsigned fold;
    fold = 0;
    for (int unsigned i = 0; i < 24; i += width) fold ^= (tag >> i) & ((1 << width) - 1);
    return fold;
  endfunction

  function automatic longint unsigned l2_slice_of(longint unsigned line);
    longint unsigned tag;
    tag = (line >> 10) & 24'hff_ffff;
    return (line & (L2Slices - 1)) ^ (l2_index_fold(tag, 8) << 2) ^ l2_index_fold(tag, 2);
  endfunction

  // The line with this tag that falls in the bank and set of another line
  function automatic longint unsigned l2_line_with_tag(longint unsigned line, longint unsigned tag);
    longint unsigned slice;
    slice = l2_slice_of(line);
    return (tag << 10) | (slice ^ (l2_index_fold(tag, 8) << 2) ^ l2_index_fold(tag, 2));
  endfunction

  // Compare the AXI memory of a line with the reference model's latest value
  task automatic check_memory_line(longint unsigned line, string when);
    logic [63:0] expected[];
    logic [ 7:0] unknown [];
    int unsigned mismatches;
    expected = new[WordsPerLine];
    unknown  = new[WordsPerLine];
    for (int word = 0; word < WordsPerLine; word++) begin
      expected[word] = u_model.shadow_word(line * WordsPerLine + word);
      unknown[word]  = u_model.unknown_bytes(line * WordsPerLine + word);
      if (shadow_poison.exists(line * WordsPerLine + word) &&
          shadow_poison[line*WordsPerLine+word]) begin
        unknown[word] = 8'hff;
      end
    end
    checks++;
    mismatches = u_axi.check_line(line, expected, unknown, when);
    if (mismatches > 0) directed_fails++;
  endtask

  // Cycle of the last logged response of one operation on a line, or -1
  function automatic longint response_cycle_of(core_op_e op, longint unsigned line);
    longint found;
    found = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogResponse) && (event_log[index].op == op) &&
          (event_log[index].line == line)) begin
        found = event_log[index].cycle;
      end
    end
    return found;
  endfunction

  // Push a line out of one L1 with four loads to its set that fall in other L2 sets. Each call
  // takes lines not used before, so none of them is still in the L1 and every one misses.
  int unsigned evict_calls = 0;

  task automatic evict_from_l1(int unsigned core, int unsigned thread, longint unsigned line);
    evict_calls++;
    for (int way = 1; way <= Ways; way++) begin
      push_script(core, thread, make_req(OP_LOAD, line_addr(
                  line + way * Sets + (8 + evict_calls) * L2Slices), 8'hff, '0));
    end
    wait_idle("evict a line from its L1");
  endtask

  // An L2 hit, unloaded, answers within 20 cycles
  task automatic test_l2_hit_latency();
    longint worst;
    worst = 0;
    log_events = 1'b1;
    for (int gid = 0; gid < Threads; gid++) begin
      int unsigned core;
      int unsigned thread;
      longint unsigned line;
      int unsigned reads_before;
      longint latency;
      core = gid / ThreadsPerCore;
      thread = gid % ThreadsPerCore;
      line = (PrivateBase >> OffsetW) + 64'h20_0000 + gid * 7;

      // Fill the line into the L2 and this L1, then push it out of the L1 only
      push_script(core, thread, make_req(OP_LOAD, line_addr(line), 8'hff, '0), 0, 1'b1);
      wait_idle("first load");
      evict_from_l1(core, thread, line);
      wait_cycles(40);

      // Load it again with nothing else in flight
      event_log.delete();
      reads_before = axi_reads_of_line[line];
      push_script(core, thread, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0), 0, 1'b1);
      wait_idle("L2 hit");
      latency = logged_latency();
      if (latency > worst) worst = latency;
      expect_true(axi_reads_of_line[line] == reads_before, $sformatf(
                  "line 0x%0x was read from AXI again, so the load was no L2 hit", line));
      expect_true((latency > 0) && (latency <= 20), $sformatf(
                  "L2 hit of thread %0d took %0d cycles from request to response (target 20)",
                  gid, latency));
      $display("[%0d] L2 hit of thread %0d: %0d cycles", cycle, gid, latency);
    end
    log_events = 1'b0;
    $display("perf: L2 hit latency at most %0d cycles, unloaded (target 20)", worst);
  endtask

  // Streaming into a full L2 whose lines the L1s have dropped clean. After the prefill every L1
  // set is full of clean stream lines, so every L1 read carries a clean-eviction notice except
  // one that fills a way a BackInvalidate emptied. The L1s hold 4,096 lines, four of the 16
  // ways of a set on average, so a miss finds a way without presence unless about a dozen
  // notices of its set were dropped. A BackInvalidate is then rare, and the limit of 0.1 per
  // miss leaves room for dropped notices while failing a presence that never clears (about one
  // per miss). The same limit bounds the reads without a notice.
  task automatic test_perf_stream_binv();
    longint unsigned start_beats;
    longint unsigned start_binv;
    longint unsigned start_l1_reads;
    longint unsigned start_notices;
    int unsigned start_reads;
    int unsigned prefill;
    longint start_cycle;
    int unsigned window;
    real busy;
    real binv_share;
    real notice_share;
    axi_fixed = 1'b1;
    window = 4000;
    stream_skew = L2Slices / Threads;
    prefill = L2Ways * L2Slices + L2Slices;
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenStream;
      random_left[gid] = 1_000_000;
    end
    while (axi_reads < prefill) begin
      wait_cycles(1000);
      $display("[%0d] stream: %0d of %0d lines read into the L2", cycle, axi_reads, prefill);
    end
    wait_cycles(600);
    start_cycle = cycle;
    start_beats = beats_seen;
    start_reads = axi_reads;
    start_binv = commits_of_cmd.exists(CMD_BACK_INVALIDATE) ? commits_of_cmd[CMD_BACK_INVALIDATE] : 0;
    start_l1_reads = l1_reads_committed;
    start_notices = notices_committed;
    perf_window = 1'b1;
    wait_cycles(window);
    perf_window = 1'b0;
    busy = real'(beats_seen - start_beats) / real'(cycle - start_cycle);
    binv_share = real'((commits_of_cmd.exists(CMD_BACK_INVALIDATE) ?
                        commits_of_cmd[CMD_BACK_INVALIDATE] : 0) - start_binv) /
        real'((axi_reads > start_reads) ? axi_reads - start_reads : 1);
    notice_share = real'(notices_committed - start_notices) /
        real'((l1_reads_committed > start_l1_reads) ? l1_reads_committed - start_l1_reads : 1);
    $display("perf: response channel busy %0.1f%% with %0d cores streaming into a full L2 (target 85%%)",
             busy * 100.0, NumCores);
    $display("perf: %0d AXI reads and %0.2f BackInvalidates per read in the window",
             axi_reads - start_reads, binv_share);
    $display("perf: %0d L1 reads committed and %0.2f clean-eviction notices per read in the window",
             l1_reads_committed - start_l1_reads, notice_share);
    expect_true(notice_share >= 0.9, $sformatf(
                "only %0.2f clean-eviction notices per L1 read, so the L1s did not evict clean lines",
                notice_share));
    expect_true(binv_share <= 0.1, $sformatf(
                "%0.2f BackInvalidates per L2 miss, so the notices did not clear the presence",
                binv_share));
    expect_true(busy >= 0.85, $sformatf("response channel busy %0.1f%% is below 85%%",
                                        busy * 100.0));
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
  endtask

  // Write a line by another master while no cache holds it
  task automatic dma_write_line(longint unsigned line, logic [63:0] seed);
    for (int word = 0; word < WordsPerLine; word++) begin
      u_model.external_write(line * WordsPerLine + word, seed ^ 64'(word));
    end
  endtask

  // Dirty a line in core 0, and optionally push it out to the memory side
  task automatic dirty_line(longint unsigned line, bit evict);
    for (int word = 0; word < WordsPerLine; word += 3) begin
      push_script(0, 0, make_req(OP_STORE, line_addr(line, word), 8'hff, stim_dword(StreamTest)));
    end
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the line");
    if (evict) evict_from_l1(0, 0, line);
  endtask

  // One CBO on a line from the core that holds it dirty or from the other, then its checks
  task automatic cbo_and_check(int unsigned core, core_op_e op, longint unsigned line,
                               string where);
    longint answered;
    longint written;
    int unsigned reads_before;
    event_log.delete();
    push_script(core, 1, make_req(op, line_addr(line), 8'hff, '0));
    wait_idle(op.name());
    answered = response_cycle_of(op, line);
    written = axi_bresp_cycle_of_line.exists(line) ? axi_bresp_cycle_of_line[line] : -1;
    if (op != OP_CBO_INVAL) begin
      check_memory_line(line, $sformatf("%s of a line dirty %s", op.name(), where));
      expect_true((written > 0) && (written < answered), $sformatf(
                  "%s of line 0x%0x dirty %s answered at %0d, its BRESP came at %0d", op.name(),
                  line, where, answered, written));
    end
    if (op == OP_CBO_CLEAN) return;

    // No copy is left: a DMA write is seen by the next load, which reads memory
    dma_write_line(line, stim_dword(StreamTest));
    reads_before = axi_reads_of_line.exists(line) ? axi_reads_of_line[line] : 0;
    push_script(1, 2, make_req(OP_LOAD, line_addr(line, 3), 8'hff, '0));
    push_script(0, 2, make_req(OP_LOAD, line_addr(line, 6), 8'hff, '0));
    wait_idle("load after the CBO");
    expect_true(axi_reads_of_line[line] > reads_before, $sformatf(
                "a load after %s of line 0x%0x dirty %s read no memory", op.name(), line, where));
  endtask

  // Clean, flush and inval of lines dirty in an L1 and on the memory side, checked in memory
  task automatic test_cbo_dma();
    core_op_e ops[3];
    ops = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL};
    atomics_built = 1'b1;
    log_events = 1'b1;
    foreach (ops[choice]) begin
      for (int round = 0; round < 4; round++) begin
        longint unsigned line;
        line = (PrivateBase >> OffsetW) + 64'h40_0000 + choice * 64 + round * 8;
        dirty_line(line, 1'b0);
        cbo_and_check(round % 2, ops[choice], line, "in an L1");
        line += 4;
        dirty_line(line, 1'b1);
        cbo_and_check(round % 2, ops[choice], line, build_l2 ? "in the L2" : "in memory");
      end
    end
    log_events = 1'b0;
  endtask

  // Reset under traffic; the cores are not ready during the sweep and take a request right after
  task automatic test_reset_sweep();
    logic [ApbDataW-1:0] data;
    logic slverr;
    longint apb_done;
    longint delay;
    longint low;
    int unsigned stale;

    // The two-stage synchronizer's second edge after the release starts cycle 0, and the readies
    // rise in cycle 1 (bus-only) or in cycle 256 at the end of the L2 sweep
    low = 2 + (build_l2 ? l2_sweep_cycles : 1);
    start_random(ops);
    for (int round = 0; round < 3; round++) begin
      longint ready_seen;
      wait_cycles(300 + stim_range(StreamTest, 400));
      $display("[%0d] reset %0d asserted with %0d requests outstanding", cycle, round,
               thread_outstanding.sum());
      apb_done = -1;
      event_log.delete();
      log_events = 1'b1;
      fork
        reset_block(4 + stim_range(StreamTest, 10));
        begin
          // Read a register from the cycle after the release
          @(posedge rst_no);
          @(negedge clk_i);
          u_apb.read_reg(RegId, data, slverr);
          apb_done = cycle;
        end
        begin
          wait_cycles(2);
          for (int gid = 0; gid < Threads; gid++) begin
            dv_req_t item;
            item = empty_item();
            item.core = gid / ThreadsPerCore;
            item.thread = gid % ThreadsPerCore;
            item.req = make_req(OP_LOAD, line_addr((SharedBase >> OffsetW) + gid % 4, gid % 8),
                                8'hff, '0);
            item.req.thread = ThreadW'(gid % ThreadsPerCore);
            script[gid].push_front(item);
            first_accept[gid] = -1;
          end
        end
        begin
          // Watch the readies from the release until one rises. Wait for the reset's edges
          // rather than its level: a level wait on the reset made Verilator miss the
          // synchronizer's asynchronous clear in the same step, so the ports stayed ready
          // for a cycle of the reset.
          ready_seen = -1;
          @(negedge rst_no);
          @(posedge rst_no);
          while (ready_seen < 0) begin
            @(posedge clk_i);
            if (u_dut.l1_core_req_ready_o != '0) ready_seen = cycle;
            if (cycle - reset_release_cycle > l2_sweep_cycles + 100) break;
          end
        end
      join
      delay = ready_seen - reset_release_cycle;
      expect_true(delay == low, $sformatf(
                  "the core ports became ready %0d cycles after the reset release, expected %0d",
                  delay, low));
      wait_cycles(2 * ThreadsPerCore);
      for (int core = 0; core < NumCores; core++) begin
        longint first;
        first = -1;
        for (int thread = 0; thread < ThreadsPerCore; thread++) begin
          longint taken;
          taken = first_accept[core*ThreadsPerCore+thread];
          if ((taken >= 0) && ((first < 0) || (taken < first))) first = taken;
        end
        expect_true(first == ready_seen, $sformatf(
                    "core %0d offered loads from the release, took the first at %0d, ready rose at %0d",
                    core, first, ready_seen));
      end
      // Every line is I after the reset, so the first load of each thread is served by an MSHR.
      // Take only a perform at or after the accept. The log is started in the step of a rising
      // edge, so a monitor that runs later in that step logs the performs of the cycle before
      // the reset, and the tags are reused from 0 after it.
      wait_cycles(400);
      for (int gid = 0; gid < Threads; gid++) begin
        longint unsigned line;
        log_rec_t performed;
        performed.cycle = -1;
        line = (SharedBase >> OffsetW) + gid % 4;
        foreach (event_log[index]) begin
          if ((event_log[index].kind == LogAccept) && (event_log[index].gid == gid) &&
              (event_log[index].line == line) && (event_log[index].cycle >= reset_release_cycle)) begin
            performed = perform_of(gid, event_log[index].tag, line, event_log[index].cycle);
            break;
          end
        end
        expect_true(from_line_buffer(performed), $sformatf(
                    "thread %0d's first load of line 0x%0x after the reset performed at %0d from %s",
                    gid, line, performed.cycle, (performed.cycle < 0) ? "nowhere" :
                    performed.perf.src.name()));
      end
      log_events = 1'b0;
      wait (apb_done >= 0);
      expect_true((apb_done >= ready_seen) && (data == header("TSD_ID_VALUE")) && !slverr,
                  $sformatf("an APB read from the release ended at %0d with 0x%08x, the cores were ready at %0d",
                            apb_done, data, ready_seen));
      stale = 0;
      foreach (event_log[index]) begin
        stale += (event_log[index].kind == LogPerfRecord) &&
                 (event_log[index].cycle < reset_release_cycle);
      end
      $display("[%0d] reset %0d released at %0d, ready at %0d, first request taken at %0d, %0d performs logged from before the reset",
               cycle, round, reset_release_cycle, ready_seen, first_accept[0], stale);
    end
  endtask

  // Line with this tag in one L2 slice (bank in the two low bits, set above them)
  function automatic longint unsigned l2_slice_line(longint unsigned slice, longint unsigned tag);
    return (tag << 10) | (slice ^ (l2_index_fold(tag, 8) << 2) ^ l2_index_fold(tag, 2));
  endfunction

  // Reset while BackInvalidates wait in the L2's memory-side queue
  task automatic test_reset_binv();
    localparam int unsigned CrowdSlices = 8;
    localparam int unsigned PerThread = 24;
    localparam longint unsigned CrowdTag = 64'h2000;
    longint unsigned slices[CrowdSlices];
    logic [ApbDataW-1:0] data;
    logic slverr;
    int unsigned resets_with_one;
    int unsigned resets_with_two;
    longint unsigned broadcasts_before;

    if (!build_l2) $fatal(1, "test reset_binv needs the L2 build");
    slices = '{10'h040, 10'h041, 10'h042, 10'h043, 10'h180, 10'h181, 10'h182, 10'h183};
    resets_with_one = 0;
    resets_with_two = 0;

    for (int round = 0; round < 3; round++) begin
      longint started;
      longint history[$];
      int unsigned queued;
      int unsigned delay;
      int unsigned length;

      // Crowd two sets of every bank with lines the L1s keep, a third of them stored to
      for (int gid = 0; gid < Threads; gid++) begin
        for (int index = 0; index < PerThread; index++) begin
          longint unsigned line;
          line = l2_slice_line(slices[(gid + index) % CrowdSlices],
                               CrowdTag + round * 64'h400 + index * Threads + gid);
          if (stim_range(StreamTest, 2) == 0) begin
            int unsigned word;
            word = stim_range(StreamTest, WordsPerLine - 1);
            push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                        OP_STORE, line_addr(line, word), 8'hff, stim_dword(StreamTest)));
          end else begin
            push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                        OP_LOAD, line_addr(line, stim_range(StreamTest, WordsPerLine - 1)), 8'hff, '0));
          end
        end
      end

      // Wait into the traffic, then for a full queue of BackInvalidates not yet granted, or
      // after 1,500 cycles for one
      broadcasts_before = back_broadcasts;
      delay = 200 + stim_range(StreamTest, 400);
      started = cycle;
      history.delete();
      @(negedge clk_i);
      forever begin
        history.push_back(back_broadcasts);
        if (history.size() > 101) void'(history.pop_front());
        if (cycle - started >= delay) begin
          if (back_queued_now > 1) break;
          if ((back_queued_now > 0) && (cycle - started >= delay + 1500)) break;
          if (all_idle() || (cycle - started > delay + 20000)) break;
        end
        @(negedge clk_i);
      end
      queued = back_queued_now;
      expect_true(queued > 0, $sformatf(
                  "round %0d: no BackInvalidate waited in the L2's queue within %0d cycles",
                  round, cycle - started - delay));
      if (queued > 0) resets_with_one++;
      if (queued > 1) resets_with_two++;

      // Assert the reset in this cycle and offer a load on every thread from the release
      $display("%s", $sformatf({"[%0d] reset %0d asserted with %0d BackInvalidates queued, ",
                                "%0d broadcast in the last %0d cycles, %0d in the round, ",
                                "%0d requests outstanding"}, cycle, round, queued,
                               back_broadcasts - history[0], history.size() - 1,
                               back_broadcasts - broadcasts_before, thread_outstanding.sum()));
      length = 4 + stim_range(StreamTest, 10);
      rst_no = 1'b0;
      fork
        begin
          wait_cycles(length);
          @(negedge clk_i);
          rst_no = 1'b1;
          reset_release_cycle = cycle + 1;
        end
        begin
          wait_cycles(2);
          for (int gid = 0; gid < Threads; gid++) begin
            dv_req_t item;
            item = empty_item();
            item.core = gid / ThreadsPerCore;
            item.thread = gid % ThreadsPerCore;
            item.req = make_req(OP_LOAD, line_addr(l2_slice_line(
                                slices[gid % CrowdSlices], CrowdTag + round * 64'h400 + gid)),
                                8'hff, '0);
            item.req.thread = ThreadW'(gid % ThreadsPerCore);
            script[gid].push_front(item);
            first_accept[gid] = -1;
          end
          drive_unready = 1'b1;
        end
        begin
          @(posedge rst_no);
          @(negedge clk_i);
          u_apb.read_reg('0, data, slverr);
        end
      join

      // The cores and the APB wait for the L2 sweep, then go on as before the reset
      wait_cycles(40 + l2_sweep_cycles);
      drive_unready = 1'b0;
      expect_true(!slverr && (data == header("TSD_ID_VALUE")), $sformatf(
                  "the APB read of ID after reset %0d answered 0x%08x slverr %0d", round, data,
                  slverr));
      for (int gid = 0; gid < Threads; gid++) begin
        expect_true(first_accept[gid] >= reset_release_cycle, $sformatf(
                    "thread %0d took no request within the wait after reset %0d", gid, round));
      end
      $display("[%0d] reset %0d released at cycle %0d, first request taken at cycle %0d", cycle,
               round, reset_release_cycle, first_accept[0]);
    end

    // The emptied queue takes new BackInvalidates once the crowded sets fill again
    wait_idle("traffic after the last reset");
    broadcasts_before = back_broadcasts;
    for (int gid = 0; gid < Threads; gid++) begin
      for (int index = 0; index < PerThread; index++) begin
        push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                    OP_LOAD, line_addr(l2_slice_line(slices[(gid + index) % CrowdSlices],
                                                     CrowdTag + 64'h1000 + index * Threads + gid)),
                    8'hff, '0));
      end
    end
    wait_idle("crowded sets after the resets");
    expect_true(back_broadcasts > broadcasts_before, $sformatf(
                "no BackInvalidate was broadcast after the resets (%0d before them)",
                broadcasts_before));
    $display("%s", $sformatf({"reset_binv: %0d of 3 resets with a BackInvalidate queued, %0d ",
                              "with two, %0d BackInvalidates broadcast after the last reset"},
                             resets_with_one, resets_with_two,
                             back_broadcasts - broadcasts_before));
  endtask
