  // Print the memory-side and ID waits of the run so far
  task automatic report_waits();
    for (int source = 0; source < tsd_wait_pkg::RsvSources; source++) begin
      if (tsd_wait_pkg::want_kills[source] == 0 && tsd_wait_pkg::rsv_made[source] == 0) continue;
      $display("%s", $sformatf({"waits: %s: %0d kills for want of one (%0d to hold it for a ",
                                "reservation), %0d reservations, %0d taken, %0d ended with ",
                                "their request served otherwise (%0d of them left by a request ",
                                "that ended without a commit), %0d dropped, longest %0d ",
                                "cycles"}, tsd_wait_pkg::source_name(source),
                                tsd_wait_pkg::want_kills[source], tsd_wait_pkg::hold_kills[source],
                                tsd_wait_pkg::rsv_made[source], tsd_wait_pkg::rsv_taken[source],
                                tsd_wait_pkg::rsv_gone[source], tsd_wait_pkg::rsv_ended[source],
                                tsd_wait_pkg::rsv_expired[source],
                                tsd_wait_pkg::rsv_longest[source]));
      $display("%s", $sformatf({"waits: %s: %0d reservations handed on to an older killed ",
                                "request, at most %0d reservations of the own L1 passed one ",
                                "waiting request (bound %0d)"}, tsd_wait_pkg::source_name(source),
                                tsd_wait_pkg::rsv_handed[source],
                                tsd_wait_pkg::rsv_passed_most[source],
                                tsd_bus_fabric_bound_pkg::RsvAhead));
      $display("%s", $sformatf({"waits: %s: %0d requests killed again for want of one after ",
                                "they took one, %0d of them ahead of a later kill of their L1"},
                                tsd_wait_pkg::source_name(source),
                                tsd_wait_pkg::rsv_rewaits[source],
                                tsd_wait_pkg::rsv_rewaits_kept[source]));
      $display("%s", $sformatf({"waits: %s: %0d held requests killed with a free one left to ",
                                "older held reservations"}, tsd_wait_pkg::source_name(source),
                                tsd_wait_pkg::rsv_deferred[source]));
      $display("%s", $sformatf({"waits: %s: %0d kills of another request of an L1 that held a ",
                                "reservation, longest %0d cycles from such a kill to the end ",
                                "of a reservation not taken"}, tsd_wait_pkg::source_name(source),
                                tsd_wait_pkg::rsv_blocked[source],
                                tsd_wait_pkg::rsv_blocked_longest[source]));
      for (int agent = 0; agent < MaxCores; agent++) begin
        if (tsd_wait_pkg::rsv_held[source][agent]) begin
          $display("waits: %s: reservation of %s still held", tsd_wait_pkg::source_name(source),
                   tsd_wait_pkg::rsv_held_text[source][agent]);
        end
      end
    end
    $display("%s", $sformatf({"waits: at most %0d of %0d IDs in use, %0d cycles without a ",
                              "free ID while a request waited, longest stretch %0d, most ",
                              "inside one wait %0d (bound %0d)"}, tsd_wait_pkg::id_busy_most,
                              TxnIds, tsd_wait_pkg::id_stall_cycles,
                              tsd_wait_pkg::id_stall_longest, tsd_wait_pkg::id_stall_in_wait,
                              tsd_bus_fabric_bound_pkg::id_wait(
                                  NumCores, tsd_bus_fabric_bound_pkg::mem_grants(build_l2))));
    $display("%s", $sformatf({"waits: the most IDs in use, %0d, in cycle %0d, after %0d, %0d ",
                              "and %0d in use 48, 32 and 16 cycles before"},
                              tsd_wait_pkg::id_busy_most, tsd_wait_pkg::id_busy_most_cycle,
                              tsd_wait_pkg::id_busy_before[2], tsd_wait_pkg::id_busy_before[1],
                              tsd_wait_pkg::id_busy_before[0]));
  endtask

  // Report the reservations dropped because their requester moved on to another line
  task automatic report_rsv_gone();
    int unsigned gone = 0;
    for (int source = 0; source < tsd_wait_pkg::RsvSources; source++) begin
      gone += tsd_wait_pkg::rsv_gone[source];
    end
    $display("waits: %0d reservations dropped because their requester asked for another line",
             gone);
    if ($test$plusargs("expect_rsv_gone")) begin
      expect_true(gone > 0, "no reservation was dropped for a requester that moved on");
    end
  endtask

  // Every core streams read misses against a slow memory, so the memory port's read slots or
  // the L2 MSHRs run out and killed requests take reservations. With +mem_wait_shared the odd
  // thread of every core streams the same lines as that thread of the other cores, so that
  // reserved reads snarf and end without a commit of their own.
  task automatic test_mem_wait();
    int unsigned window;
    int unsigned first;
    int unsigned last;
    int unsigned want;
    int unsigned holds;
    int unsigned taken;
    int unsigned ended;
    int unsigned blocked;
    int unsigned handed;
    int unsigned kept;
    int unsigned deferred;
    axi_fixed = 1'b1;
    axi_fixed_latency = 300;
    window = 6000;
    stream_shared = $test$plusargs("mem_wait_shared");
    stream_shared_store = $test$plusargs("mem_wait_store");
    if (build_l2) stream_skew = 1024 / Threads;
    tsd_wait_pkg::clear_counts();
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenStream;
      random_left[gid] = 1_000_000;
    end
    wait_cycles(window);
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
    wait_idle("stream against a slow memory");
    report_waits();

    // Require kills, holds and taken reservations where this build reserves
    first = build_l2 ? tsd_wait_pkg::RsvL2Base : tsd_wait_pkg::RsvMemRead;
    last  = build_l2 ? tsd_wait_pkg::RsvSources - 1 : tsd_wait_pkg::RsvMemRead;
    want    = 0;
    holds   = 0;
    taken   = 0;
    ended   = 0;
    blocked = 0;
    handed  = 0;
    kept    = 0;
    deferred = 0;
    for (int source = first; source <= last; source++) begin
      want += tsd_wait_pkg::want_kills[source];
      holds += tsd_wait_pkg::hold_kills[source];
      taken += tsd_wait_pkg::rsv_taken[source];
      ended += tsd_wait_pkg::rsv_ended[source];
      blocked += tsd_wait_pkg::rsv_blocked[source];
      handed += tsd_wait_pkg::rsv_handed[source];
      kept += tsd_wait_pkg::rsv_rewaits_kept[source];
      deferred += tsd_wait_pkg::rsv_deferred[source];
    end
    expect_true(want > 0, "no request was killed for want of a slot");
    expect_true(holds > 0, "no request was killed to hold a slot for a reservation");
    expect_true(taken > 0, "no reservation was taken by its requester");
    $display("[%0d] mem_wait: %0d reservations handed on to an older killed request", cycle,
             handed);
    if ($test$plusargs("expect_rsv_handed")) begin
      expect_true(handed > 0, "no reservation was handed on to an older killed request");
    end
    $display("[%0d] mem_wait: %0d second waits kept their place ahead of a later kill", cycle,
             kept);
    if ($test$plusargs("expect_rsv_kept")) begin
      expect_true(kept > 0, "no second wait kept its place ahead of a later kill of its L1");
    end
    $display("[%0d] mem_wait: %0d held requests left a free slot to older held reservations",
             cycle, deferred);
    if ($test$plusargs("expect_rsv_deferred")) begin
      expect_true(deferred > 0, "no held request left a free slot to an older held reservation");
    end
    if (stream_shared && !stream_shared_store) begin
      $display("[%0d] mem_wait: %0d reservations ended after their request ended without a %s",
               cycle, ended, $sformatf("commit, %0d kills held off by a reservation of the own L1",
                                       blocked));
      expect_true(ended > 0, "no reservation ended after its request ended without a commit");
      expect_true(blocked > 0, "no request was killed while its L1 held a reservation");
    end
  endtask

  // Every core cleans its own dirty lines while the memory answers writes slowly, so the memory
  // port's write slots run out and the killed CleanShareds take write reservations
  task automatic test_mem_wait_write();
    localparam int unsigned LinesPerThread = 8;
    localparam int unsigned WriteLatency = 300;
    atomics_built = 1'b1;
    axi_fixed = 1'b0;
    axi_lat_min = 4 * WriteLatency;
    axi_lat_max = 4 * WriteLatency;
    axi_ready_pct = 100;

    // Dirty private lines in every thread, one set each
    $display("[%0d] mem_wait_write: %0d stores a thread", cycle, LinesPerThread);
    for (int gid = 0; gid < Threads; gid++) begin
      for (int index = 0; index < LinesPerThread; index++) begin
        push_op(gid / ThreadsPerCore, gid % ThreadsPerCore, OP_STORE, warm_line(gid, index), 0,
                stim_dword(StreamTest));
      end
    end
    wait_idle("stores to private lines");

    // Clean them all at once
    $display("[%0d] mem_wait_write: %0d cleans a thread", cycle, LinesPerThread);
    tsd_wait_pkg::clear_counts();
    for (int gid = 0; gid < Threads; gid++) begin
      for (int index = 0; index < LinesPerThread; index++) begin
        push_op(gid / ThreadsPerCore, gid % ThreadsPerCore, OP_CBO_CLEAN, warm_line(gid, index),
                0);
      end
    end
    wait_idle("cleans against slow writes");
    report_waits();

    expect_true(tsd_wait_pkg::want_kills[tsd_wait_pkg::RsvMemWrite] > 0,
                "no write was killed for want of a slot");
    expect_true(tsd_wait_pkg::rsv_made[tsd_wait_pkg::RsvMemWrite] > 0,
                "no write reservation was made");
    expect_true(tsd_wait_pkg::rsv_taken[tsd_wait_pkg::RsvMemWrite] > 0,
                "no write reservation was taken by its requester");
  endtask

  // Every thread stores to lines of one set against a slow memory, so that each miss evicts a
  // dirty line and reads, WriteBacks and read kills hold transaction IDs at the same time
  task automatic test_id_wait();
    localparam int unsigned StoresPerThread = 48;
    longint unsigned line;
    axi_fixed = 1'b1;
    axi_fixed_latency = 300;
    tsd_wait_pkg::clear_counts();
    $display("[%0d] id_wait: %0d stores a thread, one set each", cycle, StoresPerThread);
    for (int gid = 0; gid < Threads; gid++) begin
      for (int index = 0; index < StoresPerThread; index++) begin
        line = (StreamBase >> OffsetW) + (longint'(gid) << 14) + index * Sets +
               (gid % ThreadsPerCore);
        push_op(gid / ThreadsPerCore, gid % ThreadsPerCore, OP_STORE, line, 0,
                stim_dword(StreamTest));
      end
    end
    wait_idle("stores with evictions against a slow memory");

    // Drain the store buffers before the report, because a store is answered before its miss
    // reaches the bus and a drain still waiting would show its reservation as held
    for (int gid = 0; gid < Threads; gid++) begin
      push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_fence(4'b0011, 4'b0011));
    end
    wait_idle("fences after the stores");
    report_waits();

    // Require more IDs in use than the memory side has read slots, so that WriteBacks and kills
    // held IDs beside every long read
    expect_true(tsd_wait_pkg::id_busy_most > (1 << AxiIdW), $sformatf(
                "at most %0d IDs were in use, no more than the %0d read slots",
                tsd_wait_pkg::id_busy_most, 1 << AxiIdW));
  endtask

  // Line of one thread in one set, apart from the lines of every other thread
  function automatic longint unsigned id_full_line(int unsigned gid, int unsigned set,
                                                   int unsigned way);
    return (StreamBase >> OffsetW) + (longint'(gid) << 14) + way * Sets + set;
  endfunction

  // Wait until a count of the memory model reaches a value, or fail after a limit
  task automatic id_full_wait(string what, int unsigned limit, ref int unsigned count,
                              input int unsigned want);
    int unsigned waited;
    waited = 0;
    while ((count < want) && (waited < limit)) begin
      @(posedge clk_i);
      waited++;
    end
    $display("[%0d] id_full: %s: %0d of %0d after %0d cycles", cycle, what, count, want, waited);
    expect_true(count >= want, $sformatf("id_full: %s: only %0d of %0d", what, count, want));
  endtask

  // Try to hold every transaction ID at once. In every core thread 0 cleans dirty lines and
  // threads 2 and 3 miss in full sets of dirty lines. The memory holds the write responses of
  // the first cleans, so every write slot stays busy, and then the data of the misses, so every
  // read slot does and those 32 IDs stay busy. The WriteBacks of the victims that the misses
  // evict are killed for want of a write slot and wait in their entries. The write responses
  // then return one a cycle, and the WriteBacks and the cleans queued behind the first ones
  // are granted back to back while their lines queue on the response channel.
  task automatic test_id_full();
    localparam int unsigned Slots = 1 << AxiIdW;
    localparam int unsigned SetsPerThread = Sets / ThreadsPerCore;
    localparam int unsigned HeldCleans = Slots / MaxCores;
    localparam int unsigned Cleans = 8;
    int unsigned core;
    int unsigned thread;
    int unsigned first;
    atomics_built = 1'b1;
    axi_fixed = 1'b1;
    axi_fixed_latency = 20;

    // Dirty four full sets in every thread
    $display("[%0d] id_full: dirty lines in every thread", cycle);
    for (int gid = 0; gid < Threads; gid++) begin
      core   = gid / ThreadsPerCore;
      thread = gid % ThreadsPerCore;
      first  = thread * SetsPerThread;
      for (int set = 0; set < 4; set++) begin
        for (int way = 0; way < Ways; way++) begin
          push_op(core, thread, OP_STORE, id_full_line(gid, first + set, way), 0,
                  stim_dword(StreamTest));
        end
      end
      push_script(core, thread, make_fence(4'b0011, 4'b0011));
    end
    wait_idle("dirty lines");
    tsd_wait_pkg::clear_counts();

    // Fill the write slots with cleans whose responses the memory holds
    axi_hold_bresp = 1'b1;
    for (int core_index = 0; core_index < NumCores; core_index++) begin
      for (int index = 0; index < HeldCleans; index++) begin
        push_op(core_index, 0, OP_CBO_CLEAN,
                id_full_line(core_index * ThreadsPerCore, index / Ways, index % Ways), 0);
      end
    end
    id_full_wait("write responses held", 4000, axi_bresp_waiting, Slots);

    // Fill the read slots with misses whose data the memory holds, each evicting a dirty line
    axi_hold_reads = 1'b1;
    for (int gid = 0; gid < Threads; gid++) begin
      core   = gid / ThreadsPerCore;
      thread = gid % ThreadsPerCore;
      if (thread < 2) continue;
      for (int set = 0; set < 2; set++) begin
        push_op(core, thread, OP_STORE, id_full_line(gid, thread * SetsPerThread + set, Ways), 0,
                stim_dword(StreamTest));
      end
    end
    id_full_wait("reads held", 4000, axi_reads_waiting, Slots);
    wait_cycles(200);
    $display("[%0d] id_full: %0d IDs busy with the reads held", cycle, tsd_wait_pkg::id_busy_most);

    // Queue more cleans in threads 0 and 1, then return the write responses
    for (int gid = 0; gid < Threads; gid++) begin
      core   = gid / ThreadsPerCore;
      thread = gid % ThreadsPerCore;
      if (thread >= 2) continue;
      for (int index = (thread == 0) ? HeldCleans : 0; index < Cleans; index++) begin
        push_op(core, thread, OP_CBO_CLEAN,
                id_full_line(gid, thread * SetsPerThread + index / Ways, index % Ways), 0);
      end
    end
    axi_hold_bresp = 1'b0;
    wait_cycles(400);
    $display("[%0d] id_full: at most %0d IDs busy before the reads return", cycle,
             tsd_wait_pkg::id_busy_most);

    // Return the reads
    axi_hold_reads = 1'b0;
    wait_idle("held reads and cleans");
    report_waits();
    $display("[%0d] id_full: %0d cycles with every ID busy, in %0d stretches", cycle,
             tsd_wait_pkg::id_full_cycles, tsd_wait_pkg::id_full_stretches);
    expect_true(tsd_wait_pkg::id_busy_most == TxnIds, $sformatf(
                "at most %0d of %0d IDs were busy at once", tsd_wait_pkg::id_busy_most, TxnIds));
    expect_true(tsd_wait_pkg::id_full_cycles > 0, "no cycle had every ID busy");
  endtask
