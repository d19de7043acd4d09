// Atomics and cache-block operation tests, included in the test runner

  // An SC whose Upgrade loses to a snoop invalidation fails and writes nothing
  task automatic test_sc_upgrade_loses();
    int unsigned lost_rounds;
    int unsigned self_killed;
    steady_memory();
    atomics_built = 1'b1;
    log_events = 1'b1;
    lost_rounds = 0;
    self_killed = 0;
    for (int round = 0; round < 32; round++) begin
      longint unsigned line;
      logic [63:0] sc_data;
      logic [63:0] data;
      rsp_status_e status;
      longint sc_accept;
      bit sc_failed;
      longint upgrade_request;
      longint invalidation;
      line = (SharedBase >> OffsetW) + 512 + round;
      sc_data = 64'h5c5c_5c5c_0000_0000 + round;

      // Reserve in core 0, close the window, then let core 1 share the line
      push_script(0, 0, make_req(OP_LR, line_addr(line), 8'hff, '0));
      wait_idle("LR");
      push_script(0, 0, make_req(OP_LOAD, line_addr(line + 64), 8'hff, '0));
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
      wait_idle("share the reserved line");
      event_log.delete();

      // SC from core 0 races a store from core 1. The store's drain reaches the bus about ten
      // cycles later than the SC's Upgrade, so the store goes first by a sweep of lead times.
      push_script(1, 1, make_req(OP_STORE, line_addr(line, 3), 8'hff, stim_dword(StreamTest)));
      push_script(0, 0, make_req(OP_SC, line_addr(line), 8'hff, sc_data), 4 + round % 16);
      push_script(1, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("SC against a store");
      dump_log($sformatf("SC round %0d", round));

      // The SC asked for an Upgrade, core 1's invalidation committed after that, the Upgrade
      // never committed and the SC answered failure
      sc_accept = first_event(LogAccept, 0, OP_SC, line, -1);
      upgrade_request = first_request(0, CMD_UPGRADE, line, sc_accept);
      invalidation = find_event(LogCommit, line, 1, -1, 0, upgrade_request);
      if ((upgrade_request >= 0) && (invalidation > upgrade_request) &&
          (find_event(LogCommit, line, 0, CMD_UPGRADE, 0, sc_accept) < 0) &&
          find_response(0, OP_SC, line, data, status) && (status == RSP_OKAY) &&
          (data == 64'd1)) begin
        lost_rounds++;
        if (first_kill(0, 0, CMD_UPGRADE, line, upgrade_request) >= 0) begin
          self_killed++;
        end
      end
      sc_failed = find_response(0, OP_SC, line, data, status) && (data == 64'd1);

      // Nothing of a failed SC reached the line
      event_log.delete();
      push_script(1, 2, make_req(OP_LOAD, line_addr(line), 8'hff, '0));
      wait_idle("read the SC's word");
      if (sc_failed && find_response(ThreadsPerCore + 2, OP_LOAD, line, data, status)) begin
        expect_true(data != sc_data, $sformatf("round %0d: the failed SC's data 0x%016x is in the line",
                                                round, sc_data));
      end
    end
    $display("%s", $sformatf({"corner: the SC lost its Upgrade to core 1 in %0d of 32 rounds, ",
                              "%0d of them killed on the bus by core 0 itself"}, lost_rounds,
                               self_killed));
    expect_true(lost_rounds > 0, "no SC lost its Upgrade to a snoop invalidation");
    log_events = 1'b0;
  endtask

  // Cache-block operations: clean and flush write dirty data back and answer after memory has
  // it, inval drops dirty data, zero clears the line without reading memory
  task automatic test_cbo();
    int unsigned checked_before;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    checked_before = cbo_memory_checks;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      int unsigned reads_before;
      logic [63:0] value;
      logic [63:0] memory_before;
      line = (SharedBase >> OffsetW) + 768 + round;

      // Clean keeps the line clean and writes it back
      value = stim_dword(StreamTest);
      push_op(0, 0, OP_STORE, line, 1, value);
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line");
      event_log.delete();
      reads_before = axi_reads_of_line[line];
      push_op(0, 0, OP_CBO_CLEAN, line, 0);
      push_op(0, 0, OP_LOAD, line, 1);
      wait_idle("cbo.clean");
      expect_cbo(line, OP_CBO_CLEAN, CMD_CLEAN_SHARED, 0, 1'b1);
      expect_true(memory_word(line * WordsPerLine + 1) == value, "cbo.clean left memory stale");
      expect_true(axi_reads_of_line[line] == reads_before, "the line left the cache at cbo.clean");
      expect_response(0, OP_LOAD, line, value, RSP_OKAY, "load after cbo.clean");

      // Flush writes back and invalidates, so the next load reads memory again
      value = stim_dword(StreamTest);
      push_op(1, 0, OP_STORE, line, 2, value);
      push_script(1, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line in core 1");
      event_log.delete();
      reads_before = axi_reads_of_line[line];
      push_op(1, 0, OP_CBO_FLUSH, line, 0);
      push_script(1, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("cbo.flush");
      expect_cbo(line, OP_CBO_FLUSH, CMD_CLEAN_INVALID, 1, 1'b1);
      expect_true(memory_word(line * WordsPerLine + 2) == value, "cbo.flush left memory stale");
      push_op(1, 1, OP_LOAD, line, 2);
      wait_idle("load after cbo.flush");
      expect_true(axi_reads_of_line[line] > reads_before,
                  "the line was still cached after cbo.flush");

      // Inval drops a dirty copy, so the line reads what memory holds
      push_op(0, 1, OP_STORE, line, 3, stim_dword(StreamTest));
      push_script(0, 1, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty the line in core 0");
      memory_before = memory_word(line * WordsPerLine + 3);
      event_log.delete();
      push_op(1, 2, OP_CBO_INVAL, line, 0);
      wait_idle("cbo.inval");
      expect_cbo(line, OP_CBO_INVAL, CMD_MAKE_INVALID, 1, 1'b0);
      event_log.delete();
      push_op(0, 2, OP_LOAD, line, 3);
      wait_idle("load after cbo.inval");
      expect_response(2, OP_LOAD, line, memory_before, RSP_OKAY, "load after cbo.inval");

      // Zero clears every byte of the line for every core, without a read
      event_log.delete();
      reads_before = axi_reads_of_line[line];
      push_op(1, 3, OP_LOAD, line, 3);
      wait_idle("share the line");
      push_op(0, 1, OP_CBO_ZERO, line, 0);
      push_op(0, 1, OP_LOAD, line, 7);
      wait_idle("cbo.zero");
      expect_true(find_event(LogCommit, line, 0, CMD_MAKE_UNIQUE, 0, -1) >= 0,
                  "cbo.zero issued no MakeUnique");
      expect_true(axi_reads_of_line[line] <= reads_before + 1, "cbo.zero read memory");
      expect_response(1, OP_LOAD, line, 64'd0, RSP_OKAY, "load after cbo.zero");
      push_op(1, 2, OP_LOAD, line, 3);
      wait_idle("load of the zeroed line");
      expect_response(ThreadsPerCore + 2, OP_LOAD, line, 64'd0, RSP_OKAY,
                      "other core's load after cbo.zero");
    end
    expect_true(cbo_memory_checks - checked_before == 8, $sformatf(
                "%0d of 8 cleans and flushes had their memory image checked at their response",
                cbo_memory_checks - checked_before));
    log_events = 1'b0;
  endtask

  // The CBO answered OKAY after its command committed, and after memory acknowledged the
  // written data when it moved data
  task automatic expect_cbo(longint unsigned line, core_op_e op, bus_cmd_e cmd, int core,
                            bit wrote);
    longint committed;
    longint answered;
    longint written;
    logic [63:0] data;
    rsp_status_e status;
    committed = find_event(LogCommit, line, core, cmd, 0, -1);
    answered = last_event(LogResponse, -1, op, line);
    written = find_event(LogWriteDone, line, -1, -1, -1, committed);
    expect_true(committed >= 0, $sformatf("%s issued no %s", op.name(), cmd.name()));
    expect_true((answered >= committed) && (committed >= 0), $sformatf(
                "%s answered in cycle %0d, its %s committed in cycle %0d", op.name(), answered,
                cmd.name(), committed));
    if (wrote) begin
      expect_true((written >= 0) && (written < answered), $sformatf(
                  "%s answered in cycle %0d, memory acknowledged the line in cycle %0d",
                  op.name(), answered, written));
    end else begin
      expect_true(written < 0, $sformatf("%s wrote the line to memory", op.name()));
    end
  endtask

  // Every AMO function on a doubleword and on each word half, with operands that differ in
  // sign and in unsigned order, on an M line and on a line another core holds
  task automatic test_amo_functions();
    logic [63:0] olds[3];
    logic [63:0] operands[3];
    logic [7:0] byte_enables[3];
    int unsigned performed;
    atomics_built = 1'b1;
    log_events = 1'b1;
    olds = '{64'h8000_0000_7fff_fffe, 64'h0000_0001_ffff_fff0, 64'hffff_ffff_0000_0005};
    operands = '{64'h7fff_ffff_8000_0003, 64'hffff_fff0_0000_0002, 64'h0000_0002_ffff_ffff};
    byte_enables = '{8'hff, 8'h0f, 8'hf0};
    performed = 0;
    for (int fn = 0; fn <= AMO_MAXU; fn++) begin
      foreach (byte_enables[size]) begin
        for (int pair = 0; pair < 3; pair++) begin
          longint unsigned line;
          int unsigned holder;
          logic [63:0] seen;
          rsp_status_e status;
          line = (SharedBase >> OffsetW) + 2400 + (fn * 3 + size) * 3 + pair;
          holder = pair % 2;
          event_log.delete();
          push_op(holder, 0, OP_STORE, line, 2, olds[pair]);
          push_script(holder, 0, make_fence(4'b0011, 4'b0011));
          wait_idle("set the old value");
          push_script(0, 1, make_amo(amo_fn_e'(fn), line_addr(line, 2), byte_enables[size],
                                     operands[pair], pair == 2, pair == 1));
          push_op(1, 2, OP_LOAD, line, 2, '0, 4);
          wait_idle("AMO and a load of its word");
          expect_response(1, OP_AMO, line, olds[pair], RSP_OKAY, $sformatf(
                          "%s be %02x", amo_fn_e'(fn), byte_enables[size]));
          if (first_event(LogPerfRecord, 1, OP_AMO, line, -1) >= 0) performed++;
        end
      end
    end
    $display("amo: %0d of %0d AMOs performed, every result checked by the reference model",
             performed, (AMO_MAXU + 1) * 9);
    expect_true(performed == (AMO_MAXU + 1) * 9, "an AMO left no perform event");
    log_events = 1'b0;
  endtask

  // The window holds another core's store for the length in LRSC_WINDOW and no longer: the
  // store commits once the window has timed out, and the late SC then fails
  task automatic test_lrsc_timeout();
    int unsigned lengths[3];
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    lengths = '{16, 64, 128};
    foreach (lengths[round]) begin
      longint unsigned line;
      longint lr_response;
      longint kill;
      longint committed;
      longint limit;
      line = (SharedBase >> OffsetW) + 2700 + round;
      write_expect(RegLrscWindow, lengths[round]);
      lrsc_window = lengths[round];
      wait_cycles(2);
      event_log.delete();
      push_op(0, 0, OP_LR, line, 0);
      wait_idle("LR");
      push_op(1, 0, OP_STORE, line, 1, stim_dword(StreamTest));
      push_script(1, 0, make_fence(4'b0011, 4'b0011));
      push_op(0, 0, OP_SC, line, 0, stim_dword(StreamTest), lengths[round] + 100);
      wait_idle("store against a window that times out");
      lr_response = first_event(LogResponse, 0, OP_LR, line, -1);
      kill = first_kill(0, 1, -1, line, lr_response);
      committed = find_event(LogCommit, line, 1, -1, 0, lr_response);
      limit = lr_response + lengths[round] + 2 * (7 + 5 * (NumCores - 1)) + 8;
      $display("window %0d: LR answered in cycle %0d, first kill %0d, core 1 committed in cycle %0d",
               lengths[round], lr_response, kill, committed);
      expect_true((committed >= lr_response + lengths[round] - 2) && (committed <= limit),
                  $sformatf("window of %0d cycles: core 1 committed %0d cycles after the LR answered",
                            lengths[round], committed - lr_response));
      if (lengths[round] >= 64) begin
        expect_true(kill > lr_response, $sformatf("window of %0d cycles killed nothing",
                                                  lengths[round]));
      end
      expect_response(0, OP_SC, line, 64'd1, RSP_OKAY, "SC after its window timed out");
    end
    write_expect(RegLrscWindow, 32'd128);
    lrsc_window = 128;
    log_events = 1'b0;
  endtask

  // An LR misses and a load of its thread to another line is accepted while the LR waits for its
  // fill. The LR answers from the MSHR with its reservation and no window, so a store of core 1
  // to the line goes through unkilled and the SC fails.
  task automatic test_lr_passed();
    int unsigned passed_before;
    int unsigned unkilled;
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    passed_before = lr_passed_count;
    unkilled = 0;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      longint lr_response;
      longint kill;
      line = (SharedBase >> OffsetW) + 2800 + 2 * round;
      event_log.delete();
      push_op(0, 0, OP_LR, line, 0);
      push_op(0, 0, OP_LOAD, line + 1, 0);
      wait_idle("LR passed by a load");
      push_op(1, 0, OP_STORE, line, 1, stim_dword(StreamTest));
      push_script(1, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("store of core 1 after the LR");
      push_op(0, 0, OP_SC, line, 0, stim_dword(StreamTest));
      wait_idle("SC");
      lr_response = first_event(LogResponse, 0, OP_LR, line, -1);
      kill = first_kill(0, 1, -1, line, lr_response);
      if (kill < 0) unkilled++;
      note($sformatf("round %0d: LR answered in cycle %0d, first kill of core 1 %0d", round,
                     lr_response, kill));
      expect_response(0, OP_SC, line, 64'd1, RSP_OKAY, "SC after core 1's store");
    end
    $display("%s", $sformatf({"corner: %0d LRs answered from an MSHR after a younger request of ",
                              "their thread, without a window; core 1's store went unkilled in ",
                              "%0d of 4 rounds"}, lr_passed_count - passed_before, unkilled));
    expect_true(lr_passed_count - passed_before >= 4, "an LR passed by a load was not counted");
    expect_true(lr_passed_window_count == 0, $sformatf(
                "%0d LRs passed by a younger request opened a window", lr_passed_window_count));
    expect_true(unkilled == 4, "a window of an LR passed by a load killed core 1's store");
    log_events = 1'b0;
  endtask

  // An LR of thread 0 upgrades a shared line that thread 2 holds reserved. An SC of thread 2,
  // an AMO of thread 1 and an LR of thread 3 follow and join the same Upgrade as targets, which
  // run in arrival order from the line buffer after one transaction.
  task automatic test_atomics_merge();
    int unsigned merged[3];
    int unsigned all_rounds;
    steady_memory();
    atomics_built = 1'b1;
    log_events = 1'b1;
    merged = '{0, 0, 0};
    all_rounds = 0;
    for (int round = 0; round < 24; round++) begin
      longint unsigned line;
      logic [63:0] old_word[3];
      logic [63:0] sc_data;
      logic [63:0] addend;
      logic [63:0] data;
      rsp_status_e status;
      longint upgrade_at;
      int mshr;
      log_rec_t sc_perf;
      log_rec_t amo_perf;
      log_rec_t lr_perf;
      bit sc_merged;
      bit amo_merged;
      bit lr_merged;
      line = (SharedBase >> OffsetW) + 2400 + round;
      sc_data = 64'h5c00_0000_0000_0000 + round;
      addend = 64'h0000_0100_0000_0001 * (round + 1);
      for (int word = 0; word < 3; word++) begin
        old_word[word] = memory_word(line * WordsPerLine + word);
      end

      // Reserve the line in thread 2, close its window and let core 1 share the line
      push_op(0, 2, OP_LR, line, 2);
      wait_idle("LR of thread 2");
      push_op(0, 2, OP_LOAD, line + 64, 0);
      push_op(1, 0, OP_LOAD, line, 5);
      wait_idle("share the reserved line");
      event_log.delete();

      // Send the three atomics a few cycles behind the LR that starts the Upgrade, far enough
      // apart that the SC reaches the pipeline ahead of the AMO that would end its reservation.
      // The last LR follows the AMO by one to three cycles, since it must reach S2 before the
      // Upgrade commits to merge.
      push_op(0, 0, OP_LR, line, 0);
      push_op(0, 2, OP_SC, line, 2, sc_data, 1 + round % 4);
      push_script(0, 1, make_amo(AMO_ADD, line_addr(line, 1), 8'hff, addend), 6 + round % 4);
      push_op(0, 3, OP_LR, line, 2, '0, 7 + round % 4 + round / 8);
      wait_idle("four atomics on one shared line");
      dump_log($sformatf("atomics merge round %0d", round));
      dump_performs($sformatf("atomics merge round %0d", round));

      // Check the answers. Thread 3's LR reads the SC's word if it performed after the SC.
      sc_perf = perform_of_request(2, line, OP_SC);
      amo_perf = perform_of_request(1, line, OP_AMO);
      lr_perf = perform_of_request(3, line, OP_LR);
      expect_response(0, OP_LR, line, old_word[0], RSP_OKAY, $sformatf("round %0d LR", round));
      expect_response(2, OP_SC, line, 64'd0, RSP_OKAY, $sformatf("round %0d SC", round));
      expect_response(1, OP_AMO, line, old_word[1], RSP_OKAY, $sformatf("round %0d AMO", round));
      expect_response(3, OP_LR, line, (lr_perf.cycle > sc_perf.cycle) ? sc_data : old_word[2],
                      RSP_OKAY, $sformatf("round %0d LR of the SC's word", round));

      // Find which atomics ran as targets of the LR's Upgrade
      mshr = committed_mshr(line, 0, CMD_UPGRADE, upgrade_at);
      sc_merged = (mshr >= 0) && from_line_buffer(sc_perf) && (sc_perf.perf.mshr == MshrW'(mshr));
      amo_merged = (mshr >= 0) && from_line_buffer(amo_perf) &&
                   (amo_perf.perf.mshr == MshrW'(mshr));
      lr_merged = (mshr >= 0) && from_line_buffer(lr_perf) && (lr_perf.perf.mshr == MshrW'(mshr));
      merged[0] += sc_merged;
      merged[1] += amo_merged;
      merged[2] += lr_merged;
      if (sc_merged && amo_merged && lr_merged) begin
        all_rounds++;
        expect_true(count_commits_cmd(line, 0, -1, 0) == 1, $sformatf(
                    "round %0d: core 0 committed %0d transactions on line 0x%0x for one merged entry",
                    round, count_commits_cmd(line, 0, -1, 0), line));
        expect_true((sc_perf.cycle > upgrade_at) && (amo_perf.cycle > sc_perf.cycle) &&
                    (lr_perf.cycle > amo_perf.cycle), $sformatf(
                    "round %0d: targets performed at %0d, %0d and %0d after the commit at %0d",
                    round, sc_perf.cycle, amo_perf.cycle, lr_perf.cycle, upgrade_at));
      end

      // Read the words back from the other core
      event_log.delete();
      push_op(1, 1, OP_LOAD, line, 1);
      push_op(1, 2, OP_LOAD, line, 2);
      wait_idle("read the atomics' words");
      expect_response(ThreadsPerCore + 1, OP_LOAD, line, old_word[1] + addend, RSP_OKAY,
                      $sformatf("round %0d word of the AMO", round));
      expect_response(ThreadsPerCore + 2, OP_LOAD, line, sc_data, RSP_OKAY,
                      $sformatf("round %0d word of the SC", round));
    end
    $display("corner: an SC merged in %0d, an AMO in %0d, an LR in %0d of 24 rounds, all three in %0d",
             merged[0], merged[1], merged[2], all_rounds);
    expect_true(merged[0] > 0, "no SC merged into another thread's MSHR");
    expect_true(merged[1] > 0, "no AMO merged into another thread's MSHR");
    expect_true(merged[2] > 0, "no LR merged into another thread's MSHR");
    log_events = 1'b0;
  endtask

  // A thread's own cbo.flush or cbo.inval ends its reservation, so the SC after it fails
  // without a bus request. A cbo.clean between them keeps the reservation, and the SC writes.
  task automatic test_own_cbo_resv();
    core_op_e cbo_ops[3];
    bus_cmd_e cbo_cmds[3];
    int unsigned cleared;
    int unsigned kept;
    cbo_ops  = '{OP_CBO_FLUSH, OP_CBO_INVAL, OP_CBO_CLEAN};
    cbo_cmds = '{CMD_CLEAN_INVALID, CMD_MAKE_INVALID, CMD_CLEAN_SHARED};
    atomics_built = 1'b1;
    log_events = 1'b1;
    cleared = 0;
    kept = 0;
    for (int round = 0; round < 12; round++) begin
      int unsigned core;
      int unsigned thread;
      int unsigned gid;
      int unsigned choice;
      longint unsigned line;
      logic [63:0] sc_data;
      logic [63:0] data;
      rsp_status_e status;
      longint lr_answer;
      longint cbo_commit;
      longint cbo_answer;
      longint sc_answer;
      bit sc_failed;
      core  = round % 2;
      thread = (round / 2) % ThreadsPerCore;
      gid = core * ThreadsPerCore + thread;
      choice = round % 3;
      line = (SharedBase >> OffsetW) + 2400 + round;
      sc_data = 64'h0c0b_0000_0000_0000 + round;

      // Dirty the line first in half of the rounds, so the CBO has data to move
      if (round % 4 >= 2) begin
        push_op(core, thread, OP_STORE, line, 2, stim_dword(StreamTest));
        push_script(core, thread, make_fence(4'b0011, 4'b0011));
        wait_idle("dirty the line");
      end
      event_log.delete();
      push_op(core, thread, OP_LR, line, 0);
      push_op(core, thread, cbo_ops[choice], line, 0);
      push_op(core, thread, OP_SC, line, 0, sc_data);
      wait_idle("LR, CBO and SC of one thread");
      dump_log($sformatf("own CBO round %0d", round));

      // Check the CBO committed after the LR's answer and answered before the SC
      lr_answer  = first_event(LogResponse, gid, OP_LR, line, -1);
      cbo_commit = find_event(LogCommit, line, core, cbo_cmds[choice], 0, lr_answer);
      cbo_answer = first_event(LogResponse, gid, cbo_ops[choice], line, -1);
      sc_answer  = first_event(LogResponse, gid, OP_SC, line, -1);
      expect_true((lr_answer >= 0) && (cbo_commit > lr_answer) && (cbo_answer >= cbo_commit) &&
                  (sc_answer > cbo_answer), $sformatf(
                  "round %0d: LR answered at %0d, %s committed at %0d and answered at %0d, SC answered at %0d",
                  round, lr_answer, cbo_cmds[choice].name(), cbo_commit, cbo_answer, sc_answer));
      expect_true(find_response(gid, OP_SC, line, data, status) && (status == RSP_OKAY),
                  $sformatf("round %0d: the SC after %s did not answer OKAY", round,
                            cbo_ops[choice].name()));
      sc_failed = data == 64'd1;

      // Check the outcome the reservation rules give
      if (choice == 2) begin
        expect_true(!sc_failed && (first_event(LogPerfRecord, gid, OP_SC, line, -1) >= 0),
                    $sformatf("round %0d: the SC after cbo.clean failed", round));
        if (!sc_failed) kept++;
      end else begin
        expect_true(sc_failed && (first_event(LogPerfRecord, gid, OP_SC, line, -1) < 0),
                    $sformatf("round %0d: the SC after %s succeeded", round,
                              cbo_ops[choice].name()));
        expect_true(count_commits_cmd(line, core, -1, -1, cbo_answer) == 0, $sformatf(
                    "round %0d: the failed SC after %s went to the bus", round,
                    cbo_ops[choice].name()));
        if (sc_failed) cleared++;
      end

      // Read the word back from the other core
      event_log.delete();
      push_op(1 - core, thread, OP_LOAD, line, 0);
      wait_idle("read the SC's word");
      if (find_response((1 - core) * ThreadsPerCore + thread, OP_LOAD, line, data, status)) begin
        expect_true((data == sc_data) == (choice == 2), $sformatf(
                    "round %0d: the word reads 0x%016x after the SC of 0x%016x", round, data,
                    sc_data));
      end
    end
    $display("corner: own cbo.flush or cbo.inval failed the SC in %0d of 8 rounds, own cbo.clean kept it in %0d of 4",
             cleared, kept);
    expect_true((cleared == 8) && (kept == 4), "an own CBO did not act on the reservation as stated");
    log_events = 1'b0;
  endtask

  // Commit record of the first CleanShared of a core on a line, killed or not
  function automatic bit clean_commit(longint unsigned line, int unsigned core,
                                      output bus_commit_t commit);
    foreach (event_log[index]) begin
      if ((event_log[index].kind == LogCommit) && (event_log[index].line == line) &&
          !event_log[index].commit.killed && (event_log[index].commit.src == AgentW'(core)) &&
          (event_log[index].commit.cmd == CMD_CLEAN_SHARED)) begin
        commit = event_log[index].commit;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned writes_of(longint unsigned line);
    return axi_writes_of_line.exists(line) ? axi_writes_of_line[line] : 0;
  endfunction

  // A line that this L1 cleaned ends E or S and is not written again until a new store. Kinds:
  // 0 the cleaner held M, 1 it held O with a sharer left, 2 it held O and the sharer left.
  task automatic clean_round(int unsigned round, int unsigned kind, bit then_store);
    int unsigned core;
    int unsigned other;
    longint unsigned line;
    longint clean_cycle;
    int unsigned writes_before;
    bus_commit_t commit;
    bit committed;
    core  = round % 2;
    other = 1 - core;
    line  = (SharedBase >> OffsetW) + 2500 + round * 8;

    // Set up the state the kind names
    push_op(core, 0, OP_STORE, line, 1, stim_dword(StreamTest));
    push_script(core, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("make the line M");
    if (kind > 0) begin
      push_op(other, 0, OP_LOAD, line, 1);
      wait_idle("share the line, leaving it O");
    end
    if (kind == 2) evict_from_l1(other, 0, line);

    // Clean the line from its owner
    event_log.delete();
    writes_before = writes_of(line);
    push_op(core, 1, OP_CBO_CLEAN, line, 0);
    wait_idle("cbo.clean of an own dirty line");
    committed = clean_commit(line, core, commit);
    clean_cycle = find_event(LogCommit, line, core, CMD_CLEAN_SHARED, 0, -1);
    expect_true(committed && commit.owner && (commit.shared == (kind == 1)), $sformatf(
                "round %0d: the clean of kind %0d committed %0d with owner %0d shared %0d",
                round, kind, committed, commit.owner, commit.shared));
    expect_true(writes_of(line) == writes_before + 1, $sformatf(
                "round %0d: the clean wrote the line %0d times to AXI, not once", round,
                writes_of(line) - writes_before));
    writes_before = writes_of(line);

    if (then_store) begin
      // Store again: an E line turns M without the bus, and its eviction writes it back
      push_op(core, 2, OP_STORE, line, 5, stim_dword(StreamTest));
      push_script(core, 2, make_fence(4'b0011, 4'b0011));
      wait_idle("store after the clean");
      if (kind == 1) begin
        expect_true(find_event(LogCommit, line, core, CMD_UPGRADE, 0, clean_cycle) >= 0,
                    $sformatf("round %0d: the store to the S line did not upgrade", round));
      end else begin
        expect_true(count_commits_cmd(line, core, -1, -1, clean_cycle) == 0, $sformatf(
                    "round %0d: the store to the cleaned line went to the bus, so it was not E",
                    round));
      end
      evict_from_l1(core, 3, line);
      expect_true(find_event(LogCommit, line, core, CMD_WRITE_BACK, 0, clean_cycle) >= 0,
                  $sformatf("round %0d: the line stored after the clean was not written back",
                            round));
      if (!build_l2) begin
        expect_true(writes_of(line) == writes_before + 1, $sformatf(
                    "round %0d: the line stored after the clean reached AXI %0d times, not once",
                    round, writes_of(line) - writes_before));
      end
    end else begin
      // Evict without a store: no second write reaches the memory side
      evict_from_l1(core, 3, line);
      expect_true(find_event(LogCommit, line, core, CMD_WRITE_BACK, 0, clean_cycle) < 0,
                  $sformatf("round %0d: the cleaned line was written back at its eviction",
                            round));
      expect_true(writes_of(line) == writes_before, $sformatf(
                  "round %0d: the cleaned line reached AXI again at its eviction", round));
    end

    // Check the line left the L1: a load of it reads it again over the bus
    push_op(core, 0, OP_LOAD, line, 1);
    wait_idle("load after the eviction");
    expect_true(find_event(LogCommit, line, core, CMD_READ_SHARED, 0, clean_cycle) >= 0,
                $sformatf("round %0d: the line was still in the L1 after the eviction", round));
  endtask

  task automatic test_clean_stays_clean();
    atomics_built = 1'b1;
    log_events = 1'b1;
    for (int round = 0; round < 12; round++) begin
      clean_round(round, (round / 2) % 3, round >= 6);
    end
    $display("corner: 12 own cleans of M, shared O and lone O lines, 6 evicted unwritten, 6 stored and written back");
    log_events = 1'b0;
  endtask

  // An rl store behind a dropped store answers ERROR and still writes its data
  task automatic test_release_after_error();
    int unsigned written;
    atomics_built = 1'b1;
    log_events = 1'b1;
    written = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned core;
      int unsigned thread;
      int unsigned gid;
      longint unsigned bad_line;
      longint unsigned line;
      logic [63:0] value;
      logic [63:0] data;
      rsp_status_e status;
      core_req_t req;
      core = round % 2;
      thread = (round / 2) % ThreadsPerCore;
      gid = core * ThreadsPerCore + thread;
      bad_line = (DecErrBase >> OffsetW) + 80 + round;
      line = (SharedBase >> OffsetW) + 2600 + round;
      value = stim_dword(StreamTest);

      // Drop a store, then release-store to a good line
      event_log.delete();
      push_op(core, thread, OP_STORE, bad_line, round % WordsPerLine, stim_dword(StreamTest));
      req = make_req(OP_STORE, line_addr(line, 4), 8'hff, value);
      req.rl = 1'b1;
      push_script(core, thread, req);
      wait_idle("dropped store and rl store");
      expect_response(gid, OP_STORE, line, '0, RSP_ERROR, "the rl store after a dropped store");

      // Read the word from the other core once the store has performed, then check the flag
      // was cleared
      push_script(core, thread, make_fence(4'b0011, 4'b0011));
      wait_idle("fence after the rl store");
      expect_true(first_event(LogPerfRecord, -1, OP_STORE, line, -1) >= 0, $sformatf(
                  "round %0d: the rl store that answered ERROR did not perform", round));
      push_op(1 - core, thread, OP_LOAD, line, 4);
      wait_idle("read the rl store's word");
      expect_response((1 - core) * ThreadsPerCore + thread, OP_LOAD, line, value, RSP_OKAY,
                      "the load after the rl store that answered ERROR");
      expect_response(gid, OP_FENCE, 0, '0, RSP_OKAY, "the fence after the rl store");
      if (find_response((1 - core) * ThreadsPerCore + thread, OP_LOAD, line, data, status) &&
          (data == value)) begin
        written++;
      end
    end
    $display("corner: 8 rl stores answered ERROR for a dropped store, %0d of them wrote", written);
    expect_true(written == 8, "an rl store that answered ERROR did not write");
    log_events = 1'b0;
  endtask

  // Every core keeps three AMOADDs and a load of one word outstanding, each issued again as
  // soon as it is answered, so that snoops to the line drop AMO passes in A2. The port checks
  // of the bench see any response field left set in a dropped cycle. Each episode starts every
  // thread after a random delay of up to 15 cycles, because with two cores the line's moves
  // otherwise settle into a rhythm in which no snoop meets an AMO in A2.
  task automatic test_amo_drop_rsp();
    int unsigned episodes;
    int unsigned rounds;
    longint unsigned line;
    longint unsigned drops;
    logic [63:0] expected;
    atomics_built = 1'b1;
    episodes = 16;
    rounds = 12;
    line = (SharedBase >> OffsetW) + 2900;
    drops = 0;
    expected = memory_word(line * WordsPerLine) + 64'(3 * episodes * rounds * NumCores);
    foreach (a2_drop_cycles[core]) a2_drop_cycles[core] = 0;

    for (int episode = 0; episode < episodes; episode++) begin
      longint started;
      started = cycle;

      // Queue the requests, one outstanding per thread
      for (int core = 0; core < NumCores; core++) begin
        for (int thread = 0; thread < ThreadsPerCore; thread++) begin
          int unsigned delay;
          delay = stim_range(StreamTest, 15);
          for (int round = 0; round < rounds; round++) begin
            core_req_t req;
            if (thread < 3) req = make_amo(AMO_ADD, line_addr(line), 8'hff, 64'd1);
            else req = make_req(OP_LOAD, line_addr(line), 8'hff, '0);
            push_script(core, thread, req, (round == 0) ? delay : 0, 1'b1);
          end
        end
      end
      wait_idle("AMOADDs and loads on one word");
      $display("[%0d] amo drop: episode %0d took %0d cycles, A2 passes dropped in %0d cycles so far",
               cycle, episode, cycle - started, a2_drop_cycles.sum());
    end

    // Count the dropped A2 passes
    for (int core = 0; core < NumCores; core++) begin
      note($sformatf("amo drop: L1 %0d dropped an A2 pass in %0d cycles", core,
                     a2_drop_cycles[core]));
      drops += a2_drop_cycles[core];
    end
    $display("[%0d] amo drop: %0d AMOADDs and %0d loads per core, A2 passes dropped for a snoop in %0d cycles",
             cycle, 3 * episodes * rounds, episodes * rounds, drops);
    expect_true(drops > 0, "no AMO pass in A2 was dropped for a snoop");

    // Read the counter back
    log_events = 1'b1;
    event_log.delete();
    push_op(0, 3, OP_LOAD, line, 0);
    wait_idle("read the counter");
    expect_response(3, OP_LOAD, line, expected, RSP_OKAY, "word after every AMOADD");
    log_events = 1'b0;
  endtask
