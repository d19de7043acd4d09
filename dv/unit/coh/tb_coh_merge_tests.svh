// MSHR target merging tests

// Four loads from four threads, merged before and after the grant, answered in arrival order
task automatic test_merge_loads();
  logic [LineAddrW-1:0] line = mkline('h05151, 21);
  bus_sresp_t r;
  int t;
  alloc(line, 2, MREQ_SHARED, load_target(0, 1, 1));
  merge(line, load_target(1, 2, 2));
  wait_req(CMD_READ_SHARED, line, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line, 33);
  merge(line, load_target(2, 3, 3));
  resp(t, r);
  check(!r.kill, "own ReadShared killed");
  merge(line, load_target(3, 4, 4));
  no_merge(line, load_target(0, 5, 5));
  next(2);
  send_beats(33, line, 6);
  wait_rsp(4);
  for (int k = 0; k < 4; k++) begin
    check(rsp_log[k].rsp.thread == 2'(k) && rsp_log[k].rsp.tag == 3'(k + 1),
          $sformatf("response %0d out of arrival order", k));
    check(rsp_log[k].rsp.data == word_of(line, k + 1, 6) && rsp_log[k].rsp.status == RSP_OKAY,
          $sformatf("response %0d data", k));
  end
  wait_state(line, 2, LS_E);
  check(wake_log.size() == 1, "one wakeup for the merged line");
endtask

// A store merged before the grant turns the ReadShared into a ReadUnique and installs M
task automatic test_merge_store_before_grant();
  logic [LineAddrW-1:0] line = mkline('h06161, 22);
  logic [WordW-1:0] data = 64'h0000_0000_dead_beef;
  logic [BeatW-1:0] half;
  bus_sresp_t r;
  int t;
  alloc(line, 0, MREQ_SHARED, load_target(1, 0, 2));
  merge(line, store_target(2, 6, 2, 8'h0f, data));
  merge(line, load_target(3, 1, 2));
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 34);
  resp(t, r);
  next(2);
  rsp_ready = 1'b0;
  send_beats(34, line, 7);
  no_merge(line, load_target(0, 2, 2));
  rsp_ready = 1'b1;
  wait_rsp(2);
  check(rsp_log[0].rsp.data == word_of(line, 2, 7), "older load saw the merged store");
  check(rsp_log[1].rsp.data == {word_of(line, 2, 7)[63:32], data[31:0]},
        "younger load missed the merged store");
  wait_state(line, 0, LS_M);
  check(sb_log.size() == 1 && sb_log[0].idx == 3'd6 && !sb_log[0].err, "store not reported");
  half = half_of(line, 0, 7);
  half[2*WordW+:32] = data[31:0];
  check(wrote_half(line, 0, 0, half), "merged store not written");
  check(perf_log.size() == 3 && perf_log[1].kind == PERF_STORE, "perform order");
endtask

// A store merges after the grant of a ReadShared and into a snarfing entry, and the ReadShared
// stays. An E install performs the store and installs M. An S install serves the load ahead,
// installs LS_UPG_S and goes on as an Upgrade that serves the store and the load behind it.
task automatic test_merge_store_granted();
  logic [LineAddrW-1:0] line_a = mkline('h07171, 23);
  logic [LineAddrW-1:0] line_b = mkline('h07172, 24);
  logic [BeatW-1:0] half;
  bus_sresp_t r;
  int t;

  // Store after the grant, no other holder, E fill
  alloc(line_a, 1, MREQ_SHARED, load_target(0, 0, 0));
  wait_req(CMD_READ_SHARED, line_a, 0);
  bcast(t, Self, 0, CMD_READ_SHARED, line_a, 35);
  merge(line_a, store_target(1, 2, 0, 8'hff, 64'h1));
  merge(line_a, load_target(1, 1, 0));
  resp(t, r);
  check(!r.kill, "granted ReadShared killed after a store merged");

  // Store into a snarfing entry, S fill. The way's tag is written as the miss allocation
  // writes it, so that the Upgrade finds its line.
  set_line(line_b, 3, LS_I, 0);
  alloc(line_b, 3, MREQ_SHARED, load_target(2, 2, 5));
  wait_req(CMD_READ_SHARED, line_b, 1);
  bcast(t, Other, 4, CMD_READ_SHARED, line_b, 36);
  resp(t, r);
  check(r.shared && !r.kill, "snarfer did not answer shared");
  next(2);
  merge(line_b, store_target(3, 3, 5, 8'hff, 64'h2));
  merge(line_b, load_target(3, 4, 5));

  send_beats(35, line_a, 1);
  send_beats(36, line_b, 2);
  wait_rsp(3);
  wait_state(line_a, 1, LS_M);
  wait_state(line_b, 3, LS_UPG_S);
  check(sb_log.size() == 1 && sb_log[0].idx == 3'd2 && !sb_log[0].err,
        "store merged after the grant not performed at the E install");
  half = half_of(line_a, 0, 1);
  half[0+:WordW] = 64'h1;
  check(wrote_half(line_a, 1, 0, half), "store merged after the grant not written");

  // Upgrade from the same entry, store and younger load held until it commits
  wait_req(CMD_UPGRADE, line_b, 1);
  check(rsp_log.size() == 3, "load behind the store answered before the Upgrade");
  check(sb_log.size() == 1, "store into the snarfing entry performed before the Upgrade");
  bcast(t, Self, 1, CMD_UPGRADE, line_b, 37);
  resp(t, r);
  check(!r.kill, "own Upgrade killed");
  wait_rsp(4);
  wait_state(line_b, 3, LS_M);
  check(sb_log.size() == 2 && sb_log[1].idx == 3'd3 && !sb_log[1].err,
        "store into the snarfing entry not performed after the Upgrade");
  half = half_of(line_b, 1, 2);
  half[1*WordW+:WordW] = 64'h2;
  check(wrote_half(line_b, 3, 1, half), "store after the Upgrade not written");

  // Responses per thread and tag
  foreach (rsp_log[i]) begin
    logic [WordW-1:0] expect_data;
    case ({rsp_log[i].rsp.thread, rsp_log[i].rsp.tag})
      {2'd0, 3'd0}: expect_data = word_of(line_a, 0, 1);
      {2'd1, 3'd1}: expect_data = 64'h1;
      {2'd2, 3'd2}: expect_data = word_of(line_b, 5, 2);
      {2'd3, 3'd4}: expect_data = 64'h2;
      default:      expect_data = 'x;
    endcase
    check((rsp_log[i].rsp.data === expect_data) && (rsp_log[i].rsp.status == RSP_OKAY),
          $sformatf("thread %0d tag %0d load returned %h, expected %h", rsp_log[i].rsp.thread,
                    rsp_log[i].rsp.tag, rsp_log[i].rsp.data, expect_data));
  end
  check(rsp_log[3].rsp.thread == 2'd3, "last response not the load behind the Upgrade");
endtask

// A store merging in the cycle of a ReadShared grant leaves that grant to the self-kill
task automatic test_merge_store_at_grant();
  logic [LineAddrW-1:0] line = mkline('h08181, 25);
  mshr_target_t st;
  bus_snoop_t s;
  bus_sresp_t r;
  int t;
  alloc(line, 2, MREQ_SHARED, load_target(0, 3, 4));
  wait_req(CMD_READ_SHARED, line, 0);
  st = store_target(1, 5, 4, 8'hf0, 64'h1234_5678_0000_0000);
  t         = cyc + 1;
  s         = '0;
  s.valid   = 1'b1;
  s.tid     = 6'd37;
  s.src     = Self;
  s.src_tag = '0;
  s.cmd     = CMD_READ_SHARED;
  s.line    = line;
  snoop_at[t]      = s;
  force_kill_at[t] = 1'b0;
  cm_shared_at[t]  = 1'b0;
  cm_owner_at[t]   = 1'b0;
  merge(line, st);
  resp(t, r);
  check(r.kill, "ReadShared granted with the store merge not killed");
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 38);
  resp(t, r);
  check(!r.kill, "ReadUnique killed");
  next(2);
  send_beats(38, line, 3);
  wait_state(line, 2, LS_M);
  check(sb_log.size() == 1 && !sb_log[0].err, "store not reported");
endtask

// An AXI error reaches every merged target, the snarfer's included
task automatic test_merge_error(bit snarf);
  logic [LineAddrW-1:0] line = mkline('h09191, 26);
  bus_sresp_t r;
  int t;
  int tid = snarf ? 40 : 39;
  if (snarf) begin
    alloc(line, 0, MREQ_SHARED, load_target(0, 0, 0));
    merge(line, load_target(1, 1, 1));
    wait_req(CMD_READ_SHARED, line, 0);
    bcast(t, Other, 3, CMD_READ_SHARED, line, tid);
    merge(line, load_target(2, 2, 2));
    merge(line, load_target(3, 3, 3));
  end else begin
    alloc(line, 0, MREQ_UNIQUE, store_target(0, 0, 0, 8'hff, 64'h7));
    merge(line, load_target(1, 1, 1));
    merge(line, store_target(2, 2, 2, 8'h01, 64'h8));
    wait_req(CMD_READ_UNIQUE, line, 0);
    bcast(t, Self, 0, CMD_READ_UNIQUE, line, tid);
    merge(line, load_target(3, 3, 3));
  end
  resp(t, r);
  next(2);
  send_beats(tid, line, 0, 1);
  wait_state(line, 0, LS_I);
  if (snarf) begin
    check(rsp_log.size() == 4, "errored snarf did not answer every load");
  end else begin
    check(rsp_log.size() == 2, "errored fill did not answer both loads");
    check(sb_log.size() == 2 && sb_log[0].err && sb_log[1].err, "stores not dropped with error");
  end
  foreach (rsp_log[k]) begin
    check(rsp_log[k].rsp.status == RSP_ERROR, "merged load not answered ERROR");
  end
  check(err_log.size() == (snarf ? 0 : 2), "error events");
  foreach (err_log[k]) begin
    check(err_log[k].kind == ERR_STORE_DROP, "only dropped stores are logged here");
  end
  check(perf_log.size() == 0, "errored target performed");
  check(!any_write(), "errored fill written to the array");
endtask

// Loads and stores merge into an Upgrade and into an entry allocated in the same cycle
task automatic test_merge_upgrade();
  logic [LineAddrW-1:0] line = mkline('h0a1a1, 27);
  logic [LineAddrW-1:0] line_b = mkline('h0a1a2, 27);
  logic [MshrW-1:0] idx;
  bit taken;
  bus_sresp_t r;
  int t;
  set_line(line, 1, LS_S, 5);
  alloc(line, 1, MREQ_UPGRADE, store_target(0, 1, 3, 8'hff, 64'h99));
  merge(line, load_target(1, 2, 3));
  merge(line, store_target(2, 3, 4, 8'hff, 64'haa));
  wait_req(CMD_UPGRADE, line, 0);
  bcast(t, Self, 0, CMD_UPGRADE, line, 41);
  merge(line, load_target(3, 4, 4));
  resp(t, r);
  wait_rsp(2);
  check(rsp_log[0].rsp.data == 64'h99 && rsp_log[1].rsp.data == 64'haa,
        "loads merged into the Upgrade did not see the older stores");
  wait_state(line, 1, LS_M);
  check(sb_log.size() == 2, "stores merged into the Upgrade not reported");

  // Look up while the allocation of the same line is in S2
  lookup_valid = 1'b1;
  lookup_line  = line_b;
  lookup_store = 1'b1;
  alloc_req        = '0;
  alloc_req.valid  = 1'b1;
  alloc_req.line   = line_b;
  alloc_req.way    = 2'd2;
  alloc_req.req    = MREQ_SHARED;
  alloc_req.target = load_target(0, 5, 0);
  #1;
  taken = mf_lookup.mshr_hit && mf_lookup.mshr_merge_ok;
  idx   = mf_lookup.mshr_idx;
  next();
  lookup_valid = 1'b0;
  lookup_store = 1'b0;
  alloc_req    = '0;
  check(taken, "store not offered a merge into the entry allocated in the same cycle");
  if (taken) begin
    alloc_req          = '0;
    alloc_req.valid    = 1'b1;
    alloc_req.merge    = 1'b1;
    alloc_req.mshr_idx = idx;
    alloc_req.line     = line_b;
    alloc_req.target   = store_target(1, 6, 0, 8'hff, 64'hbb);
    next();
    alloc_req = '0;
  end
  wait_req(CMD_READ_UNIQUE, line_b, int'(idx));
endtask

// An Upgrade of an O line loses it while the copy waits: the reissued ReadUnique is killed until
// the copy's final state is written, and then installs M
task automatic test_reissue_after_copy();
  logic [LineAddrW-1:0] line = mkline('h0b2b2, 28);
  bus_sresp_t r;
  int t;
  set_line(line, 3, LS_O, 8);
  alloc(line, 3, MREQ_UPGRADE, store_target(1, 2, 5, 8'hff, 64'h77));
  tb_state_wr = '{valid: 1'b1, set: set_of_line(line), way: 2'd3, state: LS_UPG_O};
  next();
  tb_state_wr = '0;
  wait_req(CMD_UPGRADE, line, 0);
  side_enable = '0;
  bcast(t, Other, 6, CMD_READ_UNIQUE, line, 45);
  resp(t, r);
  check(r.owner && !r.kill, "UPG_O line did not answer owner");
  wait_state(line, 3, LS_COPY_I);
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 46);
  resp(t, r);
  check(r.kill, "own ReadUnique not killed while the line is in copyback");
  side_enable = '1;
  wait_beats(45, line, 8);
  wait_state(line, 3, LS_FILL);
  wait_req(CMD_READ_UNIQUE, line, 0);
  bcast(t, Self, 0, CMD_READ_UNIQUE, line, 47);
  resp(t, r);
  check(!r.kill, "own ReadUnique killed after the copy");
  next(2);
  send_beats(47, line, 9);
  wait_state(line, 3, LS_M);
  check(state_q[set_of_line(line)][3] == LS_M, "line not left in M");
endtask
