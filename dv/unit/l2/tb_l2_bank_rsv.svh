  // MSHR reservation against a slow retry

  int unsigned rsv_expires_seen;
  int unsigned rsv_sets_seen;

  // Count the reservation events of agent 0
  always @(posedge clk) begin
    if (rst_n && u_dut.u_lookup.u_rsv.expire[0]) rsv_expires_seen++;
    if (rst_n && u_dut.u_lookup.u_rsv.set[0]) rsv_sets_seen++;
  end

  // Broadcast one read with a fixed requester tag and wait for its commit
  task automatic read_once(int unsigned src, logic [SrcTagW-1:0] src_tag, longint unsigned line,
                           output bit killed, output bit bank_kill, output int tid_out);
    int tid;
    touch(line);
    while (line_busy[line]) @(posedge clk);
    tid = free_tid();
    while (tid < 0) begin
      @(posedge clk);
      tid = free_tid();
    end
    txns[tid] = '{tid: TxnIdW'(tid), src: src, src_tag: src_tag, cmd: CMD_READ_SHARED,
                  line: line, t: 0, tb_kill: 1'b0, bank_kill: 1'b0, owner: NoAgent,
                  done: 1'b0, killed: 1'b0, beats: 0, expect_words: zero_line(),
                  expect_poison: '{default: 1'b0}, expect_err: 1'b0, probe: 1'b0,
                  cancelled: 1'b0};
    tid_busy[tid] = 1'b1;
    line_busy[line] = 1'b1;
    snoop_queue.push_back(tid);

    // Wait for the commit
    while ((txns[tid].t == 0) || ((cycle < txns[tid].t + 5) && !txns[tid].killed)) begin
      @(posedge clk);
    end
    killed = txns[tid].killed;
    bank_kill = txns[tid].bank_kill;
    tid_out = tid;
  endtask

  // Keep every MSHR busy, let agent 0 be killed for want of one, and bring it back 300 cycles
  // later. The response-time bound lets a retry take up to the commit and a retry grant (5 + G,
  // over 600 cycles with two L1s), and counts on the reservation to keep an MSHR for it.
  task automatic test_rsv_return();
    int unsigned return_delay;
    int unsigned tries;
    localparam logic [SrcTagW-1:0] KeptTag = SrcTagW'(5);
    longint unsigned line;
    longint kill_cycle;
    bit killed;
    bit bank_kill;
    int tid;
    return_delay = 300;
    void'($value$plusargs("return_delay=%d", return_delay));

    // Fill the eight MSHRs and hold their reads
    axi_lat_lo = 4;
    axi_lat_hi = 8;
    hold_reads = 1'b1;
    for (int index = 0; index < L2Mshrs; index++) begin
      automatic int slot = index;
      fork
        begin
          int first_tid;
          issue(1 + slot % 3, CMD_READ_SHARED, bank_line(60 + slot, 3), first_tid);
        end
      join_none
    end
    repeat (100) @(posedge clk);
    checks++;
    if (reads.size() != L2Mshrs) begin
      fail($sformatf("%0d AXI reads open after eight misses, expected %0d", reads.size(),
                     L2Mshrs));
    end

    // Take agent 0's reservation
    line = bank_line(90, 3);
    read_once(0, KeptTag, line, killed, bank_kill, tid);
    kill_cycle = cycle;
    checks++;
    if (!bank_kill) fail("agent 0's miss was not killed with every MSHR busy");
    if (rsv_sets_seen == 0) fail("agent 0's kill took no MSHR reservation");
    $display("[%0d] rsv_return: agent 0 killed and reserved, back in %0d cycles", cycle,
             return_delay);

    // After the reservation expires, queue other misses and let the first eight fill
    while ((cycle < kill_cycle + 230) ||
           ((rsv_expires_seen == 0) && (cycle < kill_cycle + return_delay - 10))) begin
      @(posedge clk);
    end
    for (int index = 0; index < L2Mshrs; index++) begin
      automatic int slot = index;
      fork
        begin
          int other_tid;
          issue(1 + slot % 3, CMD_READ_SHARED, bank_line(100 + slot, 3), other_tid);
        end
      join_none
    end
    // Serve the held reads now and the new ones only after the retry, so the MSHRs that free
    // go to whoever asks first
    repeat (4) @(posedge clk);
    axi_lat_lo = 400;
    axi_lat_hi = 400;
    hold_reads = 1'b0;
    $display("[%0d] rsv_return: held reads released", cycle);

    // Return with the same tag and line, and retry as an L1 would for 40 cycles
    while (cycle < kill_cycle + return_delay) @(posedge clk);
    checks++;
    if (rsv_expires_seen == 0) begin
      $display("[%0d] rsv_return: agent 0's reservation still held", cycle);
    end else begin
      $display("[%0d] rsv_return: agent 0's reservation expired %0d times before its retry",
               cycle, rsv_expires_seen);
    end
    tries = 0;
    do begin
      read_once(0, KeptTag, line, killed, bank_kill, tid);
      tries++;
      if (killed) repeat (4) @(posedge clk);
    end while (killed && (cycle < kill_cycle + return_delay + 40));
    if (killed) begin
      fail($sformatf({"agent 0 came back %0d cycles after its kill and was killed %0d times ",
                      "for want of an MSHR, while the other agents' misses held all %0d"},
                     return_delay, tries, L2Mshrs));
    end
    $display("[%0d] rsv_return: retry %s after %0d tries, %0d AXI reads open", cycle,
             killed ? "still killed" : "committed", tries, reads.size());

    // Let everything finish
    axi_lat_lo = 4;
    axi_lat_hi = 40;
    wait fork;
    if (killed) issue(0, CMD_READ_SHARED, line, tid);
    drain();
  endtask

  // MSHR reservation whose request no longer needs an MSHR

  int unsigned rsv_stale_holds;
  int unsigned rsv_stale_kills;
  bit          rsv_stale_watch;

  // Count the cycles in which agent 0's reservation holds an MSHR after its request committed,
  // and the other agents' kills for want of an MSHR meanwhile
  always @(posedge clk) begin
    if (rst_n && rsv_stale_watch && u_dut.u_lookup.u_rsv.hold[0]) begin
      rsv_stale_holds++;
      if (u_dut.u_lookup.mshr_want_two && (u_dut.u_lookup.info_two.src != '0)) rsv_stale_kills++;
    end
  end

  // Agent 0 is killed for want of an MSHR, another agent fills the line, and agent 0's retry
  // hits. The retry commits without an MSHR, so the reservation is left behind it.
  task automatic test_rsv_stale();
    localparam logic [SrcTagW-1:0] KeptTag = SrcTagW'(5);
    longint unsigned line;
    longint unsigned other;
    longint kill_cycle;
    bit killed;
    bit bank_kill;
    int tid;
    int unsigned sets_before;

    // Fill the eight MSHRs and hold their reads
    axi_lat_lo = 4;
    axi_lat_hi = 8;
    hold_reads = 1'b1;
    for (int index = 0; index < L2Mshrs; index++) begin
      automatic int slot = index;
      fork
        begin
          int first_tid;
          issue(1 + slot % 3, CMD_READ_SHARED, bank_line(60 + slot, 4), first_tid);
        end
      join_none
    end
    repeat (100) @(posedge clk);

    // Take agent 0's reservation
    line = bank_line(90, 4);
    read_once(0, KeptTag, line, killed, bank_kill, tid);
    kill_cycle = cycle;
    checks++;
    if (!bank_kill || (rsv_sets_seen == 0)) fail("agent 0's miss took no MSHR reservation");
    $display("[%0d] rsv_stale: agent 0 killed and reserved", cycle);

    // Let agent 1 fill the line, then agent 0 hits it
    hold_reads = 1'b0;
    wait fork;
    issue(1, CMD_READ_SHARED, line, tid);
    drain();
    read_once(0, KeptTag, line, killed, bank_kill, tid);
    checks++;
    if (killed) fail("agent 0's retry of a line in the L2 was killed");
    rsv_stale_watch = 1'b1;
    $display("[%0d] rsv_stale: agent 0's retry hit %0d cycles after its kill, reservation %s",
             cycle, cycle - kill_cycle, u_dut.u_lookup.u_rsv.valid_q[0] ? "kept" : "gone");

    // Keep the other agents missing through the hold time, and let agent 0 miss once more
    sets_before = rsv_sets_seen;
    for (int index = 0; index < 24; index++) begin
      automatic int slot = index;
      fork
        begin
          int other_tid;
          issue(1 + slot % 3, CMD_READ_SHARED, bank_line(120 + slot, 4), other_tid);
        end
      join_none
      repeat (10) @(posedge clk);
    end
    wait fork;
    drain();
    rsv_stale_watch = 1'b0;
    $display("[%0d] rsv_stale: stale hold %0d cycles, %0d other kills for want of an MSHR then",
             cycle, rsv_stale_holds, rsv_stale_kills);
    checks++;
    if (rsv_stale_holds > 0) begin
      fail($sformatf({"agent 0's reservation held an MSHR for %0d cycles after its request ",
                      "had committed on a hit, and %0d other misses were killed meanwhile"},
                     rsv_stale_holds, rsv_stale_kills));
    end
    axi_lat_hi = 40;
  endtask
