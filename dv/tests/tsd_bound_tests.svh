  // L1 waits of the response-time bound under contention

  task automatic report_bound_waits();
    for (int core = 0; core < NumCores; core++) begin
      $display("%s", $sformatf({"bound: L1 %0d install waits %0d, re-waits %0d, most by one ",
                                "request %0d (bound %0d), claims %0d, passes held off %0d"},
                               core, install_waits[core], install_rewaits[core],
                               install_waits_most[core],
                               tsd_bus_fabric_bound_pkg::ChainInstallWaits,
                               install_claims[core], install_held_off[core]));
      $display("%s", $sformatf({"bound: L1 %0d refusals after an install wait %0d, install waits ",
                                "after a refusal %0d, most MSHR waits by one request %0d (bound ",
                                "%0d), claims kept %0d, kept holders woken by an allocation %0d"}, core,
                               chain_refusals[core], chain_rewaits[core], refusals_most[core],
                               tsd_bus_fabric_bound_pkg::ChainMshrWaits, claims_kept[core],
                               claim_wakes[core]));
      $display("%s", $sformatf({"bound: L1 %0d own kills %0d, retries behind other grants %0d, ",
                                "most grants ahead of a waiting entry %0d (bound %0d)"}, core,
                               bus_kills[core], bus_retries_behind[core], bus_ahead_most[core],
                               tsd_bus_fabric_bound_pkg::L1EntriesAhead));
      $display("%s", $sformatf({"bound: L1 %0d MSHR waits %0d, waiters passed over %0d, most ",
                                "MSHRs taken ahead of a waiter %0d (bound %0d)"}, core,
                               mshr_waits[core], mshr_passovers[core], mshr_overtaken_most[core],
                               tsd_pipe_pkg::QueueSlots + SbEntries));
    end
  endtask

  function automatic int unsigned total_of(int unsigned counts[MaxCores]);
    int unsigned total = 0;
    for (int core = 0; core < NumCores; core++) total += counts[core];
    return total;
  endfunction

  // Check every L1 against the bound of each wait
  task automatic check_bound_waits();
    for (int core = 0; core < NumCores; core++) begin
      expect_true(install_waits_most[core] <= tsd_bus_fabric_bound_pkg::ChainInstallWaits,
                  $sformatf("L1 %0d: a request waited for %0d installs, more than %0d", core,
                            install_waits_most[core],
                            tsd_bus_fabric_bound_pkg::ChainInstallWaits));
      expect_true(refusals_most[core] <= tsd_bus_fabric_bound_pkg::ChainMshrWaits, $sformatf(
                  "L1 %0d: a request waited for a free MSHR %0d times, more than %0d", core,
                  refusals_most[core], tsd_bus_fabric_bound_pkg::ChainMshrWaits));
      expect_true(bus_ahead_most[core] <= tsd_bus_fabric_bound_pkg::L1EntriesAhead, $sformatf(
                  "L1 %0d: %0d grants went ahead of a waiting entry, more than %0d", core,
                  bus_ahead_most[core], tsd_bus_fabric_bound_pkg::L1EntriesAhead));
      expect_true(mshr_overtaken_most[core] <= tsd_pipe_pkg::QueueSlots + SbEntries, $sformatf(
                  "L1 %0d: %0d MSHRs were taken ahead of a waiter, more than %0d", core,
                  mshr_overtaken_most[core], tsd_pipe_pkg::QueueSlots + SbEntries));
    end
  endtask

  // Every thread of every core loads and stores one line at a time, so each L1 has more
  // waiters for the line's install than an MSHR takes targets
  task automatic test_bound_install();
    steady_memory();
    for (int round = 0; round < 24; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 3000 + round;
      for (int gid = 0; gid < Threads; gid++) begin
        for (int k = 0; k < 2 * tsd_pipe_pkg::QueueDepth; k++) begin
          int unsigned word;
          word = (gid + k) % WordsPerLine;
          if ((k + round) % 3 == 0) begin
            push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                        OP_STORE, line_addr(line, word), 8'hff, stim_dword(StreamTest)));
          end else begin
            push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                        OP_LOAD, line_addr(line, word), 8'hff, '0));
          end
        end
      end
      wait_idle($sformatf("round %0d on line 0x%0x", round, line));
    end
    report_bound_waits();
    check_bound_waits();
    expect_true(total_of(install_waits) > 0, "no pass waited for an install");
    expect_true(total_of(install_claims) > 0, "no install handed a claim to its waiters");
    expect_true(total_of(install_held_off) > 0, "no pass was held off a claimed line");
    expect_true(total_of(install_rewaits) > 0, "no request waited for a second install");
  endtask

  // Two threads of every core stream read misses to fill the MSHRs, while the other two load
  // and store a hot line at a time, so that passes waiting for the hot line's install are also
  // refused an MSHR, then wait for an install again
  task automatic test_bound_chain();
    axi_fixed = 1'b1;
    for (int gid = 0; gid < Threads; gid++) begin
      if (gid % ThreadsPerCore < 2) begin
        gen_mode[gid] = GenStream;
        random_left[gid] = 1_000_000;
      end
    end
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 3100 + round;
      for (int gid = 0; gid < Threads; gid++) begin
        if (gid % ThreadsPerCore < 2) continue;
        for (int k = 0; k < 2 * tsd_pipe_pkg::QueueDepth; k++) begin
          int unsigned word;
          word = (gid + k) % WordsPerLine;
          if ((k + round) % 2 == 0) begin
            push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                        OP_STORE, line_addr(line, word), 8'hff, stim_dword(StreamTest)));
          end else begin
            push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                        OP_LOAD, line_addr(line, word), 8'hff, '0));
          end
        end
      end
      $display("bound_chain: round %0d on line 0x%0x", round, line);
      for (int gid = 0; gid < Threads; gid++) begin
        if (gid % ThreadsPerCore < 2) continue;
        last_activity = cycle;
        while ((script[gid].size() > 0) || thread_has_item[gid] || (thread_outstanding[gid] > 0))
        begin
          @(posedge clk_i);
          if (errors > 0) $fatal(1, "[%0d] round %0d: stopped at the first error", cycle, round);
          if (cycle - last_activity > watchdog_cycles) begin
            $fatal(1, "[%0d] watchdog: round %0d: no request taken and no response for %0d cycles",
                   cycle, round, watchdog_cycles);
          end
        end
      end
    end
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
    wait_idle("read streams");
    report_bound_waits();
    check_bound_waits();
    expect_true(total_of(chain_refusals) > 0, "no pass was refused an MSHR after an install wait");
    expect_true(total_of(chain_rewaits) > 0,
                "no pass waited for an install again after it was refused an MSHR");
  endtask

  // Random traffic on a few shared lines, so that requests of every L1 kill each other
  task automatic test_bound_retry();
    mix_shared_pct = 90;
    mix_set_pct = 0;
    start_random(ops);
    wait_idle("shared traffic");
    report_bound_waits();
    check_bound_waits();
    expect_true(total_of(bus_kills) > 0, "no request of an L1 was killed");
    expect_true(total_of(bus_retries_behind) > 0,
                "no killed entry waited behind another grant of its L1");
  endtask

  // Every thread streams read misses, so passes wait for a free MSHR in every L1
  task automatic test_bound_mshr();
    axi_fixed = 1'b1;
    if (build_l2) stream_skew = 1024 / Threads;
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenStream;
      random_left[gid] = 1_000_000;
    end
    wait_cycles(4000);
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
    wait_idle("read streams");
    report_bound_waits();
    check_bound_waits();
    expect_true(total_of(mshr_waits) > 0, "no pass waited for a free MSHR");
    expect_true(total_of(mshr_overtaken_most) > 0,
                "no MSHR was taken ahead of a waiting pass, so none waited behind another");
  endtask

  task automatic report_hot_rounds();
    $display("%s", $sformatf({"hot_line: %0d requests killed on a line conflict, %0d committed, ",
                              "%0d snarfed, %0d gone, %0d conflict kills, %0d order kills"},
                             hot_requests_killed, hot_requests_done, hot_snarfs,
                             hot_requests_gone, hot_conflict_kills, hot_order_kills));
    $display("%s", $sformatf({"hot_line: %0d rounds lost to other L1s, %0d of them to ",
                              "WriteBacks, %0d commits of the memory side on a waiting line"},
                             hot_passes, hot_wb_passes, hot_mem_passes));
    foreach (hot_round_counts[rounds]) begin
      $display("hot_line: %0d requests lost %0d rounds", hot_round_counts[rounds], rounds);
    end
    $display("hot_line: most rounds lost by one request %0d (bound %0d), %s", hot_rounds_most,
             tsd_bus_fabric_bound_pkg::kill_rounds(NumCores), hot_rounds_worst);
  endtask

  // Every thread stores to one line and runs AMOs on it, while the last thread of every other
  // core keeps loading it, so the line moves between the L1s with a queue of killed requests
  task automatic test_hot_line();
    longint unsigned line;
    line = (SharedBase >> OffsetW) + 3200;
    for (int gid = 0; gid < Threads; gid++) begin
      int unsigned core;
      int unsigned thread;
      core   = gid / ThreadsPerCore;
      thread = gid % ThreadsPerCore;
      for (int k = 0; k < ops; k++) begin
        int unsigned word;
        word = (gid + k) % WordsPerLine;
        if ((thread == ThreadsPerCore - 1) && (core % 2 == 1)) begin
          push_script(core, thread, make_req(OP_LOAD, line_addr(line, word), 8'hff, '0));
        end else if ((k + thread) % 3 == 0) begin
          push_script(core, thread, make_amo(AMO_ADD, line_addr(line, word), 8'hff,
                                             64'(gid + 1)));
        end else begin
          push_script(core, thread, make_req(OP_STORE, line_addr(line, word), 8'hff,
                                             stim_dword(StreamTest)));
        end
      end
    end
    wait_idle($sformatf("hot line 0x%0x", line));

    report_hot_rounds();
    report_bound_waits();
    check_bound_waits();
    expect_true(hot_rounds_most <= tsd_bus_fabric_bound_pkg::kill_rounds(NumCores), $sformatf(
                "a request lost %0d kill rounds on a line conflict, more than %0d",
                hot_rounds_most, tsd_bus_fabric_bound_pkg::kill_rounds(NumCores)));
    expect_true(hot_requests_done > 0, "no request killed on a line conflict committed");
    expect_true(hot_passes > 0, "no request lost its line to another L1 after its first kill");
    expect_true(hot_order_kills > 0, "the line order killed no request");
  endtask
