  // L2 presence: event table, clean-eviction notices, MSHR presence and the victim choice

  l2_tag_t     tag_shadow[L2Sets][L2Ways];
  int unsigned notices_applied;
  int unsigned notices_cancelled;
  int unsigned notices_dropped;
  int unsigned notices_on_victim;
  int unsigned notices_on_fill;
  int unsigned snarf_commits;
  int unsigned victims_empty;
  int unsigned victims_beside_hit;
  longint      older_hit_cycle[L2Sets];
  int unsigned extra_line;

  // Follow the tag array through its write port
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < L2Sets; set++) older_hit_cycle[set] = -100;
    end else if (u_dut.sweep) begin
      for (int way = 0; way < L2Ways; way++) tag_shadow[u_dut.u_tags.sweep_set_q][way] = '0;
    end else if (u_dut.tag_wr_q.valid) begin
      tag_shadow[u_dut.tag_wr_q.set][u_dut.tag_wr_q.way] = u_dut.tag_wr_q.entry;
    end
  end

  // Count the presence events of the bank
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_lookup.u_commit.notice_to_array) notices_applied++;
      if (u_dut.u_lookup.notice_drop) notices_dropped++;
      if (((u_dut.u_lookup.notice_cancel & u_dut.u_lookup.notice_slot) != '0) ||
          (u_dut.u_lookup.notice_one_q && u_dut.u_lookup.cancel_one) ||
          (u_dut.u_lookup.stage_two_q.notice && u_dut.u_lookup.cancel_two) ||
          (u_dut.u_lookup.stage_three_q.notice && u_dut.u_lookup.cancel_three)) begin
        notices_cancelled++;
      end
      if (u_dut.mshr_notice.valid) begin
        for (int m = 0; m < L2Mshrs; m++) begin
          if (u_dut.mshr_hold[m].valid && u_dut.mshr_hold[m].open) begin
            if (u_dut.mshr_hold[m].victim_valid &&
                (u_dut.mshr_hold[m].victim_line == u_dut.mshr_notice.line)) notices_on_victim++;
            if (u_dut.mshr_hold[m].line == u_dut.mshr_notice.line) notices_on_fill++;
          end
        end
      end
      if (u_dut.u_lookup.u_commit.acts_four && commit.valid && !commit.killed &&
          (commit.cmd == CMD_READ_SHARED) && (commit.snarf != '0)) begin
        snarf_commits++;
      end
      if (u_dut.alloc.valid && (u_dut.alloc.kind == L2_MSHR_MISS) && u_dut.alloc.entry.valid &&
          (u_dut.alloc.entry.presence == '0)) begin
        victims_empty++;
      end

      // A victim picked while an older transaction of the pipeline hits its set
      if (u_dut.u_lookup.stage_four_q.info.valid && u_dut.u_lookup.stage_four_q.info.own &&
          u_dut.u_lookup.stage_four_q.hit) begin
        older_hit_cycle[u_dut.u_lookup.stage_four_q.info.set] = cycle;
      end
      if (u_dut.u_lookup.stage_three_q.victim_sel &&
          (cycle - older_hit_cycle[u_dut.u_lookup.stage_three_q.info.set] <= 2)) begin
        victims_beside_hit++;
      end
    end
  end

  // Presence of a line in the array, or in the MSHR that will write it
  function automatic bit [MaxCores-1:0] array_presence(longint unsigned line, output bit found);
    logic [L2SetW-1:0] set;
    set = l2_set_of(LineAddrW'(line));
    found = 1'b0;
    for (int way = 0; way < L2Ways; way++) begin
      if (tag_shadow[set][way].valid && (tag_shadow[set][way].tag == l2_tag_of(LineAddrW'(line)))) begin
        found = 1'b1;
        return tag_shadow[set][way].presence;
      end
    end
    return '0;
  endfunction

  function automatic bit [MaxCores-1:0] mshr_presence(longint unsigned line, output bit found);
    found = 1'b0;
    for (int m = 0; m < L2Mshrs; m++) begin
      if (u_dut.mshr_hold[m].valid && (u_dut.mshr_hold[m].line == line)) begin
        found = 1'b1;
        return u_dut.mshr_hold[m].presence;
      end
    end
    return '0;
  endfunction

  function automatic void expect_presence(longint unsigned line, bit [MaxCores-1:0] want,
                                          string why);
    bit found;
    bit [MaxCores-1:0] seen;
    seen = array_presence(line, found);
    checks++;
    if (!found) fail($sformatf("%s: line 0x%0x is not in the L2", why, line));
    else if (seen != want) begin
      fail($sformatf("%s: line 0x%0x has presence %b, expected %b", why, line, seen, want));
    end
  endfunction

  function automatic void expect_absent(longint unsigned line, string why);
    bit found;
    void'(array_presence(line, found));
    checks++;
    if (found) fail($sformatf("%s: line 0x%0x is still in the L2", why, line));
  endfunction

  // Every L1 that the model says holds a line must have its bit set
  function automatic void check_inclusion(string why);
    foreach (holders[line]) begin
      bit found_array;
      bit found_mshr;
      bit [MaxCores-1:0] bits;
      if (!own_line(line) || (holders[line] == '0)) continue;
      bits = array_presence(line, found_array) | mshr_presence(line, found_mshr);
      checks++;
      if ((MaxCores'(holders[line]) & ~bits) != '0) begin
        fail($sformatf("%s: L1s %b hold line 0x%0x, presence %b", why, holders[line], line, bits));
      end
    end
  endfunction

  function automatic void expect_count(int unsigned now, int unsigned seen_before, string what);
    checks++;
    if (now == seen_before) fail($sformatf("no %s seen", what));
  endfunction

  // A line of another bank, for a request that carries a notice
  function automatic longint unsigned other_line();
    extra_line++;
    return bank_line(190, 100 + extra_line) ^ 1;
  endfunction

  // The L1 drops a clean line, and its next miss carries the notice
  task automatic evict_clean(int unsigned src, longint unsigned line);
    int tid;
    holders[line][src] = 1'b0;
    issue(src, CMD_READ_SHARED, other_line(), tid, 1'b1, 1'b1, longint'(line));
  endtask

  // Queue one broadcast without waiting for it
  task automatic post(int unsigned src, bus_cmd_e cmd, longint unsigned line, output int tid_out,
                      input longint victim = -1, input bit [Agents-1:0] snarf = '0);
    int tid;
    touch(line);
    tid = free_tid();
    while (tid < 0) begin
      @(posedge clk);
      tid = free_tid();
    end
    txns[tid] = '{tid: TxnIdW'(tid), src: src, src_tag: SrcTagW'(src), cmd: cmd, line: line, t: 0,
                  tb_kill: 1'b0, bank_kill: 1'b0, owner: NoAgent, done: 1'b0, killed: 1'b0,
                  beats: 0, expect_words: zero_line(), expect_poison: '{default: 1'b0},
                  expect_err: 1'b0, probe: 1'b0, cancelled: 1'b0};
    txn_snarf[tid] = snarf;
    txn_victim_valid[tid] = victim >= 0;
    txn_victim_line[tid] = (victim >= 0) ? longint'(victim) : 0;
    tid_busy[tid] = 1'b1;
    line_busy[line] = 1'b1;
    snoop_queue.push_back(tid);
    tid_out = tid;
  endtask

  task automatic wait_commit(int tid, string what);
    while (!txns[tid].done && !txns[tid].killed && (txns[tid].t == 0 || cycle < txns[tid].t + 5)) begin
      @(posedge clk);
    end
    checks++;
    if (txns[tid].killed) fail($sformatf("%s was killed", what));
  endtask

  // Keep this bank's tag-read slot busy for a while with dataless broadcasts to absent lines
  task automatic post_fillers(int unsigned count);
    int tid;
    for (int index = 0; index < count; index++) begin
      post(3, CMD_CLEAN_SHARED, bank_line(191, 200 + extra_line * 16 + index), tid);
    end
    extra_line++;
  endtask

  task automatic wait_mshr_line(longint unsigned line, string what);
    bit found;
    int unsigned waited;
    waited = 0;
    void'(mshr_presence(line, found));
    while (!found && (waited < 500)) begin
      @(posedge clk);
      waited++;
      void'(mshr_presence(line, found));
    end
    checks++;
    if (!found) fail($sformatf("%s: no MSHR took line 0x%0x", what, line));
  endtask

  // The event table at commits that hit, and the incoming presence of a miss with a snarfer
  task automatic test_presence_events();
    longint unsigned line;
    longint unsigned fill;
    bit found;
    bit [MaxCores-1:0] bits;
    int tid;
    int unsigned snarfs_before;
    snarfs_before = snarf_commits;
    line = bank_line(170, 0);
    read_line(0, line);
    drain();
    expect_presence(line, 'b0001, "ReadShared miss");
    issue(1, CMD_READ_SHARED, line, tid, 1'b1, 1'b1, -1, 4'b0100);
    drain();
    expect_presence(line, 'b0111, "ReadShared hit with a snarfer");
    issue(3, CMD_READ_UNIQUE, line, tid);
    drain();
    expect_presence(line, 'b1000, "ReadUnique");
    issue(3, CMD_WRITE_BACK, line, tid);
    drain();
    expect_presence(line, 'b0000, "WriteBack");
    read_line(2, line);
    read_line(1, line);
    issue(1, CMD_UPGRADE, line, tid);
    drain();
    expect_presence(line, 'b0010, "Upgrade");
    issue(1, CMD_WRITE_BACK, line, tid);
    issue(0, CMD_MAKE_UNIQUE, line, tid);
    drain();
    expect_presence(line, 'b0001, "MakeUnique");
    issue(2, CMD_CLEAN_SHARED, line, tid);
    drain();
    expect_presence(line, 'b0001, "CleanShared");
    issue(1, CMD_CLEAN_INVALID, line, tid);
    drain();
    expect_absent(line, "CleanInvalid");

    // The incoming line's presence waits in its MSHR until the fill installs it
    fill = bank_line(170, 1);
    hold_reads = 1'b1;
    fork
      issue(1, CMD_READ_SHARED, fill, tid, 1'b1, 1'b1, -1, 4'b1000);
    join_none
    wait_mshr_line(fill, "miss with a snarfer");
    repeat (10) @(posedge clk);
    bits = mshr_presence(fill, found);
    checks++;
    if (bits != 'b1010) fail($sformatf("MSHR of line 0x%0x holds presence %b, expected 1010", fill, bits));
    expect_absent(fill, "line being filled");
    hold_reads = 1'b0;
    wait fork;
    drain();
    expect_presence(fill, 'b1010, "fill with a snarfer");
    expect_count(snarf_commits, snarfs_before, "commit with a snarfer");
    check_inclusion("events");
  endtask

  // Notices: applied, cancelled in the queue by the L1's own read and by its snarf, dropped
  task automatic test_notices();
    longint unsigned line;
    longint unsigned dropped[5];
    int unsigned seen_before;
    int unsigned left;
    int tid;
    int carrier;
    int retake;

    // A notice carried by a request to another bank clears the bit in this one
    seen_before = notices_applied;
    line = bank_line(171, 0);
    read_line(0, line);
    read_line(1, line);
    expect_presence(line, 'b0011, "two readers");
    evict_clean(0, line);
    drain();
    expect_presence(line, 'b0010, "notice of L1 0");
    expect_count(notices_applied, seen_before, "notice applied to the array");

    // The L1 reads the line again while its notice waits behind a busy tag-read slot
    seen_before = notices_cancelled;
    line = bank_line(172, 0);
    read_line(0, line);
    read_line(2, line);
    holders[line][0] = 1'b0;
    post(0, CMD_READ_SHARED, other_line(), carrier, longint'(line));
    post(0, CMD_READ_SHARED, line, retake);
    post_fillers(12);
    wait_commit(carrier, "request with a notice");
    wait_commit(retake, "read that takes the line again");
    drain();
    expect_presence(line, 'b0101, "notice cancelled by the L1's own read");
    expect_count(notices_cancelled, seen_before, "notice cancelled by a later read");

    // Another L1's ReadShared that the evicting L1 snarfs cancels it too
    seen_before = notices_cancelled;
    line = bank_line(172, 1);
    read_line(0, line);
    read_line(2, line);
    holders[line][0] = 1'b0;
    post(0, CMD_READ_SHARED, other_line(), carrier, longint'(line));
    post(1, CMD_READ_SHARED, line, retake, -1, 4'b0001);
    post_fillers(12);
    wait_commit(carrier, "request with a notice");
    wait_commit(retake, "read with a snarfer");
    drain();
    expect_presence(line, 'b0111, "notice cancelled by a snarf");
    expect_count(notices_cancelled, seen_before, "notice cancelled by a snarf");

    // Five notices while the slot stays busy: four wait, the fifth is dropped and its bit stays
    seen_before = notices_dropped;
    foreach (dropped[index]) begin
      dropped[index] = bank_line(174, index);
      read_line(0, dropped[index]);
    end
    foreach (dropped[index]) begin
      holders[dropped[index]][0] = 1'b0;
      post(0, CMD_READ_SHARED, other_line(), carrier, longint'(dropped[index]));
    end
    post_fillers(14);
    drain();
    checks++;
    if (notices_dropped != seen_before + 1) begin
      fail($sformatf("%0d notices dropped, expected 1", notices_dropped - seen_before));
    end
    left = 0;
    foreach (dropped[index]) begin
      bit found;
      bit [MaxCores-1:0] bits;
      bits = array_presence(dropped[index], found);
      if (bits != '0) left++;
    end
    checks++;
    if (left != 1) fail($sformatf("%0d lines kept the bit of a dropped notice, expected 1", left));
    check_inclusion("notices");
  endtask

  // Fill a set with lines that L1s hold, one reader each
  task automatic fill_set(int unsigned set, int unsigned first_tag = 0);
    for (int way = 0; way < L2Ways; way++) read_line(way % Agents, bank_line(set, first_tag + way));
    drain();
  endtask

  // Notices for an MSHR's victim and for its incoming line
  task automatic test_notices_mshr();
    longint unsigned miss;
    longint unsigned victim;
    int unsigned holder;
    int unsigned victim_before;
    int unsigned fill_before;
    int unsigned binv_before;
    bit found;
    bit [MaxCores-1:0] bits;
    bit [MaxCores-1:0] victim_bits;
    int tid;

    // The victim's notice changes neither the array nor the incoming line's presence
    victim_before = notices_on_victim;
    fill_set(175);
    miss = bank_line(175, L2Ways);
    hold_reads = 1'b1;
    hold_requests = 1'b1;
    fork
      issue(2, CMD_READ_SHARED, miss, tid);
    join_none
    wait_mshr_line(miss, "miss into a full set");
    victim = 0;
    for (int m = 0; m < L2Mshrs; m++) begin
      if (u_dut.mshr_hold[m].valid && (u_dut.mshr_hold[m].line == miss)) victim = u_dut.mshr_hold[m].victim_line;
    end
    holder = 0;
    for (int agent = 0; agent < Agents; agent++) if (holders[victim][agent]) holder = agent;
    victim_bits = array_presence(victim, found);
    binv_before = binv_of.exists(victim) ? binv_of[victim] : 0;
    evict_clean(holder, victim);
    repeat (20) @(posedge clk);
    expect_count(notices_on_victim, victim_before, "notice applied to an MSHR's victim");
    checks++;
    bits = array_presence(victim, found);
    if (!found || (bits != victim_bits)) begin
      fail($sformatf("the victim's notice changed the array entry of line 0x%0x", victim));
    end
    bits = mshr_presence(miss, found);
    if (bits != 'b0100) fail($sformatf("incoming presence %b after the victim's notice", bits));
    hold_requests = 1'b0;
    repeat (100) @(posedge clk);
    hold_reads = 1'b0;
    wait fork;
    drain();
    expect_presence(miss, 'b0100, "fill after a notice and BackInvalidate of the victim");
    expect_absent(victim, "victim after the fill");
    checks++;
    if (count_of(binv_of, victim) != binv_before + 1)
      fail($sformatf("victim 0x%0x got %0d BackInvalidates", victim, count_of(binv_of, victim) - binv_before));

    // A notice for the line being filled clears the bit in the incoming presence
    fill_before = notices_on_fill;
    miss = bank_line(175, L2Ways + 1);
    hold_reads = 1'b1;
    fork
      issue(1, CMD_READ_SHARED, miss, tid, 1'b1, 1'b1, -1, 4'b0100);
    join_none
    wait_mshr_line(miss, "miss with a snarfer");
    while (holders[miss] != 4'b0110) @(posedge clk);
    evict_clean(2, miss);
    repeat (10) @(posedge clk);
    expect_count(notices_on_fill, fill_before, "notice applied to a line being filled");
    bits = mshr_presence(miss, found);
    checks++;
    if (bits != 'b0010) fail($sformatf("incoming presence %b after the snarfer's notice", bits));
    hold_reads = 1'b0;
    wait fork;
    drain();
    expect_presence(miss, 'b0010, "fill after a notice of the line");
    check_inclusion("notices to MSHRs");
  endtask

  // The victim is an invalid way, then empty presence clean, then empty presence dirty, then any
  task automatic test_victim_choice();
    longint unsigned clean_line;
    longint unsigned dirty_line;
    int unsigned binv_before;
    int unsigned writes_before;
    int unsigned empty_before;
    int tid;
    empty_before = victims_empty;
    clean_line = bank_line(176, 3);
    dirty_line = bank_line(176, 5);
    for (int way = 0; way < L2Ways; way++) begin
      if (way == 5) begin
        read_line(1, dirty_line, 1'b1);
        issue(1, CMD_WRITE_BACK, dirty_line, tid);
      end else begin
        read_line(way % Agents, bank_line(176, way));
      end
    end
    evict_clean(3, clean_line);
    drain();
    expect_presence(clean_line, 'b0000, "clean line after its notice");
    expect_presence(dirty_line, 'b0000, "dirty line after its WriteBack");
    binv_before = binv_count;
    writes_before = axi_writes;
    read_line(0, bank_line(176, L2Ways));
    drain();
    expect_absent(clean_line, "clean line with empty presence");
    checks++;
    if ((binv_count != binv_before) || (axi_writes != writes_before))
      fail("the clean victim with empty presence cost a BackInvalidate or a write");
    read_line(0, bank_line(176, L2Ways + 1));
    drain();
    expect_absent(dirty_line, "dirty line with empty presence");
    checks++;
    if ((binv_count != binv_before) || (axi_writes != writes_before + 1))
      fail("the dirty victim with empty presence was not written back alone");
    read_line(0, bank_line(176, L2Ways + 2));
    drain();
    checks++;
    if (binv_count != binv_before + 1) fail("a victim with presence got no BackInvalidate");
    expect_count(victims_empty, empty_before, "victim with empty presence");
    check_inclusion("victim choice");
  endtask

  // An older hit on the only way with empty presence keeps the younger miss off it
  task automatic test_victim_older_hit();
    longint unsigned quiet;
    longint unsigned miss;
    int unsigned binv_before;
    int unsigned beside_before;
    int hit;
    int missed;
    beside_before = victims_beside_hit;
    fill_set(177);
    quiet = bank_line(177, 7);
    evict_clean(7 % Agents, quiet);
    drain();
    expect_presence(quiet, 'b0000, "line with empty presence");
    binv_before = binv_count;
    miss = bank_line(177, L2Ways);
    post(2, CMD_READ_SHARED, quiet, hit);
    post(3, CMD_READ_SHARED, miss, missed);
    wait_commit(hit, "hit on the line with empty presence");
    wait_commit(missed, "miss right behind it");
    drain();
    expect_presence(quiet, 'b0100, "line hit right ahead of a miss");
    expect_presence(miss, 'b1000, "miss right behind a hit");
    checks++;
    if (binv_count != binv_before + 1) fail("the miss behind the hit took no way with presence");
    expect_count(victims_beside_hit, beside_before, "victim choice beside an older hit");
    check_inclusion("older hit");
  endtask

  // A flush walk sends a BackInvalidate only for lines with presence
  task automatic test_walk_presence();
    longint unsigned empty;
    longint unsigned held;
    int unsigned reads_before;
    empty = bank_line(178, 0);
    held = bank_line(178, 1);
    read_line(0, empty);
    read_line(1, held);
    evict_clean(0, empty);
    drain();
    binv_of[empty] = 0;
    binv_of[held] = 0;
    run_walk(MAINT_FLUSH, "flush with an empty presence");
    checks++;
    if (count_of(binv_of, empty) != 0) fail("flush walk sent a BackInvalidate of a line with empty presence");
    if (count_of(binv_of, held) != 1) fail("flush walk sent no BackInvalidate of a line with presence");
    reads_before = axi_reads_of[empty];
    read_line(2, empty);
    expect_axi_reads(empty, reads_before + 1, "read after the flush removed a line with empty presence");
    drain();
  endtask

  task automatic test_presence();
    int unsigned errors_before;
    errors_before = errors;
    test_presence_events();
    finish_phase("presence_events", errors_before);
    errors_before = errors;
    test_notices();
    finish_phase("notices", errors_before);
    errors_before = errors;
    test_notices_mshr();
    finish_phase("notices_mshr", errors_before);
    errors_before = errors;
    test_victim_choice();
    finish_phase("victim_choice", errors_before);
    errors_before = errors;
    test_victim_older_hit();
    finish_phase("victim_older_hit", errors_before);
    errors_before = errors;
    test_walk_presence();
    finish_phase("walk_presence", errors_before);
    $display("[%0d] presence: %0d notices applied, %0d cancelled, %0d dropped, %0d on victims, %0d on fills",
             cycle, notices_applied, notices_cancelled, notices_dropped, notices_on_victim,
             notices_on_fill);
    $display("[%0d] presence: %0d commits with snarfers, %0d victims with empty presence, %0d beside an older hit",
             cycle, snarf_commits, victims_empty, victims_beside_hit);
  endtask
