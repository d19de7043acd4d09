// L1 directed and random tests

// Basic misses, hits and stores from all threads
task automatic test_smoke();
  line_t a;
  line_t b;
  a = make_line(1, 3);
  b = make_line(2, 3);
  $display("[l1] smoke: misses from two threads");
  load(0, addr_of(a, 0));
  load(1, addr_of(b, 5));
  wait_idle();
  $display("[l1] smoke: store and reload");
  store(2, addr_of(a, 1), 64'h0123_4567_89ab_cdef);
  load(2, addr_of(a, 1));
  load(3, addr_of(a, 1));
  store(3, addr_of(b, 2, 4), 64'hdead_beef_0000_0000, 8'hf0);
  load(3, addr_of(b, 2));
  drain();
  for (int t = 0; t < ThreadsPerCore; t++) load(t, addr_of(a, 1));
  drain();
endtask

// Load hits answer exactly three cycles after acceptance
task automatic test_hit_latency();
  line_t lines[$];
  for (int i = 0; i < 4; i++) lines.push_back(make_line(16 + i, 10 + i));
  warm(lines);
  $display("[l1] hit latency: spaced hits");
  for (int i = 0; i < 16; i++) begin
    load(i % ThreadsPerCore, addr_of(lines[i%4], i % 8), 3);
    tick(6);
  end
  wait_idle();
  $display("[l1] hit latency: back-to-back hits from four threads");
  for (int i = 0; i < 32; i++) load(i % ThreadsPerCore, addr_of(lines[(i/4)%4], i % 8), 3);
  wait_idle();
  drain();
endtask

// Hits from one thread proceed while other threads' misses wait on memory
task automatic test_hit_under_miss();
  line_t hot;
  int    hits_under_miss;
  hot = make_line(40, 20);
  warm('{hot});
  cfg_mem_latency_min = 150;
  cfg_mem_latency_max = 200;
  $display("[l1] hit under miss: three threads miss, thread 3 hits");
  for (int t = 0; t < 3; t++) begin
    for (int i = 0; i < 2; i++) load(t, addr_of(make_line(100 + t * 4 + i, 30 + t * 2 + i), 0));
  end
  tick(20);
  hits_under_miss = 0;
  for (int i = 0; i < 24; i++) begin
    int misses;
    misses = u_core.outstanding_count();
    load(3, addr_of(hot, i % 8), 3);
    tick(2);
    if (misses >= 3) hits_under_miss++;
  end
  check(hits_under_miss >= 20, $sformatf(
        "only %0d hits were issued under outstanding misses", hits_under_miss));
  wait_idle();
  cfg_mem_latency_min = 8;
  cfg_mem_latency_max = 24;
  drain();
endtask

// More misses than MSHRs replay and wake up
task automatic test_mshr_full();
  cfg_mem_latency_min = 60;
  cfg_mem_latency_max = 120;
  $display("[l1] mshr full: 24 distinct misses from four threads");
  for (int i = 0; i < 24; i++)
    load(i % ThreadsPerCore, addr_of(make_line(200 + i, i * 5 % Sets), i % 8));
  wait_idle();
  check(stat_max_open >= Mshrs, $sformatf("at most %0d misses were ordered at once", stat_max_open
        ));
  $display("[l1] mshr full: stores to 12 more lines behind the loads");
  for (int i = 0; i < 12; i++) begin
    store(i % ThreadsPerCore, addr_of(make_line(300 + i, i * 7 % Sets), 3), random_word());
    load((i + 1) % ThreadsPerCore, addr_of(make_line(300 + i, i * 7 % Sets), 3));
  end
  drain();
  cfg_mem_latency_min = 8;
  cfg_mem_latency_max = 24;
endtask

// Loads and stores that meet on one bank and one set
task automatic test_bank_conflict();
  line_t lines[$];
  for (int i = 0; i < 4; i++) lines.push_back(make_line(50 + i, 7));
  warm(lines, 1'b1);
  $display("[l1] bank conflict: same bank, then alternating banks");
  for (int i = 0; i < 40; i++) begin
    int word;
    word = (i % 2 == 0) ? (i / 2) % 4 : 4 + (i / 2) % 4;
    if (i % 3 == 0) store(i % ThreadsPerCore, addr_of(lines[i%4], i % 4), random_word());
    else load(i % ThreadsPerCore, addr_of(lines[i%4], word));
  end
  wait_idle();
  for (int i = 0; i < 40; i++) load(i % ThreadsPerCore, addr_of(lines[i%4], (i % 2) * 4 + i % 4));
  drain();
endtask

// Filling one set past its ways evicts clean and dirty victims
task automatic test_evict();
  line_t lines[$];
  for (int i = 0; i < 10; i++) lines.push_back(make_line(500 + i, 42));
  $display("[l1] evict: ten lines into one set, odd ones dirty");
  foreach (lines[i]) begin
    if (i % 2 == 1) store(i % ThreadsPerCore, addr_of(lines[i], i % 8), random_word());
    else load(i % ThreadsPerCore, addr_of(lines[i], 0));
    fence(i % ThreadsPerCore);
    wait_idle();
  end
  drain();
  $display("[l1] evict: read every line back");
  foreach (lines[i]) begin
    for (int w = 0; w < 8; w++) load(w % ThreadsPerCore, addr_of(lines[i], w));
  end
  drain();
  check(stat_l1_writebacks >= 2, $sformatf("only %0d writebacks seen", stat_l1_writebacks));
endtask

// Remote reads of a line while a thread streams stores to it
task automatic test_supply_store_stream();
  line_t line;
  line = make_line(600, 64);
  warm('{line}, 1'b1);
  $display("[l1] supply during stores: ReadShared and ReadUnique against a store stream");
  for (int round = 0; round < 12; round++) begin
    for (int i = 0; i < 8; i++) begin
      store(0, addr_of(line, i), random_word());
      if (i % 3 == 0) load(1, addr_of(line, i));
    end
    tick(4 + round);
    remote_request(1 + round % 6, (round % 3 == 2) ? CMD_READ_UNIQUE : CMD_READ_SHARED, line);
    tick(10);
  end
  wait_remote();
  drain();
  load(2, addr_of(line, 0));
  drain();
endtask

// Back-to-back passes to one set from every thread
task automatic test_same_set();
  line_t lines[$];
  for (int i = 0; i < 4; i++) lines.push_back(make_line(700 + i, 99));
  warm(lines);
  $display("[l1] same set: back-to-back loads and stores to four ways");
  for (int i = 0; i < 64; i++) begin
    if (i % 4 == 1) store(i % ThreadsPerCore, addr_of(lines[(i/4)%4], i % 8), random_word());
    else load(i % ThreadsPerCore, addr_of(lines[i%4], (i * 3) % 8));
  end
  wait_idle();
  $display("[l1] same set: a fifth line forces a victim under traffic");
  for (int i = 0; i < 32; i++) begin
    load(i % ThreadsPerCore, addr_of(lines[i%4], i % 8));
    if (i == 8) store(3, addr_of(make_line(704, 99), 0), random_word());
  end
  drain();
endtask

// Load new lines into a set until a dirty line leaves for the writeback buffer
task automatic evict_dirty(input line_t victim, input int first_tag, input model_wb_e wanted);
  for (int i = 0; i < 12 && wb_of(victim) == WB_NONE; i++) begin
    load(i % ThreadsPerCore, addr_of(make_line(first_tag + i, int'(set_of_line(victim))), 0));
    for (int k = 0; k < 300 && wb_of(victim) == WB_NONE && !u_core.idle(); k++) tick();
  end
  for (int k = 0; k < 2000 && wb_of(victim) != wanted; k++) tick();
endtask

// Remote requests meeting a dirty victim before and after its WriteBack is ordered
task automatic test_wb_snoop();
  line_t       x;
  line_t       y;
  int unsigned supplies;
  int unsigned kills;
  x = make_line(800, 77);
  y = make_line(801, 78);
  $display("[l1] writeback snoop: victim not yet ordered meets ReadShared then ReadUnique");
  warm('{x}, 1'b1);
  cfg_hold_l1_writeback = 1'b1;
  evict_dirty(x, 810, WB_UNORDERED);
  check(wb_of(x) == WB_UNORDERED, "dirty victim never asked for a WriteBack");
  supplies = stat_l1_supplies;
  remote_request(2, CMD_READ_SHARED, x);
  wait_remote();
  tick(30);
  remote_request(3, CMD_READ_UNIQUE, x);
  wait_remote();
  tick(30);
  check(stat_l1_supplies >= supplies + 2, "the victim did not supply both remote reads");
  cfg_hold_l1_writeback = 1'b0;
  wait_idle();
  $display("[l1] writeback snoop: ordered WriteBack kills until its completion");
  warm('{y}, 1'b1);
  cfg_hold_cmpl = 1'b1;
  evict_dirty(y, 830, WB_ORDERED);
  check(wb_of(y) == WB_ORDERED, "WriteBack of the dirty victim was never ordered");
  kills = stat_l1_kills;
  remote_request(4, CMD_READ_SHARED, y);
  tick(60);
  check(stat_l1_kills > kills,
        "no request was killed while the WriteBack waited for its completion");
  cfg_hold_cmpl = 1'b0;
  wait_remote();
  load(0, addr_of(y, 0));
  drain();
endtask

// A remote CleanInvalid takes a dirty line, and this cache misses on it before the completion
task automatic test_clean_refetch();
  line_t       x;
  int unsigned kills;
  int          waited;
  x = make_line(990, 55);
  $display("[l1] clean refetch: remote CleanInvalid of a dirty line, then a store to it");
  warm('{x}, 1'b1);
  check(state_of(x) == MS_M, $sformatf("line held %s, expected M", state_of(x).name()));

  // Hold this cache's beats so that memory stays stale while the store misses
  cfg_beat_ready_pct = 0;
  kills = stat_cbo_wait_kills;
  remote_request(2, CMD_CLEAN_INVALID, x);
  waited = 0;
  while (state_of(x) != MS_I && waited < 200) begin
    tick();
    waited++;
  end
  check(state_of(x) == MS_I, "the remote CleanInvalid never committed");
  store(0, addr_of(x, 3), random_word());
  tick(80);
  $display("[l1] clean refetch: %0d requests killed while the CleanInvalid waited",
           stat_cbo_wait_kills - kills);
  check(stat_cbo_wait_kills > kills,
        "no request of this cache was killed while the remote CleanInvalid waited");

  // Release the beats and read the line back
  cfg_beat_ready_pct = 100;
  drain();
  load(1, addr_of(x, 3));
  load(2, addr_of(x, 0));
  drain();
endtask

// A remote request meets this cache's MSHR between its commit and its install
task automatic test_dr01();
  line_t       x;
  int unsigned kills;
  x = make_line(900, 55);
  $display("[l1] commit to install: store miss, data held back, remote ReadShared");
  cfg_hold_mem_data = 1'b1;
  store(0, addr_of(x, 2), 64'h1111_2222_3333_4444);
  fence(0);
  for (int i = 0; i < 400 && !strict_kill(x); i++) tick();
  check(strict_kill(x), "ReadUnique for the store miss never committed");
  kills = stat_l1_kills;
  remote_request(5, CMD_READ_SHARED, x);
  tick(80);
  check(stat_l1_kills > kills, "the remote read was not killed between commit and install");
  cfg_hold_mem_data = 1'b0;
  wait_remote();
  wait_idle();
  $display("[l1] commit to install: load miss, remote ReadUnique in the gap");
  x = make_line(901, 56);
  cfg_hold_mem_data = 1'b1;
  load(1, addr_of(x, 0));
  for (int i = 0; i < 400 && !strict_kill(x); i++) tick();
  remote_request(6, CMD_READ_UNIQUE, x);
  tick(60);
  cfg_hold_mem_data = 1'b0;
  wait_remote();
  load(1, addr_of(x, 0));
  drain();
endtask

// Loads and stores of every thread merge into one pending write miss
task automatic test_merge();
  line_t x;
  x = make_line(990, 66);
  $display("[l1] merge: store miss, then loads and stores of other threads to the same line");
  cfg_hold_mem_data = 1'b1;
  store(0, addr_of(x, 0), 64'h0a0a_0a0a_0a0a_0a0a);
  tick(4);
  load(1, addr_of(x, 0));
  load(2, addr_of(x, 1));
  store(3, addr_of(x, 2), 64'h3333_3333_3333_3333, 8'h0f);
  load(0, addr_of(x, 0));
  tick(60);
  cfg_hold_mem_data = 1'b0;
  wait_idle();
  for (int t = 0; t < ThreadsPerCore; t++) load(t, addr_of(x, t));
  drain();
endtask

// A fill with an error answers every merged load with ERROR and drops merged stores
task automatic test_fill_error();
  line_t x;
  line_t y;
  x = make_line(960, 21);
  y = make_line(961, 22);
  $display("[l1] fill error: four merged loads");
  error_lines.push_back(x);
  cfg_mem_latency_min = 60;
  cfg_mem_latency_max = 60;
  for (int t = 0; t < ThreadsPerCore; t++)
    u_core.push(t, OP_LOAD, addr_of(x, t), 8'hff, '0, -1, 1'b1);
  wait_idle();
  $display("[l1] fill error: store dropped, next fence answers ERROR");
  error_lines.push_back(y);
  store(1, addr_of(y, 3), 64'h5555_aaaa_5555_aaaa);
  u_core.push(1, OP_FENCE, '0, '0, '0, -1, 1'b1);
  wait_idle();
  check(stat_dropped_stores == 1, $sformatf("%0d stores dropped, expected 1", stat_dropped_stores));
  begin
    int drops;
    drops = 0;
    foreach (error_events[i]) begin
      if (error_events[i].kind == ERR_STORE_DROP && line_of(error_events[i].addr) == y) drops++;
    end
    check(drops == 1, $sformatf("%0d store-drop events logged for line %h, expected 1", drops, y));
  end
  error_lines.delete();
  cfg_mem_latency_min = 8;
  cfg_mem_latency_max = 24;
  fence(1);
  load(2, addr_of(x, 0));
  load(2, addr_of(y, 3));
  drain();
endtask

// A waiting read miss completes from another cache's ReadShared response
task automatic test_snarf();
  line_t x;
  x = make_line(970, 33);
  $display("[l1] snarf: read miss held off the bus while a remote ReadShared commits");
  cfg_hold_l1_reads = 1'b1;
  load(0, addr_of(x, 4));
  load(1, addr_of(x, 5));
  tick(20);
  remote_request(3, CMD_READ_SHARED, x);
  wait_remote();
  tick(100);
  cfg_hold_l1_reads = 1'b0;
  drain();
  check(stat_snarfs == 1, $sformatf("%0d snarfs seen, expected 1", stat_snarfs));
  check(stat_snarf_wires == 1, $sformatf("%0d snarf wires seen, expected 1", stat_snarf_wires));
endtask

// An Upgrade loses its line to a remote invalidation before its commit
task automatic test_upgrade_race();
  line_t x;
  x = make_line(980, 44);
  $display("[l1] upgrade race: line held shared, store, remote Upgrade wins");
  remote_request(2, CMD_READ_SHARED, x);
  wait_remote();
  tick(20);
  load(0, addr_of(x, 0));
  drain();
  check(state_of(x) == MS_S, $sformatf("line held %s, expected S", state_of(x).name()));
  cfg_hold_l1_reads = 1'b1;
  store(1, addr_of(x, 1), 64'h7777_0000_7777_0000);
  fence(1);
  tick(30);
  remote_request(2, CMD_UPGRADE, x);
  wait_remote();
  tick(20);
  cfg_hold_l1_reads = 1'b0;
  drain();
  load(3, addr_of(x, 1));
  drain();
endtask

// A store merges after the grant of a ReadShared that then installs S, so an Upgrade follows
task automatic test_store_after_grant();
  line_t x;
  bit    seen;
  x = make_line(1400, 88);
  $display("[l1] store after grant: another agent keeps an O copy, store merges in the window");
  remote_request(2, CMD_READ_UNIQUE, x);
  wait_remote();
  tick(20);
  remote_request(3, CMD_READ_SHARED, x);
  wait_remote();
  tick(20);
  cfg_hold_remote_data = 1'b1;
  load(0, addr_of(x, 0));
  seen = 1'b0;
  for (int i = 0; i < 400 && !seen; i++) begin
    @(posedge clk);
    seen = bus_l1_grant && bus_l1_snoop.line == x && bus_l1_snoop.cmd == CMD_READ_SHARED;
  end
  check(seen, "the ReadShared for the load miss was never granted");
  store(1, addr_of(x, 1), 64'h4444_5555_6666_7777);
  tick(40);
  cfg_hold_remote_data = 1'b0;
  drain();
  check(
      own_commits[x].size() >= 2 && own_commits[x][0] == CMD_READ_SHARED &&
        own_commits[x][own_commits[x].size() - 1] == CMD_UPGRADE,
      "the line was not filled shared and then upgraded");
  load(2, addr_of(x, 1));
  drain();
endtask

// Stores to a modified line meet remote requests at every offset inside the window
task automatic test_store_vs_snoop_window();
  line_t x;
  x = make_line(1410, 89);
  $display("[l1] store against snoop window: offsets 0 to 15, ReadShared and ReadUnique");
  for (int offset = 0; offset < 16; offset++) begin
    store(offset % ThreadsPerCore, addr_of(x, offset % 8), random_word());
    fence(offset % ThreadsPerCore);
    wait_idle();
    tick(10);
    store(0, addr_of(x, 0), random_word());
    store(0, addr_of(x, 1), random_word());
    tick(offset);
    remote_request(2 + offset % 5, (offset % 2 == 0) ? CMD_READ_SHARED : CMD_READ_UNIQUE, x);
    store(1, addr_of(x, 2), random_word());
    wait_remote();
    drain();
    load(3, addr_of(x, 0));
  end
  drain();
endtask

// Line-buffer responses and copy-outs are served within their bounds under a stream of hits
task automatic test_starvation();
  line_t hot[$];
  line_t dirty;
  for (int i = 0; i < 4; i++) hot.push_back(make_line(1420 + i, 90 + i));
  dirty = make_line(1430, 95);
  warm(hot);
  warm('{dirty}, 1'b1);
  max_supply_delay = 0;
  max_line_buffer_delay = 0;
  $display("[l1] starvation: bank-0 hits from every thread, misses and a remote read wait");
  for (int n = 0; n < 600; n++) begin
    for (int t = 0; t < ThreadsPerCore; t++) begin
      while (u_core.queue[t].size() < 3) begin
        int unsigned hot_index;
        hot_index = stim_range(StreamTest, 3);
        load(t, addr_of(hot[hot_index], stim_range(StreamTest, 3)));
      end
    end
    if (n % 100 == 20)
      load(n / 100 % ThreadsPerCore, addr_of(make_line(1440 + n / 100, 96), 1), -1);
    if (n % 100 == 50) remote_request(2, CMD_READ_SHARED, dirty);
    if (n % 100 == 80) begin
      store(3, addr_of(dirty, 0), random_word());
      fence(3);
    end
    tick();
  end
  u_core.flush();
  drain();
  $display("[l1] starvation: longest supply %0d cycles, longest line-buffer response %0d cycles",
           max_supply_delay, max_line_buffer_delay);
  check(max_supply_delay <= 16, $sformatf(
        "first supply beat %0d cycles after the commit, bound 16", max_supply_delay));
  check(max_line_buffer_delay <= 19, $sformatf(
        "line-buffer response %0d cycles after the fill, bound 19", max_line_buffer_delay));
endtask

// Keep threads 1 to 3 busy with load hits, which hold S3, and now and then a malformed store,
// whose error answer takes a turn of the local response register
task automatic keep_threads_busy(input line_t lines[$], inout int unsigned next_request);
  for (int t = 1; t < ThreadsPerCore; t++) begin
    while (u_core.queue[t].size() < 2) begin
      line_t line;
      line = lines[(t - 1) * 8 + next_request % 8];
      if (next_request % 4 == 3) begin
        u_core.push(t, OP_STORE, addr_of(line, 1), 8'b0000_0110, '1, -1, 1'b1);
      end else begin
        load(t, addr_of(line, next_request % 8));
      end
      next_request++;
    end
  end
endtask

// Older store acknowledgments in the high queue slots wait on a miss to their line, and once it
// answers they are ready beside younger stores of their thread that keep refilling the lower
// slots, while the other threads keep S3 and the local response register busy
task automatic test_local_order();
  localparam int unsigned MinPasses = 20;
  line_t       other          [$];
  line_t       own            [$];
  line_t       old_line;
  int unsigned next_own;
  int unsigned next_other;
  for (int i = 0; i < 24; i++) other.push_back(make_line(1530 + i, 40 + i));
  for (int i = 0; i < 8; i++) own.push_back(make_line(1510 + i, 24 + i));
  old_line = make_line(1520, 32);
  warm(other);
  warm(own, 1'b1);
  cfg_mem_latency_min = 200;
  cfg_mem_latency_max = 200;
  $display("[l1] local order: two stores behind a miss in the high slots, younger stores below");

  // Start the other threads
  next_other = 0;
  for (int n = 0; n < 40; n++) begin
    keep_threads_busy(other, next_other);
    tick();
  end

  // Queue a miss, a load that merges into it, and two stores to the same line
  watch_local(0, addr_of(old_line, 3));
  load(0, addr_of(old_line, 0));
  load(0, addr_of(old_line, 1));
  store(0, addr_of(old_line, 2), random_word());
  store(0, addr_of(old_line, 3), random_word());
  next_own = 0;

  // Refill thread 0 with younger stores to other lines
  for (int n = 0; n < 1000; n++) begin
    keep_threads_busy(other, next_other);
    while (u_core.queue[0].size() < 2) begin
      store(0, addr_of(own[next_own % own.size()], next_own % 8), random_word());
      next_own++;
    end
    tick();
    if (n % 250 == 249) begin
      $display("[l1] local order: %0d cycles, %0d younger stores, longest wait so far %0d", n + 1,
               next_own, worst_wait);
    end
  end
  u_core.flush();
  cfg_mem_latency_min = 8;
  cfg_mem_latency_max = 24;
  drain();
  watch_on = 1'b0;

  $display("[l1] local order: watched store in slot %0d answered %0d cycles after it was ready",
           watch_slot, watch_wait);
  $display("[l1] local order: it was passed over %0d times, %0d with a younger store ready",
           watch_passed, watch_younger_waiting);
  $display("[l1] local order: %0d local answers of thread 0, longest wait %0d cycles in slot %0d",
           local_answers, worst_wait, worst_slot);
  $display("[l1] local order: %0d register loads passed over a ready store beside a younger one",
           passes_beside_younger);
  $display("[l1] local order: %0d younger stores taken ahead of a ready older one, longest hold %0d",
           younger_taken, local_longest_hold);
  check(watch_slot == int'(tsd_pipe_pkg::QueueDepth) - 1, $sformatf(
        "watched store answered from slot %0d, not the top slot", watch_slot));
  check(watch_younger_waiting >= 1, "watched store never ready beside a younger ready store");
  check(passes_beside_younger >= MinPasses, $sformatf(
        "%0d register loads passed over a ready store beside a younger ready one, %0d wanted",
        passes_beside_younger, MinPasses));
  check(younger_taken == 0, $sformatf(
        "%0d younger stores taken ahead of a ready older one of their thread", younger_taken));
  check(watch_wait >= 0 && watch_wait <= longint'(tsd_pipe_pkg::LocalRspBound), $sformatf(
        "watched store answered %0d cycles after it was ready, bound %0d", watch_wait,
        tsd_pipe_pkg::LocalRspBound));
  check(worst_wait <= longint'(tsd_pipe_pkg::LocalRspBound), $sformatf(
        "a local response answered %0d cycles after it was ready, bound %0d", worst_wait,
        tsd_pipe_pkg::LocalRspBound));
  check(local_longest_hold <= tsd_pipe_pkg::LocalRspHold - 1, $sformatf(
        "a local response lost the port for %0d cycles, bound %0d", local_longest_hold,
        tsd_pipe_pkg::LocalRspHold - 1));
endtask

// A malformed request answers ERROR and changes nothing
task automatic test_malformed();
  line_t line;
  line = make_line(950, 12);
  warm('{line});
  $display("[l1] malformed: misaligned byte enables, bad sizes, unknown operation and function");
  error_events.delete();
  u_core.push(0, OP_STORE, addr_of(line, 1), 8'b0000_0110, '1, -1, 1'b1);
  u_core.push(1, OP_LOAD, addr_of(line, 1), 8'b0011_1000, '0, -1, 1'b1);
  u_core.push(2, OP_STORE, addr_of(line, 1), 8'b0000_0000, '0, -1, 1'b1);
  u_core.push(3, OP_AMO, addr_of(line, 1), 8'b0000_0011, '1, -1, 1'b1);
  u_core.push(0, OP_LR, addr_of(line, 1), 8'b0000_0001, '0, -1, 1'b1);
  u_core.push(1, OP_SC, addr_of(line, 1), 8'b1111_1100, '1, -1, 1'b1);
  u_core.push(2, core_op_e'(4'd12), addr_of(line, 1), 8'hff, '1, -1, 1'b1);
  u_core.push(3, OP_AMO, addr_of(line, 1), 8'hff, '1, -1, 1'b1, 1'b0, amo_fn_e'(4'd13));
  wait_idle();
  check(error_events.size() == 0, $sformatf(
        "%0d error events logged for malformed requests", error_events.size()));
  load(0, addr_of(line, 1));
  drain();
endtask

// Acceptance rate of a hit-dominated mix from four threads with eight misses outstanding
task automatic test_accept_rate();
  line_t       hot          [$];
  int unsigned accepted;
  int unsigned cycles;
  int unsigned miss_samples;
  int unsigned next_miss;
  real         rate;
  real         misses;
  for (int i = 0; i < 16; i++) hot.push_back(make_line(1200 + i, 60 + i));
  warm(hot, 1'b1);
  cfg_mem_latency_min = 200;
  cfg_mem_latency_max = 200;
  $display("[l1] accept rate: 70%% loads and 30%% stores to held lines, two misses per thread");
  next_miss = 0;
  for (int t = 0; t < ThreadsPerCore; t++) begin
    for (int k = 0; k < 2; k++) begin
      load(t, addr_of(make_line(1300 + next_miss, next_miss % Sets), 0));
      next_miss++;
    end
  end
  accepted = 0;
  cycles = 0;
  miss_samples = 0;
  for (int n = 0; n < 6000; n++) begin
    int unsigned accepted_before;
    int unsigned misses_now;
    for (int t = 0; t < ThreadsPerCore; t++) begin
      while (u_core.queue[t].size() < 4) begin
        line_t line;
        line = hot[stim_range(StreamTest, hot.size()-1)];
        if (stim_range(StreamTest, 99) < 70) load(t, addr_of(line, stim_range(StreamTest, 7)));
        else store(t, addr_of(line, stim_range(StreamTest, 7)), random_word());
      end
    end
    misses_now = 0;
    for (int t = 0; t < ThreadsPerCore; t++) begin
      outstanding_t row[int unsigned];
      int unsigned thread_misses;
      row = outstanding[t];
      thread_misses = 0;
      foreach (row[tag])
      if (row[tag].req.op == OP_LOAD && line_of(row[tag].req.addr) >= make_line(1300, 0))
        thread_misses++;
      misses_now += thread_misses;
      // Keep two misses of each thread outstanding
      if (thread_misses < 2 && !u_core.first_queued(t)) begin
        u_core.push(t, OP_LOAD, addr_of(make_line(1300 + next_miss, next_miss % Sets), 0), 8'hff,
                    '0, -1, 1'b0, 1'b1);
        next_miss++;
      end
    end
    accepted_before = stat_requests;
    tick();
    if (n >= 1000) begin
      accepted += stat_requests - accepted_before;
      cycles++;
      miss_samples += misses_now;
    end
  end
  rate   = real'(accepted) / real'(cycles);
  misses = real'(miss_samples) / real'(cycles);
  $display("[l1] accept rate: %0.3f per cycle over %0d cycles, %0.2f misses outstanding on average",
           rate, cycles, misses);
  check(misses >= 7.0, $sformatf("only %0.2f misses outstanding on average", misses));
  check(rate >= 0.9, $sformatf("accepted %0.3f requests per cycle, the target is 0.9", rate));
  u_core.flush();
  cfg_mem_latency_min = 8;
  cfg_mem_latency_max = 24;
  drain();
endtask

// Random mix of loads, stores and fences with remote traffic
task automatic random_mix(input int requests, input int line_count);
  line_t pool[$];
  for (int i = 0; i < line_count; i++) pool.push_back(make_line(1000 + i, (i % 4) * 17));
  hot_lines = pool;
  for (int n = 0; n < requests; n++) begin
    int                 thread;
    int                 pick;
    int                 size;
    line_t              line;
    logic  [PaddrW-1:0] addr;
    int unsigned        word;
    thread = stim_range(StreamTest, ThreadsPerCore - 1);
    line = pool[stim_range(StreamTest, pool.size()-1)];
    size = stim_range(StreamTest, 3);
    word = stim_range(StreamTest, 7);
    addr = addr_of(line, word, stim_range(StreamTest, 7));
    addr[2:0] = addr[2:0] & ~3'((1 << size) - 1);
    pick = stim_range(StreamTest, 99);
    if (pick < 50) load(thread, addr, -1, mask_of(size, addr));
    else if (pick < 95) store(thread, addr, random_word(), mask_of(size, addr));
    else fence(thread);
    while (u_core.queued_count() > 24) tick();
    if (stim_range(StreamTest, 3) == 0) tick();
    if (n % 500 == 499) $display("[l1] random: %0d requests issued", n + 1);
  end
endtask

task automatic test_random();
  cfg_beat_ready_pct = 60;
  cfg_mem_kill_pct = 5;
  cfg_grant_pct = 80;
  remote_pct = 3;
  $display("[l1] random: four threads, 24 lines, remote traffic, beat backpressure");
  random_mix(3000, 24);
  remote_pct = 0;
  wait_remote();
  drain();
endtask

// Random traffic on four lines with slow memory, so most misses meet a live MSHR
task automatic test_random_merge();
  cfg_mem_latency_min = 40;
  cfg_mem_latency_max = 90;
  cfg_beat_ready_pct = 70;
  cfg_mem_kill_pct = 3;
  cfg_grant_pct = 70;
  remote_pct = 2;
  $display("[l1] random merge: four threads, 4 lines, slow memory, remote traffic");
  random_mix(2000, 4);

  // Run further rounds until a store has met a waiting ReadShared, up to four, because the
  // cycle at which a store drains beside a waiting miss moves with any change of timing
  for (int round = 0; round < 4 && unique_turn_count == 0; round++) begin
    $display("[l1] random merge: no request turned unique yet, round %0d more", round + 1);
    random_mix(1000, 4);
  end
  remote_pct = 0;
  wait_remote();
  drain();
  $display("[l1] random merge: %0d line-buffer performs, %0d requests turned unique",
           line_buffer_performs, unique_turn_count);
  check(line_buffer_performs > 0, "no request was served as an MSHR target");
  check(unique_turn_count > 0, "no store turned a waiting ReadShared into a ReadUnique");
endtask

// Reset in the middle of traffic, then an access in the first cycle after it
task automatic test_reset();
  remote_pct   = 3;
  cfg_beat_ready_pct = 70;
  for (int round = 0; round < 3; round++) begin
    $display("[l1] reset: traffic round %0d", round);
    random_mix(600, 16);
    tick(stim_range(StreamTest, 40, 5));
    $display("[l1] reset: asserted under traffic");
    remote_pct = 0;
    apply_reset(stim_range(StreamTest, 8, 2), round % ThreadsPerCore, addr_of(make_line(1000, 0), 0));
    remote_pct = 3;
    tick(2);
  end
  random_mix(600, 16);
  remote_pct = 0;
  wait_remote();
  drain();
endtask

// A load miss asks for its line with ReadShared and leaves other sharers their copies
task automatic test_load_shared();
  line_t x;
  line_t y;
  bit    only_shared;
  x = make_line(1450, 100);
  y = make_line(1451, 101);
  $display("[l1] load shared: load miss to a line no other agent holds");
  load(0, addr_of(x, 3));
  load(1, addr_of(x, 6));
  drain();
  check(own_commits.exists(x) && own_commits[x].size() > 0,
        "no request committed for the load miss");
  only_shared = 1'b1;
  if (own_commits.exists(x))
    foreach (own_commits[x][i]) only_shared &= own_commits[x][i] == CMD_READ_SHARED;
  check(only_shared, "the load miss did not fetch its line with ReadShared alone");
  check(state_of(x) == MS_E, $sformatf("line held %s after a load miss no one shared, expected E",
        state_of(x).name()));

  $display("[l1] load shared: load miss to a line another agent holds shared");
  remote_request(3, CMD_READ_SHARED, y);
  wait_remote();
  wait_idle();
  tick(20);
  check(sharers_of(y)[3], "the remote agent does not hold the line before the load");
  load(2, addr_of(y, 1));
  drain();
  check(own_commits.exists(y) && own_commits[y].size() > 0,
        "no request committed for the load miss");
  only_shared = 1'b1;
  if (own_commits.exists(y))
    foreach (own_commits[y][i]) only_shared &= own_commits[y][i] == CMD_READ_SHARED;
  check(only_shared, "the load miss to a shared line did not use ReadShared alone");
  check(sharers_of(y)[3], "the remote sharer lost its copy to a load miss");
  check(state_of(y) == MS_S, $sformatf("line held %s after a shared load miss, expected S",
        state_of(y).name()));

  // Read again from both sides to confirm nothing was invalidated
  remote_request(3, CMD_READ_SHARED, y);
  wait_remote();
  load(3, addr_of(y, 1));
  load(0, addr_of(x, 3));
  drain();
endtask

// Keep every thread but the first loading bank-0 words of held lines
task automatic keep_bank_busy(input line_t hot[$]);
  for (int t = 1; t < ThreadsPerCore; t++) begin
    while (u_core.queue[t].size() < 3) begin
      int unsigned hot_index;
      hot_index = stim_range(StreamTest, hot.size() - 1);
      load(t, addr_of(hot[hot_index], stim_range(StreamTest, 3)));
    end
  end
endtask

// Fills into the ways of dirty victims wait for the copy-out and never for the WriteBack
task automatic test_victim_fill();
  line_t hot[$];
  line_t lines[$];
  line_t fresh;
  int    waited;
  for (int i = 0; i < 4; i++) hot.push_back(make_line(1460 + i, 110 + i));
  warm(hot);

  $display("[l1] victim fill: WriteBack held, the fill still installs");
  for (int i = 0; i < 4; i++) lines.push_back(make_line(1470 + i, 102));
  foreach (lines[i]) begin
    for (int w = 0; w < WordsPerLine; w++)
      store(i % ThreadsPerCore, addr_of(lines[i], w), random_word());
  end
  drain();
  cfg_hold_l1_writeback = 1'b1;
  fresh = make_line(1474, 102);
  load(0, addr_of(fresh, 2));
  waited = 0;
  while (!u_core.idle() && waited < 2000) begin
    tick();
    waited++;
  end
  check(u_core.idle(), "the load miss that evicted a dirty line did not answer");
  check(wb_of(lines[0]) != WB_NONE || wb_of(lines[1]) != WB_NONE ||
        wb_of(lines[2]) != WB_NONE || wb_of(lines[3]) != WB_NONE,
        "no dirty victim asked for a WriteBack");

  // Let a later load find the line only once the fill has installed it
  tick(40);
  load(1, addr_of(fresh, 5));
  load(2, addr_of(fresh, 2));
  waited = 0;
  while (!u_core.idle() && waited < 2000) begin
    tick();
    waited++;
  end
  check(u_core.idle(), "loads to the filled line wait for the victim's WriteBack");
  cfg_hold_l1_writeback = 1'b0;
  drain();

  // Starve the bank-0 side port with hits and remote supplies, so a copy-out can still wait
  // when the fill of its way has arrived from memory
  $display("[l1] victim fill: four dirty victims at once under bank-0 hits and quick fills");
  cfg_mem_latency_min = 1;
  cfg_mem_latency_max = 2;
  for (int round = 0; round < 24; round++) begin
    line_t dirty[$];
    int    base;
    int    first_set;
    base = 1500 + round * 40;
    first_set = 20 + round % 4 * 20;

    // Fill four sets with dirty lines, every word written
    for (int s = 0; s < 4; s++) begin
      for (int i = 0; i < 4; i++) dirty.push_back(make_line(base + s * 5 + i, first_set + s));
    end
    foreach (dirty[i]) begin
      for (int w = 0; w < WordsPerLine; w++)
        store(i % ThreadsPerCore, addr_of(dirty[i], w), random_word());
    end
    drain();

    // Miss a fifth line into each set while the other threads hit bank 0
    for (int s = 0; s < 4; s++) load(0, addr_of(make_line(base + s * 5 + 4, first_set + s), s * 2));
    for (int n = 0; n < 150; n++) begin
      keep_bank_busy(hot);
      if (n < 48 && n % 4 == 1)
        remote_request(2 + n / 4 % 4, CMD_READ_SHARED, dirty[(n / 4 + round) % dirty.size()]);
      tick();
    end
    u_core.flush();
    wait_remote();
    drain();
    if (round % 6 == 5)
      $display("[l1] victim fill: %0d rounds, %0d writebacks", round + 1, stat_l1_writebacks);
  end
  check(stat_l1_writebacks >= 40, $sformatf("only %0d writebacks seen", stat_l1_writebacks));
  cfg_mem_latency_min = 8;
  cfg_mem_latency_max = 24;
endtask

// An idle cache walks one line position a cycle
localparam int unsigned WalkPositions = Sets * Ways;
localparam int unsigned WalkLatency = 4;
localparam int unsigned StallLimitCycles = 8192;

task automatic check_walk_rate(input string what, input int unsigned cycles);
  $display("[l1] walk rate: %s, %0d positions issued in %0d cycles, longest gap %0d", what,
           walk_issues, cycles, walk_longest_gap);
  check(walk_issues == WalkPositions, $sformatf("%s: %0d passes issued for %0d positions", what,
                                                walk_issues, WalkPositions));
  check(walk_longest_gap == 0, $sformatf("%s: the walk left a gap of %0d cycles on an idle cache",
                                         what, walk_longest_gap));
  check(cycles <= WalkPositions + WalkLatency, $sformatf(
        "%s: %0d cycles for %0d positions, more than one a cycle plus %0d", what, cycles,
        WalkPositions, WalkLatency));
endtask

task automatic test_walk_rate();
  line_t       lines[$];
  int unsigned cycles;
  int unsigned commits_before;
  $display("[l1] walk rate: clean of an empty cache");
  maint_walk(MAINT_CLEAN, cycles);
  check_walk_rate("clean, empty", cycles);

  // Fill every way of 32 sets with clean lines, so that whole sets are walked back to back
  for (int set = 0; set < 32; set++) begin
    for (int way = 0; way < Ways; way++) lines.push_back(make_line(1600 + way, set * 4));
  end
  warm(lines);
  $display("[l1] walk rate: clean, then invalidate, of %0d clean lines", lines.size());
  maint_walk(MAINT_CLEAN, cycles);
  check_walk_rate("clean, clean lines", cycles);
  maint_walk(MAINT_INVALIDATE, cycles);
  check_walk_rate("invalidate, clean lines", cycles);

  // Every line is gone, so each load misses again
  commits_before = stat_l1_commits;
  foreach (lines[i]) load(i % ThreadsPerCore, addr_of(lines[i], 0));
  wait_idle();
  check(stat_l1_commits - commits_before >= lines.size(), $sformatf(
        "%0d of %0d lines were read again after the invalidate", stat_l1_commits - commits_before,
        lines.size()));
  drain();
endtask

// Walk passes of one set behind a replay
int unsigned walk_plain_decides = 0;
int unsigned walk_plain_replays = 0;
int unsigned walk_rewinds = 0;

always @(posedge clk) begin
  if (!rst_n || maint_req.start) begin
    walk_plain_decides = 0;
    walk_plain_replays = 0;
    walk_rewinds = 0;
  end else if (u_dut.u_maint.busy_q) begin
    if (u_dut.tp_mt_result_valid && u_dut.u_tag_pipe.u_decide.s2_pass_i.walk
        && u_dut.u_tag_pipe.u_decide.s2_replayed_intent_q) begin
      walk_plain_decides++;
      if (u_dut.tp_mt_result_replay) walk_plain_replays++;
    end
    if (u_dut.u_maint.rewind) walk_rewinds++;
  end
end

// Warm one line at a time, so that each takes the lowest free way of its set
task automatic warm_ways(input line_t lines[$]);
  foreach (lines[way]) warm('{lines[way]});
  foreach (lines[way]) begin
    check(u_dut.u_tag_pipe.u_line_state.state_q[set_of_line(lines[way])][way] inside {LS_S, LS_E},
          $sformatf("way %0d of set %0d in %s, expected a clean line", way, set_of_line(lines[way]),
                    u_dut.u_tag_pipe.u_line_state.state_q[set_of_line(lines[way])][way].name()));
  end
endtask

// Hold way 0 of a set with ways 0 to 2 clean in an LR/SC window and walk the cache. Every pass of
// way 0 replays while the window is open and drops its intended write.
task automatic walk_behind_window(input maint_op_e op, input line_t lines[$]);
  int unsigned cycles;
  int unsigned limit;
  int unsigned commits_before;
  int          set;
  set = int'(set_of_line(lines[0]));

  // Open the window on the way-0 line and start the walk while it is open
  u_core.push(0, OP_LR, addr_of(lines[0], 0), 8'hff, '0);
  wait_idle();
  check(u_dut.u_atomics.protect[0].valid, "walk behind window: LR opened no window");
  $display("[l1] walk behind window: %s with way 0 of set %0d held", op.name(), set);
  limit = int'(cfg_l1.lrsc_window) + WalkPositions + WalkLatency;
  maint_walk(op, cycles, 2 * StallLimitCycles);
  $display("[l1] walk behind window: %s ran %0d cycles, %0d passes behind a dropped intent,",
           op.name(), cycles, walk_plain_decides);
  $display("[l1] walk behind window: %0d of them replayed, %0d rewinds", walk_plain_replays,
           walk_rewinds);
  if (cycles >= 2 * StallLimitCycles) return;
  check(walk_plain_decides > 0, $sformatf(
        "walk behind window: %s had no walk pass behind a dropped intent", op.name()));
  check(cycles <= limit, $sformatf(
        "walk behind window: %s took %0d cycles, more than the window and the walk, %0d",
        op.name(), cycles, limit));
  foreach (lines[way]) begin
    check(u_dut.u_tag_pipe.u_line_state.state_q[set][way] == LS_I, $sformatf(
          "walk behind window: way %0d of set %0d left in %s", way, set,
          u_dut.u_tag_pipe.u_line_state.state_q[set][way].name()));
  end

  // Read the lines back into their ways, which must miss
  commits_before = stat_l1_commits;
  warm_ways(lines);
  check(stat_l1_commits - commits_before >= lines.size(), $sformatf(
        "walk behind window: %0d of %0d lines read again after the %s", stat_l1_commits
        - commits_before, lines.size(), op.name()));
endtask

task automatic test_walk_dropped_intent();
  line_t lines[$];
  for (int way = 0; way < 3; way++) lines.push_back(make_line(1800 + way, 5));
  warm_ways(lines);
  walk_behind_window(MAINT_FLUSH, lines);
  if (checks_failed == 0) walk_behind_window(MAINT_INVALIDATE, lines);
  drain();
endtask

// A load of another thread hits on a line waiting for its Upgrade, also when a store drain to its
// row takes its first S0 slot. The gap between the store and the load is swept so that one of
// the loads meets its own dropped pass in S2.
task automatic test_upgrade_hit();
  int unsigned slow;
  string       latencies;
  upgrade_lines.delete();
  for (int gap = 0; gap < 8; gap++) upgrade_lines.push_back(make_line(1530 + gap, 70 + gap));
  $display("[l1] upgrade hit: lines held shared with a remote sharer");
  foreach (upgrade_lines[i]) begin
    remote_request(3, CMD_READ_SHARED, upgrade_lines[i]);
    wait_remote();
  end
  warm(upgrade_lines);
  foreach (upgrade_lines[i]) begin
    check(state_of(upgrade_lines[i]) == MS_S, $sformatf("line %h held %s, expected S",
          upgrade_lines[i], state_of(upgrade_lines[i]).name()));
  end
  upgrade_latency.delete();
  upgrade_ghost_lookups = 0;
  upgrade_load_merges   = 0;
  upgrade_buffer_loads  = 0;

  // Keep every Upgrade uncommitted while the loads run
  cfg_hold_l1_reads = 1'b1;
  foreach (upgrade_lines[gap]) begin
    $display("[l1] upgrade hit: store of thread 0, load of thread 2 %0d cycles later", gap);
    store(0, addr_of(upgrade_lines[gap], 1), random_word());
    tick(gap);
    load(2, addr_of(upgrade_lines[gap], 2));
    tick(30);
  end
  check(upgrade_latency.size() == upgrade_lines.size(), $sformatf(
        "%0d loads answered under the held Upgrades, expected %0d", upgrade_latency.size(),
        upgrade_lines.size()));
  cfg_hold_l1_reads = 1'b0;
  drain();

  // Check that every load hit, and that the dropped-pass case happened
  slow = 0;
  latencies = "";
  foreach (upgrade_latency[i]) begin
    if (upgrade_latency[i] > 7) slow++;
    latencies = {latencies, $sformatf(" %0d", upgrade_latency[i])};
  end
  $display("[l1] upgrade hit: latencies%s, lookups against a dropped load %0d", latencies,
           upgrade_ghost_lookups);
  check(slow == 0, $sformatf("%0d loads answered after more than 7 cycles", slow));
  check(upgrade_load_merges == 0, $sformatf("%0d loads merged into an Upgrade MSHR",
        upgrade_load_merges));
  check(upgrade_buffer_loads == 0, $sformatf("%0d loads served from a line buffer",
        upgrade_buffer_loads));
  check(upgrade_ghost_lookups > 0, "no load was looked up against its own dropped pass in S2");
  upgrade_lines.delete();
endtask

// An aq store leaves the sticky store error to the fence after it
task automatic test_aq_sticky();
  line_t       y;
  line_t       z;
  int unsigned waited;
  y = make_line(1540, 80);
  z = make_line(1541, 81);
  $display("[l1] aq sticky: store of thread 1 dropped on a fill error");
  error_lines.push_back(y);
  store(1, addr_of(y, 3), random_word());
  wait_idle();
  waited = 0;
  while (stat_dropped_stores == 0 && waited < 2000) begin
    tick();
    waited++;
  end
  check(stat_dropped_stores == 1, $sformatf("%0d stores dropped, expected 1", stat_dropped_stores));
  tick(4);
  check(u_dut.u_core_port.u_rsp.sticky_err_q[1], "sticky store error of thread 1 not set");
  error_lines.delete();

  $display("[l1] aq sticky: aq store answers OKAY, the next fence ERROR");
  u_core.push(1, OP_STORE, addr_of(z, 0), 8'hff, random_word(), -1, 1'b0, 1'b0, AMO_SWAP, 1'b1,
              1'b0);
  u_core.push(1, OP_FENCE, '0, '0, '0, -1, 1'b1);
  wait_idle();
  check(!u_dut.u_core_port.u_rsp.sticky_err_q[1], "sticky store error of thread 1 still set");
  drain();
endtask

// A corrected error found by a supply read is logged with the full word address
task automatic test_supply_ecc_log();
  line_t       x;
  word_addr_t  word;
  int unsigned found;
  x    = make_line(32'h41079, 7'h20);
  word = {x, 3'd7};
  $display("[l1] supply ecc log: line %h written dirty", x);
  store(0, addr_of(x, 6), random_word());
  drain();
  check(state_of(x) == MS_M, $sformatf("line held %s, expected M", state_of(x).name()));

  $display("[l1] supply ecc log: one bit of word 7 flipped by the next store to its row");
  @(negedge clk);
  l1_inj      = '0;
  l1_inj.arm  = 1'b1;
  l1_inj.word = 3'd7;
  l1_inj.flip = CodeW'(1) << 5;
  store(0, addr_of(x, 5), random_word());
  drain();
  check(u_dut.u_data_array.inj_fired_q, "injection did not fire");
  @(negedge clk);
  l1_inj = '0;
  error_events.delete();

  $display("[l1] supply ecc log: remote ReadShared, the cache supplies the line");
  remote_request(2, CMD_READ_SHARED, x);
  wait_remote();
  wait_idle();
  tick(20);
  found = 0;
  foreach (error_events[i]) begin
    if (error_events[i].origin == ERR_ORIGIN_COPY) begin
      found++;
      check(error_events[i].kind == ERR_ECC_CORR, $sformatf(
            "supply logged %s, expected a corrected error", error_events[i].kind.name()));
      check(error_events[i].addr == {word, 3'b000}, $sformatf(
            "supply logged address %h, expected %h", error_events[i].addr, {word, 3'b000}));
    end
  end
  check(found == 1, $sformatf("%0d copy errors logged by the supply, expected 1", found));
  check(stat_l1_supplies > 0, "the cache supplied no line");
  drain();
endtask

// Wait for the request of a line to be presented with a notice, and return the notice
task automatic wait_notice(input line_t line, output notice_t notice, input int limit = 400);
  int waited;
  waited = 0;
  while (!(req_notice.exists(line) && req_notice[line].valid) && waited < limit) begin
    tick();
    waited++;
  end
  check(waited < limit, $sformatf("the miss on line %h never showed a notice", line));
  notice = req_notice.exists(line) ? req_notice[line] : '{valid: 1'b0, line: '0};
endtask

function automatic bit line_in(input line_t line, input line_t lines[$]);
  foreach (lines[i]) if (lines[i] == line) return 1'b1;
  return 1'b0;
endfunction

// A miss that evicts a clean line names it on every grant, one that evicts a dirty line does not
task automatic test_notice();
  line_t       clean[$];
  line_t       dirty[$];
  line_t       b;
  line_t       e;
  notice_t     notice;
  int unsigned writebacks;
  int          waited;
  for (int i = 0; i < Ways; i++) clean.push_back(make_line(1500 + i, 17));
  warm(clean);
  b = make_line(1500 + Ways, 17);
  $display("[l1] notice: miss into a set of clean lines, killed three times");
  cfg_mem_kill_pct = 100;
  load(0, addr_of(b, 0));
  waited = 0;
  while (!(grant_notices.exists(b) && grant_notices[b].size() >= 3) && waited < 400) begin
    tick();
    waited++;
  end
  cfg_mem_kill_pct = 0;
  wait_idle();
  check(grant_notices.exists(b) && grant_notices[b].size() >= 3, "the miss was not retried");
  check(own_commit_log.exists(b) && own_commit_log[b].size() == 1, "the miss never committed");
  notice = own_commit_log[b][0].notice;
  check(notice.valid && line_in(notice.line, clean), $sformatf(
        "the miss committed with notice %b %h, not a line of its set", notice.valid, notice.line));
  foreach (grant_notices[b][i]) begin
    check(grant_notices[b][i] == notice, $sformatf(
          "grant %0d of the miss carried notice %b %h, its commit %h", i,
          grant_notices[b][i].valid, grant_notices[b][i].line, notice.line));
  end
  $display("[l1] notice: line %h named on %0d grants", notice.line, grant_notices[b].size());
  load(1, addr_of(notice.line, 3));
  drain();

  $display("[l1] notice: miss into a set of dirty lines");
  for (int i = 0; i < Ways; i++) dirty.push_back(make_line(1510 + i, 18));
  warm(dirty, 1'b1);
  writebacks = stat_l1_writebacks;
  e = make_line(1510 + Ways, 18);
  load(0, addr_of(e, 0));
  drain();
  check(stat_l1_writebacks == writebacks + 1, $sformatf(
        "%0d writebacks for the dirty victim", stat_l1_writebacks - writebacks));
  check(own_commit_log.exists(e) && own_commit_log[e].size() == 1
        && !own_commit_log[e][0].notice.valid, "the miss with a dirty victim carried a notice");
endtask

// A new miss on a notice line clears the notice of a request that is not yet granted
task automatic test_notice_clear();
  line_t       lines[$];
  line_t       b;
  line_t       x;
  notice_t     notice;
  int unsigned clears;
  int          waited;
  for (int i = 0; i < Ways; i++) lines.push_back(make_line(1520 + i, 19));
  warm(lines);
  b = make_line(1520 + Ways, 19);
  $display("[l1] notice clear: miss held off the bus, then a miss on its victim");
  cfg_hold_l1_reads = 1'b1;
  load(0, addr_of(b, 0));
  wait_notice(b, notice);
  x = notice.line;
  clears = stat_notice_clears;
  load(1, addr_of(x, 2));
  waited = 0;
  while (stat_notice_clears == clears && waited < 400) begin
    tick();
    waited++;
  end
  check(stat_notice_clears == clears + 1, $sformatf(
        "%0d notices cleared by the miss on line %h", stat_notice_clears - clears, x));
  tick(10);
  check(!req_notice[b].valid, "the held request still shows the cleared notice");
  cfg_hold_l1_reads = 1'b0;
  drain();
  check(own_commit_log.exists(b) && own_commit_log[b].size() == 1
        && !own_commit_log[b][0].notice.valid, "the first miss committed with its cleared notice");
  check(own_commit_log[x].size() == 2, "the miss on the victim never committed");
  load(2, addr_of(b, 0));
  load(3, addr_of(x, 2));
  drain();
endtask

// A new miss on a notice line replays while the notice's request is between grant and commit
task automatic test_notice_window();
  int unsigned replays;
  bit          seen;
  seen = 1'b0;
  for (int attempt = 0; attempt < 9 && !seen; attempt++) begin
    line_t   lines[$];
    line_t   b;
    line_t   x;
    notice_t notice;
    bit      granted;
    lines.delete();
    for (int i = 0; i < Ways; i++) lines.push_back(make_line(1600 + attempt * 8 + i, 24 + attempt));
    warm(lines);
    b = make_line(1600 + attempt * 8 + Ways, 24 + attempt);
    $display("[l1] notice window: attempt %0d, miss on the victim %0d cycles after the grant",
             attempt, attempt % 3);
    load(0, addr_of(b, 0));
    wait_notice(b, notice);
    x = notice.line;
    granted = 1'b0;
    for (int i = 0; i < 400 && !granted; i++) begin
      @(posedge clk);
      granted = bus_l1_grant && bus_l1_snoop.line == b;
    end
    check(granted, "the miss was never granted");
    tick(attempt % 3);
    replays = stat_notice_replays;
    load(1, addr_of(x, 1));
    drain();
    if (stat_notice_replays > replays) begin
      seen = 1'b1;
      check(own_commit_log[b].size() == 1 && own_commit_log[b][0].notice == notice,
            "the granted miss did not commit with its notice");
      check(own_commit_log[x].size() == 2
            && own_commit_log[x][1].cycle > own_commit_log[b][0].cycle,
            "the miss on the victim committed before the notice");
      $display("[l1] notice window: %0d replays, victim read back at %0d after the notice at %0d",
               stat_notice_replays - replays, own_commit_log[x][$].cycle,
               own_commit_log[b][0].cycle);
    end
  end
  check(seen, "no miss replayed behind a notice in the window");
endtask

// The snarf wire answers each ReadShared an MSHR takes if it commits, killed or not
task automatic test_snarf_wire();
  line_t       x;
  int unsigned wires;
  int unsigned snarfs;
  int          waited;
  x = make_line(1560, 35);
  $display("[l1] snarf wire: read miss held off, remote ReadShared killed once, then committed");
  cfg_hold_l1_reads = 1'b1;
  load(0, addr_of(x, 4));
  load(1, addr_of(x, 5));
  tick(20);
  wires = stat_snarf_wires;
  snarfs = stat_snarfs;
  cfg_mem_kill_pct = 100;
  remote_request(3, CMD_READ_SHARED, x);
  waited = 0;
  while (stat_snarf_wires == wires && waited < 400) begin
    tick();
    waited++;
  end
  cfg_mem_kill_pct = 0;
  wait_remote();
  tick(100);
  cfg_hold_l1_reads = 1'b0;
  drain();
  check(stat_snarf_wires >= wires + 2, $sformatf(
        "%0d snarf answers, expected one for the killed and one for the committed read",
        stat_snarf_wires - wires));
  check(stat_snarfs == snarfs + 1, $sformatf("%0d snarfs, expected 1", stat_snarfs - snarfs));
  check(!own_commit_log.exists(x), "the snarfing miss also sent its own read");
endtask

// AMOs that a snoop to their line drops in the write stage leave the response port empty in that
// cycle. The remote read is swept over the offsets at which the AMOs reach A2.
task automatic test_amo_drop_rsp();
  localparam int unsigned Offsets = 16;
  line_t       x;
  int unsigned amos;
  x = make_line(1700, 60);
  $display("[l1] amo drop: AMOADDs of threads 0 to 2 and a load of thread 3 to one word");
  warm('{x}, 1'b1);
  amos = stat_amos;
  for (int round = 0; round < 4 * Offsets; round++) begin
    bus_cmd_e cmd;
    cmd = (round / Offsets % 2 == 0) ? CMD_READ_SHARED : CMD_READ_UNIQUE;
    for (int t = 0; t < 3; t++) begin
      u_core.push(t, OP_AMO, addr_of(x, 0), 8'hff, 64'd1, -1, 1'b0, 1'b0, AMO_ADD);
    end
    load(3, addr_of(x, 0));
    tick(round % Offsets);
    remote_request(1 + round % 7, cmd, x);
    wait_remote();
    wait_idle();
    if (round % Offsets == Offsets - 1) begin
      $display("[l1] amo drop: %0d rounds, %0d AMOs dropped in A2", round + 1, amo_a2_drops);
    end
  end
  drain();
  load(0, addr_of(x, 0));
  drain();
  $display("[l1] amo drop: %0d AMOs performed, %0d dropped in A2 with the port empty",
           stat_amos - amos, amo_a2_drops);
  check(stat_amos - amos == 3 * 4 * Offsets, $sformatf("%0d AMOs performed, expected %0d",
        stat_amos - amos, 3 * 4 * Offsets));
  check(amo_a2_drops > 0, "no AMO was dropped in A2 by a snoop to its line");
endtask

// Set the sticky store error of a thread with a store that a fill error drops
task automatic set_sticky(input int thread, input line_t line, input int word);
  int unsigned dropped;
  int          waited;
  dropped = stat_dropped_stores;
  store(thread, addr_of(line, word), random_word());
  waited = 0;
  while (!u_dut.u_core_port.u_rsp.sticky_err_q[thread] && waited < 2000) begin
    tick();
    waited++;
  end
  check(stat_dropped_stores == dropped + 1, $sformatf("%0d stores dropped, expected 1",
        stat_dropped_stores - dropped));
  check(u_dut.u_core_port.u_rsp.sticky_err_q[thread], $sformatf(
        "sticky store error of thread %0d not set", thread));
  wait_idle();
endtask

// One rl operation of a thread with its sticky store error set, against a remote read of its line
// sent lead cycles ahead of it (behind it when negative). It answers ERROR once with the word it
// read, and the thread's next rl AMO answers OKAY.
task automatic sticky_rl_round(input int thread, input core_op_e op, input logic [7:0] be,
                               input line_t x, input line_t y, input int lead, input bus_cmd_e cmd);
  int unsigned tag;
  int          answers;
  int          other;
  other = (thread + 1) % ThreadsPerCore;

  // Hold the line modified and set the error
  store(other, addr_of(x, 1), random_word());
  fence(other);
  wait_idle();
  set_sticky(thread, y, lead & 7);

  // Send the rl operation and the remote read
  sticky_answers.delete();
  sticky_reads.delete();
  if (lead > 0) begin
    remote_request(1 + (lead & 7) % 7, cmd, x);
    tick(lead);
  end
  if (op == OP_AMO) begin
    u_core.push(thread, OP_AMO, addr_of(x, 0), be, 64'h1_0000_0001, -1, 1'b1, 1'b0, AMO_ADD, 1'b0,
                1'b1);
  end else begin
    u_core.push(thread, op, addr_of(x, 0), be, '0, -1, 1'b1, 1'b0, AMO_SWAP, 1'b0, 1'b1);
  end
  if (lead <= 0) begin
    tick(-lead);
    remote_request(1 + (-lead & 7) % 7, cmd, x);
  end
  wait_remote();
  wait_idle();

  // Check its one answer, its data and the cleared error
  answers = sticky_answers.size();
  check(answers == 1, $sformatf("thread %0d answered %0d times, expected once", thread, answers));
  if (answers > 0) begin
    answer_t answer;
    answer = sticky_answers[0];
    tag = answer.rsp.tag;
    check(answer.op == op && answer.rsp.status == RSP_ERROR, $sformatf(
          "rl %s of thread %0d answered as %s with %s, expected ERROR", op.name(), thread,
          answer.op.name(), answer.rsp.status.name()));
    check(sticky_reads.exists(tag) && (((answer.rsp.data ^ sticky_reads[tag])
          & u_core.be_to_mask(be)) == '0), $sformatf(
          "rl %s of thread %0d tag %0d be %h returned %h with ERROR, its perform read %h",
          op.name(), thread, tag, be, answer.rsp.data,
          sticky_reads.exists(tag) ? sticky_reads[tag] : 'x));
  end
  check(!u_dut.u_core_port.u_rsp.sticky_err_q[thread], $sformatf(
        "sticky store error of thread %0d still set after its rl answer", thread));

  // Let the next rl AMO answer OKAY
  sticky_answers.delete();
  u_core.push(thread, OP_AMO, addr_of(x, 2), 8'hff, 64'd1, -1, 1'b0, 1'b0, AMO_ADD, 1'b0, 1'b1);
  wait_idle();
  check(sticky_answers.size() == 1 && sticky_answers[0].rsp.status == RSP_OKAY, $sformatf(
        "the next rl AMO of thread %0d did not answer OKAY once", thread));
endtask

// rl AMOs, then rl LRs, of a thread whose sticky store error is set are dropped in A2 by a snoop
// to their line. The remote read is swept over the cycles around the operation's A2, for each
// command and word size.
task automatic test_amo_drop_sticky();
  localparam int Thread = 1;
  localparam int FirstLead = -12;
  localparam int LastLead = 12;
  localparam int Leads = LastLead - FirstLead + 1;
  core_op_e       ops  [2];
  logic     [7:0] sizes[3];
  bus_cmd_e       cmds [2];
  line_t          x;
  line_t          y;
  ops   = '{OP_AMO, OP_LR};
  sizes = '{8'hff, 8'h0f, 8'hf0};
  cmds  = '{CMD_READ_SHARED, CMD_READ_UNIQUE};
  x = make_line(1960, 70);
  y = make_line(1961, 71);
  error_lines.push_back(y);
  sticky_thread = Thread;
  foreach (ops[k]) begin
    $display("[l1] amo drop sticky: rl %s of thread %0d with its sticky store error set",
             ops[k].name(), Thread);
    foreach (sizes[i]) begin
      foreach (cmds[j]) begin
        for (int lead = FirstLead; lead <= LastLead; lead++) begin
          sticky_rl_round(Thread, ops[k], sizes[i], x, y, lead, cmds[j]);
        end
        $display("[l1] amo drop sticky: be %h %s, %0d leads, %0d AMO and %0d LR drops so far",
                 sizes[i], cmds[j].name(), Leads, sticky_amo_drops, sticky_lr_drops);
      end
    end
  end
  sticky_thread = -1;
  error_lines.delete();
  drain();
  load(0, addr_of(x, 0));
  drain();
  $display("[l1] amo drop sticky: %0d rl AMOs and %0d rl LRs dropped in A2 with the error set",
           sticky_amo_drops, sticky_lr_drops);
  check(sticky_amo_drops > 0, "no rl AMO was dropped in A2 with the sticky store error set");
  check(sticky_lr_drops > 0, "no rl LR was dropped in A2 with the sticky store error set");
endtask

function automatic int unsigned notice_ends(input tsd_l1_pkg::mshr_req_e req);
  return cbo_notice_ends.exists(req) ? cbo_notice_ends[req] : 0;
endfunction

// A cbo.inval, cbo.clean or cbo.flush of a miss's clean-eviction notice line takes its own MSHR
// and finishes while the miss, killed at every commit, still carries the notice
task automatic test_notice_cbo();
  core_op_e              ops [3];
  tsd_l1_pkg::mshr_req_e reqs[3];
  line_t                 d;
  ops  = '{OP_CBO_INVAL, OP_CBO_CLEAN, OP_CBO_FLUSH};
  reqs = '{tsd_l1_pkg::MREQ_INVAL, tsd_l1_pkg::MREQ_CLEAN, tsd_l1_pkg::MREQ_FLUSH};
  foreach (ops[k]) begin
    line_t       lines[$];
    line_t       b;
    notice_t     notice;
    int unsigned ends;
    int          waited;
    for (int i = 0; i < Ways; i++) lines.push_back(make_line(1900 + k * 8 + i, 44 + k));
    warm(lines);
    b = make_line(1900 + k * 8 + Ways, 44 + k);
    $display("[l1] notice cbo: miss on line %h killed at every commit", b);
    kill_lines.push_back(b);
    load(0, addr_of(b, 0));
    wait_notice(b, notice);
    check(notice.valid && line_in(notice.line, lines), $sformatf(
          "the miss shows notice %b %h, not a line of its set", notice.valid, notice.line));

    // Send the CBO of the notice line and wait for its MSHR to finish
    $display("[l1] notice cbo: %s of notice line %h", ops[k].name(), notice.line);
    ends = notice_ends(reqs[k]);
    u_core.push(1, ops[k], addr_of(notice.line, 0), 8'h00, '0);
    waited = 0;
    while (notice_ends(reqs[k]) == ends && waited < 2000) begin
      tick();
      waited++;
    end
    tick(20);
    $display("[l1] notice cbo: %0d %s MSHRs finished on the notice line", notice_ends(reqs[k]) - ends,
             reqs[k].name());
    check(notice_ends(reqs[k]) > ends, $sformatf(
          "no %s MSHR finished while the miss carried its line as the notice", reqs[k].name()));
    check(outstanding[1].num() == 0, $sformatf("the %s has not responded", ops[k].name()));
    check(!own_commit_log.exists(b), "the miss committed while the memory side killed it");

    // Let the miss commit with its notice, then read the notice line back
    kill_lines.delete();
    drain();
    check(own_commit_log.exists(b) && own_commit_log[b].size() == 1
          && own_commit_log[b][0].notice == notice, "the miss did not commit once with its notice");
    load(2, addr_of(notice.line, 1));
    load(3, addr_of(b, 1));
    drain();
  end

  // Clean, write, flush, write and invalidate a dirty line
  d = make_line(1930, 50);
  $display("[l1] notice cbo: cbo.clean, cbo.flush and cbo.inval of dirty line %h", d);
  store(0, addr_of(d, 2), random_word());
  drain();
  check(state_of(d) == MS_M, $sformatf("line held %s, expected M", state_of(d).name()));
  u_core.push(1, OP_CBO_CLEAN, addr_of(d, 0), 8'h00, '0);
  drain();
  check(memory_line(d) == shadow_line(d), "memory is stale after the cbo.clean");
  check(state_of(d) == MS_E, $sformatf("line held %s after the cbo.clean, expected E",
        state_of(d).name()));
  store(2, addr_of(d, 5), random_word());
  drain();
  u_core.push(3, OP_CBO_FLUSH, addr_of(d, 0), 8'h00, '0);
  drain();
  check(memory_line(d) == shadow_line(d), "memory is stale after the cbo.flush");
  check(state_of(d) == MS_I, $sformatf("line held %s after the cbo.flush, expected I",
        state_of(d).name()));
  store(1, addr_of(d, 7), random_word());
  drain();
  u_core.push(0, OP_CBO_INVAL, addr_of(d, 0), 8'h00, '0);
  drain();
  load(2, addr_of(d, 7));
  load(3, addr_of(d, 5));
  drain();
endtask

task automatic run_test(input string name);
  case (name)
    "smoke":                 test_smoke();
    "hit_latency":           test_hit_latency();
    "hit_under_miss":        test_hit_under_miss();
    "mshr_full":             test_mshr_full();
    "bank_conflict":         test_bank_conflict();
    "evict":                 test_evict();
    "supply_store_stream":   test_supply_store_stream();
    "same_set":              test_same_set();
    "wb_snoop":              test_wb_snoop();
    "clean_refetch":         test_clean_refetch();
    "dr01":                  test_dr01();
    "malformed":             test_malformed();
    "fill_error":            test_fill_error();
    "snarf":                 test_snarf();
    "merge":                 test_merge();
    "store_after_grant":     test_store_after_grant();
    "store_vs_snoop_window": test_store_vs_snoop_window();
    "starvation":            test_starvation();
    "accept_rate":           test_accept_rate();
    "local_order":           test_local_order();
    "upgrade_race":          test_upgrade_race();
    "load_shared":           test_load_shared();
    "victim_fill":           test_victim_fill();
    "random":                test_random();
    "random_merge":          test_random_merge();
    "reset":                 test_reset();
    "walk_rate":             test_walk_rate();
    "walk_dropped_intent":   test_walk_dropped_intent();
    "upgrade_hit":           test_upgrade_hit();
    "aq_sticky":             test_aq_sticky();
    "supply_ecc_log":        test_supply_ecc_log();
    "notice":                test_notice();
    "notice_clear":          test_notice_clear();
    "notice_window":         test_notice_window();
    "snarf_wire":            test_snarf_wire();
    "amo_drop_rsp":          test_amo_drop_rsp();
    "notice_cbo":            test_notice_cbo();
    "amo_drop_sticky":       test_amo_drop_sticky();
    default:                 check(1'b0, $sformatf("unknown test %s", name));
  endcase
endtask
