// Design-review and protocol-model cases, included in the test runner

  task automatic push_op(int unsigned core, int unsigned thread, core_op_e op,
                         longint unsigned line, int unsigned word, logic [63:0] data = '0,
                         int unsigned gap = 0, logic [7:0] be = 8'hff);
    core_req_t req;
    req = make_req(op, line_addr(line, word), be, data);
    push_script(core, thread, req, gap);
  endtask

  // Last response of one thread to one operation on one line, from the event log
  function automatic bit find_response(int unsigned gid, core_op_e op, longint unsigned line,
                                       output logic [63:0] data, output rsp_status_e status);
    bit found;
    found = 1'b0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogResponse) && (event_log[index].gid == gid) &&
          (event_log[index].op == op) && (event_log[index].line == line)) begin
        data   = event_log[index].data;
        status = event_log[index].status;
        found  = 1'b1;
      end
    end
    return found;
  endfunction

  task automatic expect_response(int unsigned gid, core_op_e op, longint unsigned line,
                                 logic [63:0] data, rsp_status_e status, string what);
    logic [63:0] seen_data;
    rsp_status_e seen_status;
    bit found;
    found = find_response(gid, op, line, seen_data, seen_status);
    expect_true(found && (seen_status == status) && (seen_data == data),
                $sformatf("%s: %s answered 0x%016x %s, expected 0x%016x %s", what, op.name(),
                          seen_data, seen_status.name(), data, status.name()));
  endtask

  // Print the event log of a round when +dump_log is given
  function automatic void dump_log(string what);
    if (!$test$plusargs("dump_log")) return;
    $display("event log of %s:", what);
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      case (record.kind)
        LogCommit:
        $display("  [%0d] commit %s src %0d line 0x%0x killed %0d shared %0d owner %0d tid %0d",
                 record.cycle, record.commit.cmd.name(), record.commit.src, record.line,
                 record.commit.killed, record.commit.shared, record.commit.owner, record.tid);
        LogAccept, LogResponse:
        $display("  [%0d] %s thread %0d %s line 0x%0x tag %0d", record.cycle,
                 (record.kind == LogAccept) ? "accept" : "response", record.gid,
                 record.op.name(), record.line, record.tag);
        default: ;
      endcase
    end
  endfunction

  // DR-06: load miss, store, load on one word of one thread
  task automatic test_load_store_load_miss();
    log_events = 1'b1;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      logic [63:0] value;
      line  = (SharedBase >> OffsetW) + 1024 + round;
      value = {$urandom, $urandom};
      event_log.delete();
      push_op(0, round % ThreadsPerCore, OP_LOAD, line, 3);
      push_op(0, round % ThreadsPerCore, OP_STORE, line, 3, value, round % 3);
      push_op(0, round % ThreadsPerCore, OP_LOAD, line, 3, '0, round % 2);
      wait_idle("load, store, load");
      expect_response(round % ThreadsPerCore, OP_LOAD, line, value, RSP_OKAY,
                      "the load after the store");
    end
  endtask

  // DR-08: a dropped store makes the next fence answer ERROR and the one after OKAY
  task automatic test_store_error_fence();
    log_events = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (DecErrBase >> OffsetW) + 40 + round;
      event_log.delete();
      push_op(round % 2, round, OP_STORE, line, round, {$urandom, $urandom});
      push_script(round % 2, round, make_fence(4'b0011, 4'b0011));
      wait_idle("store to a DECERR line and fence");
      expect_response((round % 2) * ThreadsPerCore + round, OP_FENCE, 0, '0, RSP_ERROR,
                      "the fence after a dropped store");
      event_log.delete();
      push_script(round % 2, round, make_fence(4'b0011, 4'b0011));
      wait_idle("second fence");
      expect_response((round % 2) * ThreadsPerCore + round, OP_FENCE, 0, '0, RSP_OKAY,
                      "the second fence");
    end
  endtask

  // DR-04: a store merges into core 1's granted ReadShared while core 0 snarfs the same line
  task automatic test_store_after_grant();
    int unsigned upgrades;
    steady_memory();
    log_events = 1'b1;
    upgrades = 0;
    for (int round = 0; round < 32; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1100 + round;
      event_log.delete();
      push_op(1, 0, OP_LOAD, line, 0);
      push_op(1, 1, OP_STORE, line, 1, {$urandom, $urandom}, round % 8);
      push_op(0, 0, OP_LOAD, line, 2, '0, round / 8);
      push_script(1, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("load, store and snarf");
      dump_log($sformatf("round %0d", round));
      if (find_event(LogCommit, line, 1, CMD_UPGRADE, 0, -1) >= 0) upgrades++;
    end
    $display("corner: core 1 upgraded after its shared fill in %0d of 32 rounds", upgrades);
    expect_true(upgrades > 0, "no round made core 1 upgrade after a store that missed its grant");
  endtask

  // MF-1: a store to B while a ReadShared of B waits on the busy supply entry of A
  task automatic test_rule3_supply_kill();
    int unsigned kills;
    steady_memory();
    log_events = 1'b1;
    kills = 0;
    for (int round = 0; round < 32; round++) begin
      longint unsigned line_a;
      longint unsigned line_b;
      line_a = (SharedBase >> OffsetW) + 1200 + 2 * round;
      line_b = line_a + 1;
      push_op(0, 0, OP_STORE, line_a, 0, {$urandom, $urandom});
      push_op(0, 0, OP_STORE, line_b, 0, {$urandom, $urandom});
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("make A and B dirty");
      event_log.delete();
      push_op(1, 0, OP_LOAD, line_a, 1);
      push_op(1, 1, OP_LOAD, line_b, 1, '0, 1 + round % 4);
      push_op(0, 1, OP_STORE, line_b, 2, {$urandom, $urandom}, round / 4);
      wait_idle("supply, read and store");
      push_op(1, 2, OP_LOAD, line_b, 2);
      wait_idle("read B back");
      if (find_event(LogCommit, line_b, 1, CMD_READ_SHARED, 1, -1) >= 0) kills++;
    end
    $display("corner: core 1's ReadShared of B was killed in %0d of 32 rounds", kills);
    expect_true(kills > 0, "no round killed core 1's ReadShared of B");
  endtask

  // DR-02: AMO, LR/SC and cbo.zero after a buffered store of the same thread
  task automatic test_amo_after_store();
    atomics_built = 1'b1;
    log_events = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      core_req_t req;
      line = (SharedBase >> OffsetW) + 1300 + round;
      push_op(0, 0, OP_LOAD, line, 0);
      push_op(0, 0, OP_STORE, line, 0, 64'h1);
      wait_idle("make the line M");
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 0, 64'd5);
      req = make_req(OP_AMO, line_addr(line), 8'hff, 64'd1);
      req.amo_fn = AMO_ADD;
      push_script(0, 0, req);
      push_op(0, 0, OP_LOAD, line, 0);
      wait_idle("store then amoadd");
      expect_response(0, OP_AMO, line, 64'd5, RSP_OKAY, "amoadd after a buffered store");
      expect_response(0, OP_LOAD, line, 64'd6, RSP_OKAY, "load after the amoadd");
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 0, 64'd7);
      push_op(0, 0, OP_LR, line, 0);
      push_op(0, 0, OP_SC, line, 0, 64'd9);
      push_op(0, 0, OP_LOAD, line, 0);
      wait_idle("store then LR/SC");
      expect_response(0, OP_LR, line, 64'd7, RSP_OKAY, "LR after a buffered store");
      expect_response(0, OP_SC, line, 64'd0, RSP_OKAY, "SC after its LR");
      expect_response(0, OP_LOAD, line, 64'd9, RSP_OKAY, "load after the SC");
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 0, 64'd3);
      push_op(0, 0, OP_CBO_ZERO, line, 0);
      push_op(0, 0, OP_LOAD, line, 0);
      wait_idle("store then cbo.zero");
      expect_response(0, OP_LOAD, line, 64'd0, RSP_OKAY, "load after cbo.zero");
    end
  endtask

  // DR-03: a release AMO waits for an older missing load of its thread
  task automatic test_release_after_miss();
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned data_line;
      longint unsigned flag_line;
      logic [63:0] flag;
      rsp_status_e status;
      core_req_t req;
      data_line = (SharedBase >> OffsetW) + 1400 + 2 * round;
      flag_line = data_line + 1;
      push_op(0, 1, OP_STORE, flag_line, 0, 64'd1);
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("set the flag");
      event_log.delete();
      push_op(0, 0, OP_LOAD, data_line, 0);
      req = make_req(OP_AMO, line_addr(flag_line), 8'h0f, 64'd0);
      req.amo_fn = AMO_SWAP;
      req.rl = 1'b1;
      push_script(0, 0, req);

      // Core 1 spins on the flag, then writes the data
      for (int spin = 0; spin < 200; spin++) begin
        push_op(1, 0, OP_LOAD, flag_line, 0);
        wait_idle("spin on the flag");
        if (find_response(ThreadsPerCore, OP_LOAD, flag_line, flag, status) && (flag == 0)) break;
      end
      push_op(1, 0, OP_STORE, data_line, 0, 64'd1);
      wait_idle("store after the flag");
      expect_true(find_response(0, OP_LOAD, data_line, flag, status) && (flag != 64'd1),
                  "the load before a release saw a store made after the release");
    end
  endtask

  // SR-5: a release store, then an acquire load of another line
  task automatic test_rcsc_order();
    atomics_built = 1'b1;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      core_req_t req;
      line = (SharedBase >> OffsetW) + 1500 + 2 * round;
      req = make_req(OP_STORE, line_addr(line), 8'hff, {$urandom, $urandom});
      req.rl = 1'b1;
      push_script(0, round % ThreadsPerCore, req);
      req = make_req(OP_LOAD, line_addr(line + 1), 8'hff, '0);
      req.aq = 1'b1;
      push_script(0, round % ThreadsPerCore, req);
      push_op(1, 0, OP_STORE, line, 1, {$urandom, $urandom}, round);
    end
  endtask

  // SR-4: AMOs on one word and stores to the next word of the same row
  task automatic test_amo_row();
    atomics_built = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1600 + round;
      for (int step = 0; step < 8; step++) begin
        core_req_t req;
        req = make_req(OP_AMO, line_addr(line, 0), 8'hff, 64'd1);
        req.amo_fn = AMO_ADD;
        push_script(0, 0, req);
        push_op(0, 1, OP_STORE, line, 1, {$urandom, $urandom});
      end
      wait_idle("AMOs and stores on one row");
      push_op(1, 0, OP_LOAD, line, 0);
      push_op(1, 0, OP_LOAD, line, 1);
      wait_idle("read the row back");
    end
  endtask

  // DR-07: AMOs on an M line while another core asks for it unique
  task automatic test_amo_vs_snoop();
    atomics_built = 1'b1;
    steady_memory();
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1700 + round;
      push_op(0, 0, OP_STORE, line, 0, 64'd0);
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("make the line M");
      for (int step = 0; step < 6; step++) begin
        core_req_t req;
        req = make_req(OP_AMO, line_addr(line), 8'hff, 64'd1);
        req.amo_fn = AMO_ADD;
        push_script(0, step % ThreadsPerCore, req);
      end
      push_op(1, 0, OP_STORE, line, 1, {$urandom, $urandom}, round % 8);
      push_op(1, 1, OP_LOAD, line, 0, '0, round % 8 + 2);
      wait_idle("AMOs against a unique request");
    end
  endtask

  // SR-2: a store from another core finishes while a thread spins LR/SC on the line
  task automatic test_lr_spin();
    atomics_built = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1800 + round;
      for (int step = 0; step < 16; step++) begin
        push_op(0, 0, OP_LR, line, 0);
        push_op(0, 0, OP_SC, line, 0, {$urandom, $urandom});
      end
      push_op(1, 0, OP_STORE, line, 0, {$urandom, $urandom}, 10 + 5 * round);
      wait_idle("LR/SC spin against a store");
    end
  endtask

  // DR-05: stores of other cores and threads wait for an open window, and the SC succeeds
  task automatic test_lrsc_window();
    atomics_built = 1'b1;
    log_events = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1900 + round;
      event_log.delete();
      push_op(0, 0, OP_LR, line, 0);
      wait_idle("LR");
      push_op(1, 0, OP_LOAD, line, 1);
      push_op(2 % NumCores, 1, OP_STORE, line, 2, {$urandom, $urandom});
      push_op(3 % NumCores, 2, OP_STORE, line, 3, {$urandom, $urandom});
      push_op(0, 1, OP_STORE, line, 4, {$urandom, $urandom});
      push_op(0, 0, OP_SC, line, 0, {$urandom, $urandom}, 20);
      wait_idle("window against loads and stores");
      expect_response(0, OP_SC, line, 64'd0, RSP_OKAY, "SC inside its window");
    end
  endtask

  // MF-2: an LR's Upgrade cancels a victim that holds the dirty line
  task automatic test_upgrade_after_victim();
    atomics_built = 1'b1;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = set_line(SetBase, 60 + round, 0);
      push_op(0, 0, OP_STORE, line, 0, {$urandom, $urandom});
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line in core 0");
      push_op(1, 0, OP_LOAD, line, 1);
      wait_idle("share it with core 1");
      axi_hold_writes = 1'b1;
      for (int way = 1; way <= Ways; way++) begin
        push_op(0, 1, OP_LOAD, set_line(SetBase, 60 + round, way), 0);
      end
      wait_idle("evict it from core 0");
      push_op(1, 0, OP_LR, line, 0);
      wait_idle("LR in core 1");
      axi_hold_writes = 1'b0;
      for (int way = 1; way <= Ways; way++) begin
        push_op(1, 1, OP_LOAD, set_line(SetBase, 60 + round, way), 0);
      end
      wait_idle("evict it from core 1");
      push_op(0, 2, OP_LOAD, line, 0);
      wait_idle("read it back in core 0");
    end
  endtask

  // DR-01: a ReadUnique and an LR meet a committed MakeUnique that has not installed yet
  task automatic test_zero_then_unique();
    atomics_built = 1'b1;
    steady_memory();
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 2000 + round;
      push_op(0, 0, OP_CBO_ZERO, line, 0);
      push_op(1, 0, OP_LR, line, 0, '0, round % 8);
      push_op(1, 1, OP_STORE, line, 1, {$urandom, $urandom}, round % 8);
      wait_idle("cbo.zero against LR and a store");
    end
  endtask

  // DR-07: stores stream into an M line while another core cleans it
  task automatic test_store_vs_clean();
    atomics_built = 1'b1;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 2100 + round;
      push_op(0, 0, OP_STORE, line, 0, {$urandom, $urandom});
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("make the line M");
      for (int step = 0; step < 8; step++) begin
        push_op(0, step % ThreadsPerCore, OP_STORE, line, step, {$urandom, $urandom});
      end
      push_op(1, 0, OP_CBO_CLEAN, line, 0, '0, round);
      wait_idle("stores against cbo.clean");
    end
  endtask

  // DR-09: a clean of the core's own M line while its victim entries wait for AXI writes
  task automatic test_self_clean_full_wb();
    longint unsigned line;
    atomics_built = 1'b1;
    line = (SharedBase >> OffsetW) + 2200;
    push_op(0, 0, OP_STORE, line, 0, {$urandom, $urandom});
    for (int way = 0; way <= Ways; way++) begin
      push_op(0, 1, OP_STORE, set_line(SetBase, 70, way), 0, {$urandom, $urandom});
    end
    push_script(0, 1, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the victims");
    axi_hold_writes = 1'b1;
    for (int set = 71; set < 75; set++) begin
      for (int way = 0; way <= Ways; way++) begin
        push_op(0, 2, OP_STORE, set_line(SetBase, set, way), 0, {$urandom, $urandom});
      end
    end
    push_op(0, 0, OP_CBO_CLEAN, line, 0, '0, 40);
    wait_cycles(400);
    axi_hold_writes = 1'b0;
    wait_idle("clean with full victim entries");
  endtask
