// L1 bus-side directed tests

// Load miss filled from memory, installed E
task automatic test_load_fill();
  logic [LineAddrW-1:0] line = mkline('h12345, 9);
  bus_sresp_t r;
  int t;
  alloc(line, 1, MREQ_SHARED, load_target(1, 2, 3));
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line, 9);
  resp(t, r);
  check(!r.kill, "own granted ReadShared killed");
  next(2);
  check(!(bus_req.valid && bus_req.line == line), "request still presented after the grant");
  send_beats(9, line, 1);
  wait_rsp(1);
  check(rsp_log[0].rsp.data == word_of(line, 3, 1), "load response data");
  check(rsp_log[0].rsp.status == RSP_OKAY, "load response status");
  check(rsp_log[0].rsp.thread == 2'd1 && rsp_log[0].rsp.tag == 3'd2, "load response thread and tag");
  wait_state(line, 1, LS_E);
  check(wrote_half(line, 1, 0, half_of(line, 0, 1)), "fill of bank 0");
  check(wrote_half(line, 1, 1, half_of(line, 1, 1)), "fill of bank 1");
  check(perf_log.size() == 1 && perf_log[0].kind == PERF_LOAD &&
        perf_log[0].rdata == word_of(line, 3, 1), "load perform event");
  check(wake_log.size() == 1 && wake_log[0].mshr_free && wake_log[0].line == line, "wakeup");
endtask

// Store miss: ReadUnique, store merged in the line buffer, installed M
task automatic test_store_fill();
  logic [LineAddrW-1:0] line = mkline('h00abc, 33);
  logic [WordW-1:0] data = 64'h1122334455667788;
  logic [BeatW-1:0] half;
  bus_sresp_t r;
  int t;
  alloc(line, 2, MREQ_UNIQUE, store_target(3, 5, 5, 8'h0f, data));
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 17);
  resp(t, r);
  send_beats(17, line, 2);
  wait_state(line, 2, LS_M);
  check(sb_log.size() == 1 && sb_log[0].idx == 3'd5 && sb_log[0].thread == 2'd3 && !sb_log[0].err,
        "store-buffer entry reported");
  check(perf_log.size() == 1 && perf_log[0].kind == PERF_STORE, "store perform event");
  half = half_of(line, 1, 2);
  half[1*WordW+:32] = data[31:0];
  check(wrote_half(line, 2, 1, half), "merged store written to bank 1");
  check(rsp_log.size() == 0, "no load response for a store");
endtask

// A killed request is presented again and completes
task automatic test_kill_retry();
  logic [LineAddrW-1:0] line = mkline('h00777, 3);
  bus_sresp_t r;
  int t;
  alloc(line, 0, MREQ_SHARED, load_target(0, 1, 0));
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line, 3, 1);
  resp(t, r);
  check(!r.kill, "the L1 killed its own request");
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line, 4);
  resp(t, r);
  next(2);
  send_beats(4, line, 5);
  wait_rsp(1);
  check(rsp_log[0].rsp.data == word_of(line, 0, 5), "load data after retry");
  wait_state(line, 0, LS_E);
endtask

// The requester kills every other request from its commit until its install
task automatic test_kill_until_install();
  logic [LineAddrW-1:0] line = mkline('h00555, 77);
  bus_sresp_t r;
  int t;
  alloc(line, 3, MREQ_UNIQUE, store_target(0, 2, 0, 8'hff, 64'hdead));
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 12, 0, 1, 0);
  resp(t, r);
  next(3);
  bcast(t, Other, 0, CMD_READ_SHARED, line, 20);
  resp(t, r);
  check(r.kill, "ReadShared not killed between commit and beats");
  side_enable = '0;
  send_beats(12, line, 7);
  next(4);
  bcast(t, Other, 1, CMD_READ_UNIQUE, line, 21);
  resp(t, r);
  check(r.kill, "ReadUnique not killed while the install waits");
  next(6);
  check(bank_urgent_cycles > 0, "bank urgent not raised after a long wait");
  side_enable = '1;
  wait_state(line, 3, LS_M);
  next(2);
  bcast(t, Other, 1, CMD_READ_UNIQUE, line, 22);
  resp(t, r);
  check(!r.kill, "request killed after the install");
endtask

// Another cache's ReadShared completes a waiting read miss
task automatic test_snarf(bit err);
  logic [LineAddrW-1:0] line = mkline('h04242, 100);
  bus_sresp_t r;
  int t;
  alloc(line, 1, MREQ_SHARED, load_target(2, 6, 7));
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Other, 4, CMD_READ_SHARED, line, 30);
  resp(t, r);
  check(r.shared && !r.kill && !r.owner, "snarfer did not answer shared");
  next(3);
  check(!(bus_req.valid && bus_req.line == line), "snarfer still requests the bus");
  bcast(t, Other, 5, CMD_READ_UNIQUE, line, 31);
  resp(t, r);
  check(r.kill, "snarfer did not kill a later request");
  send_beats(30, line, 9, err);
  wait_rsp(1);
  if (err) begin
    check(rsp_log[0].rsp.status == RSP_ERROR, "snarfed error not returned");
    wait_state(line, 1, LS_I);
    check(err_log.size() == 0, "fill error logged by the L1, which leaves it to the memory port");
    check(!any_write(), "errored fill written to the array");
  end else begin
    check(rsp_log[0].rsp.status == RSP_OKAY && rsp_log[0].rsp.data == word_of(line, 7, 9),
          "snarfed load data");
    wait_state(line, 1, LS_S);
  end
endtask

// A snarf whose ReadShared is killed leaves the own request in place
task automatic test_snarf_killed();
  logic [LineAddrW-1:0] line = mkline('h00999, 1);
  bus_sresp_t r;
  int t;
  alloc(line, 2, MREQ_SHARED, load_target(0, 0, 1));
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Other, 4, CMD_READ_SHARED, line, 40, 1);
  resp(t, r);
  check(r.shared, "snarfer did not answer shared");
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line, 41);
  resp(t, r);
  check(!r.kill, "own request killed");
  next(2);
  send_beats(41, line, 3);
  wait_rsp(1);
  wait_state(line, 2, LS_E);
endtask

// An AXI error on a store fill drops the store and installs nothing
task automatic test_store_error();
  logic [LineAddrW-1:0] line = mkline('h01111, 5);
  bus_sresp_t r;
  int t;
  alloc(line, 0, MREQ_UNIQUE, store_target(1, 7, 2, 8'hff, 64'h5));
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 44);
  resp(t, r);
  next(2);
  send_beats(44, line, 0, 1);
  wait_state(line, 0, LS_I);
  check(sb_log.size() == 1 && sb_log[0].err && sb_log[0].idx == 3'd7, "dropped store not reported");
  check(err_log.size() == 1 && err_log[0].kind == ERR_STORE_DROP &&
        err_log[0].addr == {line, 3'd2, 3'b000}, "error events");
  check(perf_log.size() == 0, "dropped store performed");
  check(!any_write(), "errored fill written to the array");
endtask

// A line held M supplies on ReadShared and on ReadUnique
task automatic test_supply();
  logic [LineAddrW-1:0] line = mkline('h03333, 20);
  bus_sresp_t r;
  int t;
  set_line(line, 2, LS_M, 4);
  bcast(t, Other, 0, CMD_READ_SHARED, line, 50);
  resp(t, r);
  check(r.owner && r.shared && !r.kill, "M line did not answer owner and shared");
  wait_state(line, 2, LS_COPY_O);
  wait_beats(50, line, 4);
  wait_state(line, 2, LS_O);
  next(2);
  bcast(t, Other, 1, CMD_READ_UNIQUE, line, 51);
  resp(t, r);
  check(r.owner && !r.shared && !r.kill, "O line did not answer owner on ReadUnique");
  wait_state(line, 2, LS_COPY_I);
  wait_beats(51, line, 4);
  wait_state(line, 2, LS_I);
endtask

// A second supply while the supply entry is taken is killed, and so is a line in copyback
task automatic test_supply_busy();
  logic [LineAddrW-1:0] line_a = mkline('h00010, 40);
  logic [LineAddrW-1:0] line_b = mkline('h00011, 41);
  bus_sresp_t r;
  int t0;
  int t1;
  set_line(line_a, 0, LS_M, 1);
  set_line(line_b, 1, LS_O, 2);
  side_enable = '0;
  bcast(t0, Other, 0, CMD_READ_UNIQUE, line_a, 52);
  bcast(t1, Other, 1, CMD_READ_SHARED, line_b, 53);
  resp(t0, r);
  check(r.owner && !r.kill, "first supply refused");
  resp(t1, r);
  check(r.kill && !r.owner, "second supply not killed while the entry is taken");
  bcast(t1, Other, 2, CMD_READ_SHARED, line_a, 54);
  resp(t1, r);
  check(r.kill, "request to a line in copyback not killed");
  side_enable = '1;
  wait_beats(52, line_a, 1);
  wait_state(line_a, 0, LS_I);
  check(state_q[41][1] == LS_O, "killed snoop changed the state");
endtask

// Clean lines answer shared and change state without supplying
task automatic test_clean_states();
  logic [LineAddrW-1:0] line = mkline('h07070, 90);
  bus_sresp_t r;
  int t;
  set_line(line, 3, LS_E, 0);
  bcast(t, Other, 0, CMD_READ_SHARED, line, 55);
  resp(t, r);
  check(r.shared && !r.owner && !r.kill, "E line answer to ReadShared");
  wait_state(line, 3, LS_S);
  bcast(t, Other, 0, CMD_READ_UNIQUE, line, 56);
  resp(t, r);
  check(!r.shared && !r.owner && !r.kill, "S line answer to ReadUnique");
  wait_state(line, 3, LS_I);
  check(beat_log.size() == 0, "clean line supplied");
endtask

// A victim supplies before its WriteBack is ordered and kills once it is
task automatic test_victim();
  logic [LineAddrW-1:0] line = mkline('h0beef, 64);
  bus_sresp_t r;
  int t;
  for (int b = 0; b < Banks; b++) begin
    array_q[b][64][0] = half_of(line, b, 6);
  end
  victim_req.valid = 1'b1;
  victim_req.line  = line;
  victim_req.way   = 2'd0;
  victim_req.state = LS_M;
  check(victim_ready, "victim entry not ready");
  lookup_valid = 1'b1;
  lookup_line  = line;
  #1;
  check(wb_lookup_hit, "lookup misses the victim taken in this cycle");
  next();
  victim_req = '0;
  check(wb_lookup_hit, "lookup misses the victim");
  lookup_valid = 1'b0;
  wait_req(CMD_WRITE_BACK, line, SrcTagWbBase);
  bcast(t, Other, 0, CMD_READ_SHARED, line, 60);
  resp(t, r);
  check(r.owner && r.shared && !r.kill, "unordered victim did not supply");
  wait_beats(60, line, 6);
  wait_req(CMD_WRITE_BACK, line, SrcTagWbBase);
  bcast(t, Self, SrcTagWbBase, CMD_WRITE_BACK, line, 61);
  resp(t, r);
  check(!r.kill, "own WriteBack killed");
  wait_beats(61, line, 6);
  bcast(t, Other, 0, CMD_READ_SHARED, line, 62);
  resp(t, r);
  check(r.kill, "ordered WriteBack did not kill");
  cmpl(SrcTagWbBase);
  next(2);
  check(wake_log.size() == 1 && wake_log[0].wb_free && wake_log[0].line == line,
        "victim free not woken");
  bcast(t, Other, 0, CMD_READ_SHARED, line, 63);
  resp(t, r);
  check(!r.kill && !r.owner, "freed victim still answers");
endtask

// A unique request takes a victim's ownership and cancels its WriteBack
task automatic test_victim_given();
  logic [LineAddrW-1:0] line = mkline('h0cafe, 65);
  bus_sresp_t r;
  int t;
  for (int b = 0; b < Banks; b++) begin
    array_q[b][65][1] = half_of(line, b, 8);
  end
  victim_req.valid = 1'b1;
  victim_req.line  = line;
  victim_req.way   = 2'd1;
  victim_req.state = LS_O;
  next();
  victim_req = '0;
  wait_req(CMD_WRITE_BACK, line, SrcTagWbBase);
  bcast(t, Other, 0, CMD_READ_UNIQUE, line, 70);
  resp(t, r);
  check(r.owner && !r.kill, "victim did not supply on ReadUnique");
  wait_beats(70, line, 8);
  next(4);
  check(!bus_req.valid, "cancelled WriteBack still requested");
  check(wake_log.size() == 1 && wake_log[0].wb_free, "given victim not freed");
  // A stale grant of the cancelled WriteBack is killed by the L1 itself
  bcast(t, Self, SrcTagWbBase, CMD_WRITE_BACK, line, 71);
  resp(t, r);
  check(r.kill, "stale WriteBack grant not killed");
endtask

// Upgrade of an S line: read through the side ports, merge, install M
task automatic test_upgrade();
  logic [LineAddrW-1:0] line = mkline('h0aaaa, 12);
  logic [WordW-1:0] data = 64'h0123456789abcdef;
  logic [BeatW-1:0] half;
  bus_sresp_t r;
  int t;
  set_line(line, 1, LS_S, 3);
  alloc(line, 1, MREQ_UPGRADE, store_target(2, 4, 2, 8'hff, data));
  wait_req(CMD_UPGRADE, line, 0);
  bcast(t, Self, 0, CMD_UPGRADE, line, 80);
  resp(t, r);
  check(!r.kill, "own Upgrade killed");
  wait_state(line, 1, LS_M);
  half = half_of(line, 0, 3);
  half[2*WordW+:WordW] = data;
  check(wrote_half(line, 1, 0, half), "upgraded bank 0 row");
  check(wrote_half(line, 1, 1, half_of(line, 1, 3)), "upgraded bank 1 row");
  check(sb_log.size() == 1 && !sb_log[0].err, "upgrade store not reported");
endtask

// An Upgrade that loses its line before the grant becomes a ReadUnique
task automatic test_upgrade_lost();
  logic [LineAddrW-1:0] line = mkline('h0bbbb, 13);
  bus_sresp_t r;
  int t;
  set_line(line, 0, LS_S, 3);
  alloc(line, 0, MREQ_UPGRADE, store_target(0, 1, 6, 8'hf0, 64'hffff_0000_0000_0000));
  wait_req(CMD_UPGRADE, line, 0);
  bcast(t, Other, 2, CMD_READ_UNIQUE, line, 81);
  resp(t, r);
  check(!r.kill && !r.owner && !r.shared, "UPG_S answer to ReadUnique");
  wait_state(line, 0, LS_FILL);
  bcast(t, Self, 0, CMD_UPGRADE, line, 82);
  resp(t, r);
  check(r.kill, "stale Upgrade grant not killed");
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 83);
  resp(t, r);
  check(!r.kill, "reissued ReadUnique killed");
  next(2);
  send_beats(83, line, 11);
  wait_state(line, 0, LS_M);
endtask

// The window holds unkilled broadcasts and drops self-killed ones
task automatic test_window();
  logic [LineAddrW-1:0] line = mkline('h06666, 50);
  logic [LineAddrW-1:0] own = mkline('h06667, 51);
  bus_sresp_t r;
  int t;
  bit seen;
  bcast(t, Other, 0, CMD_READ_SHARED, line, 90);
  resp(t, r);
  for (int k = 1; k <= 3; k++) begin
    seen = 0;
    for (int e = 0; e < SnoopWindow; e++) begin
      if (window_at[t+k][e].valid && window_at[t+k][e].line == line) seen = 1;
    end
    check(seen, $sformatf("line missing from the window at T+%0d", k));
  end
  alloc(own, 0, MREQ_UNIQUE, store_target(0, 0, 0, 8'h01, 64'h1));
  wait_req(CMD_READ_UNIQUE, own, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, own, 91);
  next(6);
  bcast(t, Other, 0, CMD_READ_SHARED, own, 92);
  resp(t, r);
  check(r.kill, "ordered line not killed");
  for (int k = 2; k <= 3; k++) begin
    for (int e = 0; e < SnoopWindow; e++) begin
      check(!(window_at[t+k][e].valid && window_at[t+k][e].line == own),
            $sformatf("self-killed line in the window at T+%0d", k));
    end
  end
  send_beats(91, own, 1);
  wait_state(own, 0, LS_M);
endtask

// A line-buffer response that waits its limit raises urgent
task automatic test_rsp_urgent();
  logic [LineAddrW-1:0] line = mkline('h05050, 7);
  bus_sresp_t r;
  int t;
  rsp_ready = 1'b0;
  alloc(line, 3, MREQ_SHARED, load_target(3, 7, 4));
  lookup_valid = 1'b1;
  lookup_line  = line;
  #1;
  check(mf_lookup.mshr_hit, "lookup misses the pending MSHR");
  lookup_valid = 1'b0;
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line, 95);
  resp(t, r);
  next(2);
  send_beats(95, line, 2);
  next(12);
  check(rsp_log.size() == 0, "response sent while the port was busy");
  check(urgent_cycles > 0, "response urgent not raised");
  rsp_ready = 1'b1;
  wait_rsp(1);
  check(rsp_log[0].rsp.data == word_of(line, 4, 2), "late response data");
  wait_state(line, 3, LS_E);
endtask

// Eight misses in flight fill out of order
task automatic test_eight_misses();
  logic [LineAddrW-1:0] line [Mshrs];
  int tid [Mshrs];
  bus_sresp_t r;
  int t;
  for (int i = 0; i < Mshrs; i++) begin
    line[i] = mkline(256 + i, 16 + i);
    alloc(line[i], i % Ways, MREQ_SHARED, load_target(i % 4, i, i));
  end
  next(2);
  check(!alloc_ready, "allocation ready with every MSHR taken");
  for (int i = 0; i < Mshrs; i++) begin
    int n = 0;
    int tag;
    while (!bus_req.valid && n < Wait) begin
      next();
      n++;
    end
    tag      = int'(bus_req.src_tag);
    tid[tag] = 32 + tag;
    bcast(t, Self, tag, bus_req.cmd, bus_req.line, 32 + tag);
    next();
  end
  next(6);
  for (int i = Mshrs - 1; i >= 0; i--) begin
    send_beats(tid[i], line[i], i);
  end
  wait_rsp(Mshrs);
  foreach (rsp_log[k]) begin
    int i = int'(rsp_log[k].rsp.tag);
    check(rsp_log[k].rsp.data == word_of(line[i], i, i), $sformatf("data of miss %0d", i));
  end
  next(10);
  check(alloc_ready, "MSHRs not freed");
endtask

localparam int TestCount = 26;

task automatic run(string name, int id);
  int errors_at_start = errors;
  reset_all();
  $display("test %s", name);
  unique case (id)
    -1: test_random();
    0: test_load_fill();
    1: test_store_fill();
    2: test_kill_retry();
    3: test_kill_until_install();
    4: test_snarf(0);
    5: test_snarf(1);
    6: test_snarf_killed();
    7: test_store_error();
    8: test_supply();
    9: test_supply_busy();
    10: test_clean_states();
    11: test_victim();
    12: test_victim_given();
    13: test_upgrade();
    14: test_upgrade_lost();
    15: test_window();
    16: test_rsp_urgent();
    17: test_eight_misses();
    18: test_merge_loads();
    19: test_merge_store_before_grant();
    20: test_merge_store_granted();
    21: test_merge_store_at_grant();
    22: test_merge_error(0);
    23: test_merge_error(1);
    24: test_merge_upgrade();
    default: test_reissue_after_copy();
  endcase
  next(5);
  if (errors == errors_at_start) begin
    passed++;
    $display("  pass");
  end else begin
    failed++;
    $display("  FAIL (%0d errors)", errors - errors_at_start);
  end
endtask

// Run the directed tests in order, or the random test alone. Every test is started from
// this one call of run, because Verilator copies a task body into each of its call sites.
task automatic run_tests(bit random_only);
  string names[TestCount] = '{
    "load_fill",
    "store_fill",
    "kill_retry",
    "kill_until_install",
    "snarf",
    "snarf_axi_error",
    "snarf_killed",
    "store_axi_error",
    "supply",
    "supply_busy",
    "clean_states",
    "victim",
    "victim_given",
    "upgrade",
    "upgrade_lost",
    "window",
    "rsp_urgent",
    "eight_misses",
    "merge_loads",
    "merge_store_before_grant",
    "merge_store_granted",
    "merge_store_at_grant",
    "merge_axi_error",
    "merge_snarf_axi_error",
    "merge_upgrade",
    "reissue_after_copy"
  };
  int first = random_only ? -1 : 0;
  int last  = random_only ? -1 : TestCount - 1;
  for (int id = first; id <= last; id++) begin
    run((id < 0) ? "random" : names[id], id);
  end
endtask
