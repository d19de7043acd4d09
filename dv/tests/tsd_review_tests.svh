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
        LogAccept, LogResponse, LogPerfRecord:
        $display("  [%0d] %s thread %0d %s line 0x%0x tag %0d data 0x%016x", record.cycle,
                 record.kind.name(), record.gid, record_op(record).name(), record.line, record.tag,
                 record.data);
        LogRequest:
        $display("  [%0d] request agent %0d valid %0d %s line 0x%0x", record.cycle, record.agent,
                 record.bus_req.valid, record.bus_req.cmd.name(), record.bus_req.line);
        LogAnswer:
        $display("  [%0d] answer agent %0d tid %0d line 0x%0x shared %0d owner %0d kill %0d",
                 record.cycle, record.agent, record.tid, record.line, record.sresp.shared,
                 record.sresp.owner, record.sresp.kill);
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
      value = stim_dword(StreamTest);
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
      push_op(round % 2, round, OP_STORE, line, round, stim_dword(StreamTest));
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
      push_op(1, 1, OP_STORE, line, 1, stim_dword(StreamTest), round % 8);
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
      push_op(0, 0, OP_STORE, line_a, 0, stim_dword(StreamTest));
      push_op(0, 0, OP_STORE, line_b, 0, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("make A and B dirty");
      event_log.delete();
      push_op(1, 0, OP_LOAD, line_a, 1);
      push_op(1, 1, OP_LOAD, line_b, 1, '0, 1 + round % 4);
      push_op(0, 1, OP_STORE, line_b, 2, stim_dword(StreamTest), round / 4);
      wait_idle("supply, read and store");
      push_op(1, 2, OP_LOAD, line_b, 2);
      wait_idle("read B back");
      if (find_event(LogCommit, line_b, 1, CMD_READ_SHARED, 1, -1) >= 0) kills++;
    end
    $display("corner: core 1's ReadShared of B was killed in %0d of 32 rounds", kills);
    expect_true(kills > 0, "no round killed core 1's ReadShared of B");
  endtask

  // Operation of a log record; a perform record names its operation by the perform kind
  function automatic core_op_e record_op(log_rec_t record);
    if (record.kind != LogPerfRecord) return record.op;
    case (record.perf.kind)
      PERF_LOAD: return OP_LOAD;
      PERF_STORE: return OP_STORE;
      PERF_AMO: return OP_AMO;
      PERF_LR: return OP_LR;
      PERF_SC: return OP_SC;
      default: return OP_CBO_ZERO;
    endcase
  endfunction

  // Accepts, responses and performs of a thread (gid), or of any with -1, after a cycle
  function automatic longint first_event(log_kind_e kind, int gid, int op, longint unsigned line,
                                         longint after);
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind != kind) || (record.cycle <= after) || (record.line != line)) continue;
      if ((gid >= 0) && (record.gid != gid)) continue;
      if ((op >= 0) && (record_op(record) != core_op_e'(op))) continue;
      return record.cycle;
    end
    return -1;
  endfunction

  function automatic longint last_event(log_kind_e kind, int gid, int op, longint unsigned line);
    longint found;
    found = -1;
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind != kind) || (record.line != line)) continue;
      if ((gid >= 0) && (record.gid != gid)) continue;
      if ((op >= 0) && (record_op(record) != core_op_e'(op))) continue;
      found = record.cycle;
    end
    return found;
  endfunction

  // First new request of an agent for a command on a line after a cycle
  function automatic longint first_request(int agent, bus_cmd_e cmd, longint unsigned line,
                                           longint after);
    foreach (event_log[index]) begin
      log_rec_t record;
      record = event_log[index];
      if ((record.kind == LogRequest) && (record.cycle > after) && (record.agent == agent) &&
          record.bus_req.valid && (record.bus_req.cmd == cmd) && (record.bus_req.line == line)) begin
        return record.cycle;
      end
    end
    return -1;
  endfunction

  // First kill that an agent answered on a line after a cycle, to a transaction of src and
  // command cmd (-1 for any), read from the answer and the kill commit one cycle later
  function automatic longint first_kill(int killer, int src, int cmd, longint unsigned line,
                                        longint after);
    foreach (event_log[index]) begin
      log_rec_t answer;
      answer = event_log[index];
      if ((answer.kind != LogAnswer) || !answer.sresp.kill || (answer.cycle <= after) ||
          (answer.line != line) || ((killer >= 0) && (answer.agent != killer))) begin
        continue;
      end
      foreach (event_log[later]) begin
        log_rec_t commit;
        commit = event_log[later];
        if ((commit.kind == LogCommit) && (commit.cycle == answer.cycle + 1) &&
            (commit.commit.tid == answer.tid) && ((src < 0) || (commit.commit.src == AgentW'(src))) &&
            ((cmd < 0) || (commit.commit.cmd == bus_cmd_e'(cmd)))) begin
          return answer.cycle;
        end
      end
    end
    return -1;
  endfunction

  function automatic int count_events(log_kind_e kind, longint after, longint ending);
    int count;
    count = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == kind) && (event_log[index].cycle > after) &&
          (event_log[index].cycle < ending)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic core_req_t make_amo(amo_fn_e fn, longint unsigned addr, logic [7:0] be,
                                         logic [63:0] data, bit aq = 1'b0, bit rl = 1'b0);
    core_req_t req;
    req = make_req(OP_AMO, addr, be, data);
    req.amo_fn = fn;
    req.aq = aq;
    req.rl = rl;
    return req;
  endfunction

  // DR-02: AMO, LR/SC and cbo.zero after a buffered store of the same thread
  task automatic test_amo_after_store();
    int unsigned waited[3];
    atomics_built = 1'b1;
    log_events = 1'b1;
    waited = '{0, 0, 0};
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1300 + round;
      push_op(0, 0, OP_LOAD, line, 0);
      push_op(0, 0, OP_STORE, line, 0, 64'h1);
      wait_idle("make the line M");
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 0, 64'd5);
      push_script(0, 0, make_amo(AMO_ADD, line_addr(line), 8'hff, 64'd1));
      push_op(0, 0, OP_LOAD, line, 0);
      wait_idle("store then amoadd");
      expect_response(0, OP_AMO, line, 64'd5, RSP_OKAY, "amoadd after a buffered store");
      expect_response(0, OP_LOAD, line, 64'd6, RSP_OKAY, "load after the amoadd");
      waited[0] += store_still_buffered(line, OP_AMO);
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 0, 64'd7);
      push_op(0, 0, OP_LR, line, 0);
      push_op(0, 0, OP_SC, line, 0, 64'd9);
      push_op(0, 0, OP_LOAD, line, 0);
      wait_idle("store then LR/SC");
      expect_response(0, OP_LR, line, 64'd7, RSP_OKAY, "LR after a buffered store");
      expect_response(0, OP_SC, line, 64'd0, RSP_OKAY, "SC after its LR");
      expect_response(0, OP_LOAD, line, 64'd9, RSP_OKAY, "load after the SC");
      waited[1] += store_still_buffered(line, OP_LR);
      event_log.delete();
      push_op(0, 0, OP_STORE, line, 0, 64'd3);
      push_op(0, 0, OP_CBO_ZERO, line, 0);
      push_op(0, 0, OP_LOAD, line, 0);
      wait_idle("store then cbo.zero");
      expect_response(0, OP_LOAD, line, 64'd0, RSP_OKAY, "load after cbo.zero");
      waited[2] += store_still_buffered(line, OP_CBO_ZERO);
    end
    $display("corner: the store was still buffered when the AMO, LR and cbo.zero came in %0d, %0d and %0d of 8 rounds",
             waited[0], waited[1], waited[2]);
    expect_true((waited[0] > 0) && (waited[1] > 0) && (waited[2] > 0),
                "no round put an AMO, LR or cbo.zero behind a buffered store of its thread");
  endtask

  // The operation was taken while the thread's store to its line had not performed, and the
  // operation performed after it
  function automatic bit store_still_buffered(longint unsigned line, core_op_e op);
    longint store_perform;
    longint op_accept;
    longint op_perform;
    store_perform = first_event(LogPerfRecord, 0, OP_STORE, line, -1);
    op_accept = first_event(LogAccept, 0, op, line, -1);
    op_perform = first_event(LogPerfRecord, 0, op, line, -1);
    expect_true((store_perform >= 0) && (op_perform > store_perform), $sformatf(
                "%s performed in cycle %0d, its thread's older store in cycle %0d", op.name(),
                op_perform, store_perform));
    return (op_accept >= 0) && (store_perform > op_accept);
  endfunction

  // DR-03: a release AMO waits for an older missing load of its thread
  task automatic test_release_after_miss();
    int unsigned behind_miss;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    behind_miss = 0;
    for (int round = 0; round < 4; round++) begin
      longint unsigned data_line;
      longint unsigned flag_line;
      longint load_response;
      longint release_accept;
      longint release_perform;
      logic [63:0] flag;
      rsp_status_e status;
      data_line = (SharedBase >> OffsetW) + 1400 + 2 * round;
      flag_line = data_line + 1;
      push_op(0, 1, OP_STORE, flag_line, 0, 64'd1);
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("set the flag");
      event_log.delete();
      push_op(0, 0, OP_LOAD, data_line, 0);
      push_script(0, 0, make_amo(AMO_SWAP, line_addr(flag_line), 8'h0f, 64'd0, 1'b0, 1'b1));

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
      expect_response(0, OP_AMO, flag_line, 64'd1, RSP_OKAY, "amoswap.w.rl of the flag");

      // The release came while the load was outstanding and performed after its response
      load_response = first_event(LogResponse, 0, OP_LOAD, data_line, -1);
      release_accept = first_event(LogAccept, 0, OP_AMO, flag_line, -1);
      release_perform = first_event(LogPerfRecord, 0, OP_AMO, flag_line, -1);
      if ((release_accept >= 0) && (release_accept < load_response)) behind_miss++;
      expect_true((release_perform >= 0) && (release_perform >= load_response), $sformatf(
                  "the release performed in cycle %0d, the older load responded in cycle %0d",
                  release_perform, load_response));
    end
    $display("corner: the release was taken behind an outstanding load miss in %0d of 4 rounds",
             behind_miss);
    expect_true(behind_miss > 0, "no release was taken while its thread's load missed");
  endtask

  // SR-5: store buffering with rl writes and aq reads; both reads seeing the old value is
  // forbidden by RCsc
  task automatic test_rcsc_order();
    int unsigned outcome[4];
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    outcome = '{0, 0, 0, 0};
    for (int round = 0; round < 32; round++) begin
      longint unsigned line_x;
      longint unsigned line_y;
      int unsigned variant;
      int unsigned thread;
      bit seen[2];
      line_x  = (SharedBase >> OffsetW) + 1500 + 2 * round;
      line_y  = line_x + 1;
      variant = round % 4;
      thread  = (round / 4) % ThreadsPerCore;

      // Both lines shared by both cores, so every write needs the bus
      for (int core = 0; core < 2; core++) begin
        push_op(core, thread, OP_LOAD, line_x, 0);
        push_op(core, thread, OP_LOAD, line_y, 0);
      end
      wait_idle("share X and Y");
      event_log.delete();
      for (int core = 0; core < 2; core++) begin
        longint unsigned mine;
        longint unsigned theirs;
        core_req_t req;
        mine   = (core == 0) ? line_x : line_y;
        theirs = (core == 0) ? line_y : line_x;
        if (variant[0]) begin
          req = make_amo(AMO_SWAP, line_addr(mine), 8'hff, 64'd1, 1'b0, 1'b1);
        end else begin
          req = make_req(OP_STORE, line_addr(mine), 8'hff, 64'd1);
          req.rl = 1'b1;
        end
        push_script(core, thread, req, (core == 1) ? round / 8 : 0);
        case (variant)
          0, 1: req = make_req(OP_LOAD, line_addr(theirs), 8'hff, '0);
          2: req = make_req(OP_LR, line_addr(theirs), 8'hff, '0);
          default: req = make_amo(AMO_OR, line_addr(theirs), 8'hff, 64'd0);
        endcase
        req.aq = 1'b1;
        push_script(core, thread, req);
      end
      wait_idle("rl write then aq read on both cores");

      // Every operation answers OKAY, and at least one read sees the other core's write
      for (int core = 0; core < 2; core++) begin
        longint unsigned mine;
        longint unsigned theirs;
        core_op_e write_op;
        core_op_e read_op;
        logic [63:0] data;
        rsp_status_e status;
        int unsigned gid;
        gid = core * ThreadsPerCore + thread;
        mine = (core == 0) ? line_x : line_y;
        theirs = (core == 0) ? line_y : line_x;
        write_op = variant[0] ? OP_AMO : OP_STORE;
        read_op = (variant < 2) ? OP_LOAD : (variant == 2) ? OP_LR : OP_AMO;
        expect_true(find_response(gid, write_op, mine, data, status) && (status == RSP_OKAY),
                    $sformatf("round %0d: the rl %s of core %0d answered %s", round,
                              write_op.name(), core, status.name()));
        expect_true(find_response(gid, read_op, theirs, data, status) && (status == RSP_OKAY),
                    $sformatf("round %0d: the aq %s of core %0d answered %s", round,
                              read_op.name(), core, status.name()));
        seen[core] = data == 64'd1;
      end
      outcome[{seen[0], seen[1]}]++;
      expect_true(seen[0] || seen[1], $sformatf(
                  "round %0d variant %0d: both aq reads missed the other core's rl write", round,
                  variant));
    end
    $display("%s", $sformatf({"corner: outcomes of 32 rounds: neither %0d (forbidden), only ",
                              "core 1 saw %0d, only core 0 saw %0d, both %0d"}, outcome[0],
                               outcome[1], outcome[2], outcome[3]));
    log_events = 1'b0;
  endtask

  // SR-4: AMOs on one word and stores to the next word of the same row
  task automatic test_amo_row();
    int unsigned close_pairs;
    atomics_built = 1'b1;
    log_events = 1'b1;
    close_pairs = 0;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      logic [63:0] last_store;
      line = (SharedBase >> OffsetW) + 1600 + round;
      event_log.delete();
      for (int step = 0; step < 8; step++) begin
        push_script(0, 0, make_amo(AMO_ADD, line_addr(line, 0), 8'hff, 64'd1));
        last_store = stim_dword(StreamTest);
        push_op(0, 1, OP_STORE, line, 1, last_store);
      end
      wait_idle("AMOs and stores on one row");

      // A store to the row was waiting in the store buffer while an AMO went through the
      // pipeline, and performed within eight cycles after the AMO's write
      foreach (event_log[index]) begin
        if ((event_log[index].kind != LogPerfRecord) || (record_op(event_log[index]) != OP_AMO)) begin
          continue;
        end
        foreach (event_log[other]) begin
          if ((event_log[other].kind == LogPerfRecord) &&
              (record_op(event_log[other]) == OP_STORE) && (event_log[other].line == line) &&
              (event_log[other].cycle > event_log[index].cycle) &&
              (event_log[other].cycle <= event_log[index].cycle + 8) &&
              (store_accepted_at(event_log[other]) < event_log[index].cycle)) begin
            close_pairs++;
            break;
          end
        end
      end
      push_op(1, 0, OP_LOAD, line, 0);
      push_op(1, 0, OP_LOAD, line, 1);
      wait_idle("read the row back");
      expect_response(ThreadsPerCore, OP_LOAD, line, last_store, RSP_OKAY,
                      "word 1 after the stores");
    end
    $display("corner: %0d AMOs had a waiting store to their row perform right after them",
             close_pairs);
    expect_true(close_pairs > 0, "no store to the row waited behind an AMO");
    check_row_values();
  endtask

  // Acceptance of the store whose perform record this is: its tag's last acceptance before it
  function automatic longint store_accepted_at(log_rec_t performed);
    longint found;
    found = -1;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogAccept) && (event_log[index].gid == performed.gid) &&
          (event_log[index].op == OP_STORE) && (event_log[index].tag == performed.tag) &&
          (event_log[index].cycle < performed.cycle)) begin
        found = event_log[index].cycle;
      end
    end
    return found;
  endfunction

  // Every line of the row test ends with eight added to word 0
  task automatic check_row_values();
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (SharedBase >> OffsetW) + 1600 + round;
      event_log.delete();
      push_op(1, 1, OP_LOAD, line, 0);
      wait_idle("read word 0");
      expect_response(ThreadsPerCore + 1, OP_LOAD, line, initial_word(line * WordsPerLine) + 8,
                      RSP_OKAY, "word 0 after eight amoadd");
    end
  endtask

  // DR-07: AMOs on an M line while another core asks for it unique
  task automatic test_amo_vs_snoop();
    int unsigned met;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    met = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      longint broadcast;
      line = (SharedBase >> OffsetW) + 1700 + round;
      push_op(0, 0, OP_STORE, line, 0, 64'd0);
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("make the line M");
      event_log.delete();
      for (int step = 0; step < 6; step++) begin
        push_script(0, step % ThreadsPerCore, make_amo(AMO_ADD, line_addr(line), 8'hff, 64'd1));
      end
      push_op(1, 0, OP_STORE, line, 1, stim_dword(StreamTest), round % 8);
      push_op(1, 1, OP_LOAD, line, 0, '0, round % 8 + 2);
      wait_idle("AMOs against a unique request");

      // Core 1's committed request was broadcast while an AMO of core 0 was in flight
      broadcast = find_event(LogCommit, line, 1, -1, 0, -1) - 4;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogAccept) && (event_log[index].op == OP_AMO) &&
            (event_log[index].cycle < broadcast) &&
            (first_event(LogPerfRecord, event_log[index].gid, OP_AMO, line, broadcast) >= 0)) begin
          met++;
          break;
        end
      end
      event_log.delete();
      push_op(1, 2, OP_LOAD, line, 0);
      wait_idle("read the count");
      expect_response(ThreadsPerCore + 2, OP_LOAD, line, 64'd6, RSP_OKAY, "word after six amoadd");
    end
    $display("corner: core 1's request was broadcast with an AMO in flight in %0d of 16 rounds",
             met);
    expect_true(met > 0, "no unique request met an AMO in flight");
  endtask

  // SR-2: a store from another core finishes while a thread spins LR/SC on the line. Once a
  // window has killed it, the store's retry may wait for that window only: it commits within
  // the window length plus two retry walks of the fabric, and the spin goes on after it.
  task automatic test_lr_spin();
    int unsigned killed_rounds;
    int unsigned spin_after;
    longint limit;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    killed_rounds = 0;
    spin_after = 0;
    limit = lrsc_window + 2 * (7 + 5 * (NumCores - 1)) + 8;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      longint killed_at;
      longint committed;
      line = (SharedBase >> OffsetW) + 1800 + round;
      event_log.delete();
      for (int step = 0; step < 16; step++) begin
        push_op(0, 0, OP_LR, line, 0);
        push_op(0, 0, OP_SC, line, 0, stim_dword(StreamTest));
      end
      push_op(1, 0, OP_STORE, line, 0, stim_dword(StreamTest), 10 + 5 * round);
      wait_idle("LR/SC spin against a store");
      killed_at = first_kill(0, 1, -1, line, -1);
      committed = find_event(LogCommit, line, 1, -1, 0, killed_at);
      if (killed_at < 0) continue;
      killed_rounds++;
      expect_true((committed > killed_at) && (committed - killed_at <= limit), $sformatf(
                  "core 1 committed %0d cycles after a window first killed it, limit %0d",
                  committed - killed_at, limit));
      if (last_event(LogAccept, 0, OP_LR, line) > committed) spin_after++;
      note($sformatf("round %0d: killed in cycle %0d, committed in cycle %0d", round, killed_at,
                     committed));
    end
    $display("%s", $sformatf({"corner: a window killed core 1's store in %0d of 8 rounds; the ",
                              "spin went on after the store in %0d"}, killed_rounds, spin_after));
    expect_true(killed_rounds > 0, "no window killed the other core's store");
    expect_true(spin_after > 0, "no store got through while the spin went on");
  endtask

  // DR-05: every snoop and local write waits for an open window, and the SC succeeds. Then
  // all threads take one lock in turn, within the response bound.
  task automatic test_lrsc_window();
    int unsigned read_kills;
    longint start;
    int unsigned rounds_per_thread;
    atomics_built = 1'b1;
    log_events = 1'b1;
    read_kills = 0;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      longint sc_perform;
      line = (SharedBase >> OffsetW) + 1900 + round;
      event_log.delete();
      push_op(0, 0, OP_LR, line, 0);
      wait_idle("LR");
      push_op(1, 0, OP_LOAD, line, 1);
      push_op(2 % NumCores, 1, OP_STORE, line, 2, stim_dword(StreamTest));
      push_op(3 % NumCores, 2, OP_STORE, line, 3, stim_dword(StreamTest));
      push_op(0, 1, OP_STORE, line, 4, stim_dword(StreamTest));
      push_op(0, 0, OP_SC, line, 0, stim_dword(StreamTest), 20);
      push_script(2 % NumCores, 1, make_fence(4'b0011, 4'b0011));
      push_script(3 % NumCores, 2, make_fence(4'b0011, 4'b0011));
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("window against loads and stores");
      expect_response(0, OP_SC, line, 64'd0, RSP_OKAY, "SC inside its window");
      if (first_kill(0, 1, CMD_READ_SHARED, line, -1) >= 0) read_kills++;

      // Every write to the line performed after the SC
      sc_perform = first_event(LogPerfRecord, 0, OP_SC, line, -1);
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogPerfRecord) && (record_op(event_log[index]) == OP_STORE) &&
            (event_log[index].line == line)) begin
          expect_true(event_log[index].cycle > sc_perform, $sformatf(
                      "a store of thread %0d performed in cycle %0d, inside the window (SC in cycle %0d)",
                      event_log[index].gid, event_log[index].cycle, sc_perform));
        end
      end
    end
    $display("corner: the window killed core 1's ReadShared in %0d of 4 rounds", read_kills);
    expect_true(read_kills > 0, "no window killed a ReadShared");

    // Every thread takes the one lock four times
    log_events = 1'b0;
    lock_lines = 1;
    lock_spin_limit = 100000;
    rounds_per_thread = 4;
    start = cycle;
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenLock;
      random_left[gid] = rounds_per_thread;
    end
    wait_idle("all threads on one lock");
    $display("%s", $sformatf({"lock: %0d threads took one lock %0d times in %0d cycles, ",
                              "%0d SCs failed"}, Threads, lock_acquired[0], cycle - start,
                               sc_fail_count));
    expect_true(sc_window_checks > 0, "no SC of the lock loops was held to its window");
    expect_true(lock_acquired[0] == Threads * rounds_per_thread, $sformatf(
                "the lock was taken %0d times, not %0d", lock_acquired[0],
                Threads * rounds_per_thread));
    for (int gid = 0; gid < Threads; gid++) gen_mode[gid] = GenMix;
  endtask

  // MF-2: an LR's Upgrade cancels a victim that holds the dirty line
  task automatic test_upgrade_after_victim();
    int unsigned cancelled;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    cancelled = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      longint victim_request;
      longint upgrade;
      line = set_line(SetBase, 60 + round, 0);
      push_op(0, 0, OP_STORE, line, 0, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line in core 0");
      push_op(1, 0, OP_LOAD, line, 1);
      wait_idle("share it with core 1");
      event_log.delete();
      for (int way = 1; way <= Ways; way++) begin
        push_op(0, 1, OP_LOAD, set_line(SetBase, 60 + round, way), 0);
      end
      push_op(1, 0, OP_LR, line, 0, '0, 2 * round);
      wait_idle("evict it from core 0 while core 1 runs LR");

      // Core 0's victim asked for its WriteBack, and core 1's Upgrade cancelled it
      victim_request = first_request(0, CMD_WRITE_BACK, line, -1);
      upgrade = find_event(LogCommit, line, 1, CMD_UPGRADE, 0, -1);
      if ((victim_request >= 0) && (upgrade > victim_request) &&
          (find_event(LogCommit, line, 0, CMD_WRITE_BACK, 0, -1) < 0)) begin
        cancelled++;
      end
      for (int way = 1; way <= Ways; way++) begin
        push_op(1, 1, OP_LOAD, set_line(SetBase, 60 + round, way), 0);
      end
      wait_idle("evict it from core 1");
      push_op(0, 2, OP_LOAD, line, 0);
      wait_idle("read it back in core 0");
    end
    $display("corner: core 1's Upgrade cancelled core 0's victim in %0d of 16 rounds", cancelled);
    expect_true(cancelled > 0, "no Upgrade met an unordered victim of its line");
  endtask

  // DR-01: a ReadUnique and an LR meet a committed MakeUnique that has not installed yet
  task automatic test_zero_then_unique();
    int unsigned met;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    met = 0;
    for (int round = 0; round < 16; round++) begin
      longint unsigned line;
      longint zero_commit;
      longint zero_perform;
      longint kill;
      longint other;
      line = (SharedBase >> OffsetW) + 2000 + round;
      event_log.delete();
      push_op(0, 0, OP_CBO_ZERO, line, 0);
      push_op(1, 0, OP_LR, line, 0, '0, round % 8);
      push_op(1, 1, OP_STORE, line, 1, stim_dword(StreamTest), round % 8);
      push_script(1, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("cbo.zero against LR and a store");

      // Core 0 killed core 1 between its commit and its install, and nothing else committed
      zero_commit = find_event(LogCommit, line, 0, CMD_MAKE_UNIQUE, 0, -1);
      zero_perform = first_event(LogPerfRecord, 0, OP_CBO_ZERO, line, -1);
      kill = first_kill(0, 1, -1, line, zero_commit);
      other = find_event(LogCommit, line, 1, -1, 0, zero_commit);
      if ((zero_commit >= 0) && (kill > zero_commit) && (kill <= zero_perform + 1)) met++;
      if ((zero_commit >= 0) && (other >= 0)) begin
        expect_true(other > zero_perform, $sformatf(
                    "core 1 committed on line 0x%0x in cycle %0d, between core 0's MakeUnique in cycle %0d and its zero in cycle %0d",
                    line, other, zero_commit, zero_perform));
      end
    end
    $display("corner: core 0 killed core 1 between MakeUnique commit and install in %0d of 16 rounds",
             met);
    expect_true(met > 0, "no request met a committed MakeUnique before its install");
  endtask

  // DR-07: stores stream into an M line while another core cleans it
  task automatic test_store_vs_clean();
    int unsigned met;
    int unsigned checked_before;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    met = 0;
    checked_before = cbo_memory_checks + cbo_memory_skipped;
    for (int round = 0; round < 8; round++) begin
      longint unsigned line;
      longint clean;
      line = (SharedBase >> OffsetW) + 2100 + round;
      push_op(0, 0, OP_STORE, line, 0, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("make the line M");
      event_log.delete();
      // Spread the stores over about 40 cycles so that the clean commits among them
      for (int step = 0; step < 8; step++) begin
        push_op(0, step % ThreadsPerCore, OP_STORE, line, step, stim_dword(StreamTest),
                (step / ThreadsPerCore) * 20 + (step % ThreadsPerCore) * 5);
      end
      push_op(1, 0, OP_CBO_CLEAN, line, 0, '0, 2 * round);
      wait_idle("stores against cbo.clean");

      // Stores of core 0 performed on both sides of the clean's commit
      clean = find_event(LogCommit, line, 1, CMD_CLEAN_SHARED, 0, -1);
      if ((clean >= 0) && (first_event(LogPerfRecord, -1, OP_STORE, line, clean) >= 0) &&
          (first_event(LogPerfRecord, -1, OP_STORE, line, -1) < clean)) begin
        met++;
      end
    end
    $display("corner: stores performed on both sides of the clean's commit in %0d of 8 rounds",
             met);
    expect_true(met > 0, "no clean committed between stores to its line");
    expect_true(cbo_memory_checks + cbo_memory_skipped - checked_before == 8, $sformatf(
                "%0d of 8 cleans had their memory image checked at their response",
                cbo_memory_checks + cbo_memory_skipped - checked_before));
  endtask

  // DR-09: a clean of the core's own M line while its victim entries wait for AXI writes
  task automatic test_self_clean_full_wb();
    longint unsigned line;
    longint clean;
    longint released;
    int unsigned checked_before;
    int written_back;
    int acknowledged;
    logic [63:0] data;
    rsp_status_e status;
    atomics_built = 1'b1;
    log_events = 1'b1;
    line = (SharedBase >> OffsetW) + 2200;
    push_op(0, 0, OP_STORE, line, 0, stim_dword(StreamTest));
    for (int way = 0; way <= Ways; way++) begin
      push_op(0, 1, OP_STORE, set_line(SetBase, 70, way), 0, stim_dword(StreamTest));
    end
    push_script(0, 1, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the victims");
    event_log.delete();
    checked_before = cbo_memory_checks;
    axi_hold_writes = 1'b1;
    for (int set = 71; set < 75; set++) begin
      for (int way = 0; way <= Ways; way++) begin
        push_op(0, 2, OP_STORE, set_line(SetBase, set, way), 0, stim_dword(StreamTest));
      end
    end

    // Issue the clean once every victim entry holds a WriteBack that waits for its write
    for (int wait_count = 0; wait_count < 3000; wait_count++) begin
      int waiting;
      waiting = 0;
      foreach (event_log[index]) begin
        if ((event_log[index].kind == LogCommit) && !event_log[index].commit.killed &&
            (event_log[index].commit.cmd == CMD_WRITE_BACK)) begin
          waiting++;
        end
        if (event_log[index].kind == LogWriteDone) waiting--;
      end
      if (waiting >= WbVictims) break;
      wait_cycles(1);
    end
    push_op(0, 0, OP_CBO_CLEAN, line, 0);
    wait_cycles(300);
    released = cycle;
    axi_hold_writes = 1'b0;
    wait_idle("clean with full victim entries");

    // The clean committed while every victim entry waited for its write
    clean = find_event(LogCommit, line, 0, CMD_CLEAN_SHARED, 0, -1);
    written_back = 0;
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && !event_log[index].commit.killed &&
          (event_log[index].commit.cmd == CMD_WRITE_BACK) && (event_log[index].cycle < clean)) begin
        written_back++;
      end
    end
    acknowledged = count_events(LogWriteDone, -1, clean);
    $display("corner: the clean committed in cycle %0d with %0d WriteBacks waiting, writes released in cycle %0d",
             clean, written_back - acknowledged, released);
    expect_true((clean >= 0) && (clean < released), "the clean did not commit while writes were held");
    expect_true(written_back - acknowledged >= WbVictims, $sformatf(
                "only %0d WriteBacks waited when the clean committed", written_back - acknowledged));
    expect_true(find_response(0, OP_CBO_CLEAN, line, data, status) &&
                (first_event(LogResponse, 0, OP_CBO_CLEAN, line, -1) > released),
                "the clean answered before its data could be written");
    expect_true(cbo_memory_checks > checked_before, "the clean's memory image was not checked");
  endtask
