// Reservations, SC verdicts and cache-block operation checks of the reference model

  typedef enum int unsigned {
    ScEither,
    ScMustFail,
    ScMustSucceed
  } sc_verdict_e;

  // One LR as the checker follows it from acceptance to the SC that uses it
  typedef struct {
    longint          seq;
    longint unsigned line;
    logic [PaddrW-1:0] addr;
    logic [7:0]      be;
    bit              performed;
    longint          perf_cycle;
    bit              responded;
    rsp_status_e     status;
    longint          rsp_cycle;
    bit              broken;
    string           broken_why;
    longint          broken_cycle;
    bit              maybe_lost;
    bit              maybe_blocked;
  } lr_rec_t;

  // What an SC found at its acceptance
  typedef struct {
    int unsigned gid;
    longint      lr_seq;
    sc_verdict_e verdict;
    string       why;
    bit          adjacent;
    longint      accept_cycle;
    bit          quiet;
  } sc_rec_t;

  // Memory image of a line at the commit of this core's clean or flush
  typedef struct {
    longint      cycle;
    int unsigned generation;
    logic [63:0] words[WordsPerLine];
    logic [7:0]  unknown[WordsPerLine];
  } cbo_rec_t;

  // Oldest store of each local thread still buffered for the line at a CBO command's commit
  typedef struct {
    longint cycle;
    longint oldest_pending[ThreadsPerCore];
  } cbo_order_t;

  lr_rec_t lr_log[MaxThreads][$];
  sc_rec_t sc_info[longint];
  longint last_seq[MaxThreads];
  core_op_e last_op[MaxThreads];
  bit sc_after_lr[MaxThreads][longint unsigned];
  bit other_sc_after_lr[MaxThreads];
  cbo_rec_t cbo_commit[MaxCores][longint unsigned];
  cbo_order_t cbo_order[MaxCores][longint unsigned];
  int unsigned memory_generation[longint unsigned];
  bit kill_open[MaxCores][longint unsigned];
  longint kill_cycles[MaxCores][longint unsigned][$];
  longint last_local_seq[MaxCores][longint unsigned];
  longint own_fetch_cycle[MaxCores][longint unsigned];

  function automatic bit is_write_op(core_op_e op);
    return (op == OP_STORE) || (op == OP_AMO) || (op == OP_SC) || (op == OP_CBO_CLEAN) ||
        (op == OP_CBO_FLUSH) || (op == OP_CBO_INVAL) || (op == OP_CBO_ZERO);
  endfunction

  function automatic bit is_invalidating(bus_cmd_e cmd);
    return (cmd == CMD_READ_UNIQUE) || (cmd == CMD_UPGRADE) || (cmd == CMD_MAKE_UNIQUE) ||
        (cmd == CMD_CLEAN_INVALID) || (cmd == CMD_MAKE_INVALID) || (cmd == CMD_BACK_INVALIDATE);
  endfunction

  function automatic void atomics_restart();
    for (int gid = 0; gid < MaxThreads; gid++) begin
      lr_log[gid].delete();
      sc_after_lr[gid].delete();
      other_sc_after_lr[gid] = 1'b0;
      last_seq[gid] = -1;
      last_op[gid] = OP_FENCE;
    end
    sc_info.delete();
    for (int core = 0; core < MaxCores; core++) begin
      cbo_commit[core].delete();
      cbo_order[core].delete();
      kill_open[core].delete();
      kill_cycles[core].delete();
      last_local_seq[core].delete();
      own_fetch_cycle[core].delete();
    end
    memory_generation.delete();
  endfunction

  function automatic int find_lr(int unsigned gid, longint seq);
    for (int index = 0; index < lr_log[gid].size(); index++) begin
      if (lr_log[gid][index].seq == seq) return index;
    end
    return -1;
  endfunction

  // Acceptance: an LR opens a record, an SC takes its verdict from the thread's last LR
  function automatic void atomics_accept(int unsigned gid, dv_req_t item);
    longint unsigned line;
    line = line_of_req(item.req);
    if (item.req.op == OP_LR) begin
      lr_rec_t record;
      record.seq = item.seq;
      record.line = line;
      record.addr = item.req.addr;
      record.be = item.req.be;
      record.performed = 1'b0;
      record.perf_cycle = -1;
      record.responded = 1'b0;
      record.status = RSP_OKAY;
      record.rsp_cycle = -1;
      record.broken = 1'b0;
      record.broken_why = "";
      record.broken_cycle = -1;
      record.maybe_lost = 1'b0;
      record.maybe_blocked = 1'b0;
      lr_log[gid].push_back(record);
      while (lr_log[gid].size() > 4) void'(lr_log[gid].pop_front());
      sc_after_lr[gid].delete();
      other_sc_after_lr[gid] = 1'b0;
    end else if (item.req.op == OP_SC) begin
      sc_rec_t sc;
      sc.gid = gid;
      sc.lr_seq = -1;
      sc.verdict = ScEither;
      sc.why = "";
      sc.accept_cycle = item.accept_cycle;
      sc.adjacent = 1'b0;
      sc.quiet = 1'b0;
      if (lr_log[gid].size() == 0) begin
        sc.verdict = ScMustFail;
        sc.why = "no LR of its thread before it";
      end else begin
        lr_rec_t last;
        last = lr_log[gid][$];
        sc.lr_seq = last.seq;
        sc.adjacent = (last_seq[gid] == last.seq) && (last_op[gid] == OP_LR) &&
            (last.addr == item.req.addr) && (last.be == item.req.be);
        if (last.line != line) begin
          sc.verdict = ScMustFail;
          sc.why = $sformatf("its thread's last LR reserved line 0x%0x", last.line);
        end else if (sc_after_lr[gid].exists(line)) begin
          sc.verdict = ScMustFail;
          sc.why = "an older SC of its thread to the line cleared the reservation";
        end else if (other_sc_after_lr[gid]) begin
          // An older SC to another line may perform after this one, as lines are not ordered
          sc.verdict = ScEither;
          sc.why = "an older SC of its thread to another line";
        end else begin
          sc.verdict = ScMustSucceed;
        end
      end
      sc.quiet = !core_busy_on_line(gid / ThreadsPerCore, line, item.seq) &&
          ((sc.verdict == ScMustFail) ||
           ((sc.lr_seq >= 0) && lr_log[gid][$].broken && (lr_log[gid][$].broken_cycle < item.accept_cycle)));
      sc_info[item.seq] = sc;
      if (lr_log[gid].size() > 0) begin
        if (line == lr_log[gid][$].line) sc_after_lr[gid][line] = 1'b1;
        else other_sc_after_lr[gid] = 1'b1;
      end
    end
    if (!is_malformed(item.req)) begin
      last_seq[gid] = item.seq;
      last_op[gid]  = item.req.op;
      last_local_seq[gid/ThreadsPerCore][line] = item.seq;
    end
  endfunction

  // Another request of the core on the line, outstanding or buffered, that may use the bus
  function automatic bit core_busy_on_line(int unsigned core, longint unsigned line,
                                           longint except_seq);
    for (int gid = core * ThreadsPerCore; gid < (core + 1) * ThreadsPerCore; gid++) begin
      for (int index = 0; index < pending_stores[gid].size(); index++) begin
        if (line_of_word(pending_stores[gid][index].word) == line) return 1'b1;
      end
      for (int index = 0; index < outstanding[gid].size(); index++) begin
        if ((outstanding[gid][index].seq != except_seq) &&
            (line_of_req(outstanding[gid][index].req) == line)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Writes of other threads and a possibly blocked window at the LR's perform
  function automatic bit local_write_pending(int unsigned gid, longint unsigned line);
    int unsigned core;
    core = gid / ThreadsPerCore;
    for (int other = core * ThreadsPerCore; other < (core + 1) * ThreadsPerCore; other++) begin
      if (other == gid) continue;
      for (int index = 0; index < pending_stores[other].size(); index++) begin
        if (line_of_word(pending_stores[other][index].word) == line) return 1'b1;
      end
      for (int index = 0; index < outstanding[other].size(); index++) begin
        if (is_write_op(outstanding[other][index].req.op) &&
            (outstanding[other][index].req.op != OP_STORE) &&
            !outstanding[other][index].performed &&
            (line_of_req(outstanding[other][index].req) == line)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void lr_performed(int unsigned gid, dv_req_t item);
    int index;
    index = find_lr(gid, item.seq);
    if (index < 0) return;
    lr_log[gid][index].performed = 1'b1;
    lr_log[gid][index].perf_cycle = cycle;
    lr_log[gid][index].maybe_blocked = local_write_pending(gid, lr_log[gid][index].line) ||
        (kill_open[gid/ThreadsPerCore].exists(lr_log[gid][index].line) &&
         kill_open[gid/ThreadsPerCore][lr_log[gid][index].line]);
  endfunction

  function automatic void lr_responded(int unsigned gid, dv_req_t item, rsp_status_e status);
    int index;
    index = find_lr(gid, item.seq);
    if (index < 0) return;
    lr_log[gid][index].responded = 1'b1;
    lr_log[gid][index].status = status;
    lr_log[gid][index].rsp_cycle = cycle;
    if (kill_open[gid/ThreadsPerCore].exists(lr_log[gid][index].line) &&
        kill_open[gid/ThreadsPerCore][lr_log[gid][index].line]) begin
      lr_log[gid][index].maybe_blocked = 1'b1;
    end
  endfunction

  // Another thread's write to the line clears every reservation on it
  function automatic void break_reservations_by_write(int unsigned writer_gid,
                                                      longint unsigned line, string what);
    for (int gid = 0; gid < MaxThreads; gid++) begin
      if (gid == writer_gid) continue;
      for (int index = 0; index < lr_log[gid].size(); index++) begin
        if (lr_log[gid][index].performed && !lr_log[gid][index].broken &&
            (lr_log[gid][index].line == line)) begin
          lr_log[gid][index].broken = 1'b1;
          lr_log[gid][index].broken_cycle = cycle;
          lr_log[gid][index].broken_why = $sformatf("%s by %s in cycle %0d", what, who(writer_gid
                                                    ), cycle);
        end
      end
    end
  endfunction

  // Commits of other agents clear reservations and window blocks; own CBOs and victims may
  // remove the line
  function automatic void atomics_commit(bus_commit_t commit_event);
    longint unsigned line;
    line = commit_event.line;
    for (int core = 0; core < MaxCores; core++) begin
      if (core == commit_event.src) continue;
      if (commit_event.killed) begin
        kill_open[core][line] = 1'b1;
        kill_cycles[core][line].push_back(cycle);
        if (kill_cycles[core][line].size() > 16) void'(kill_cycles[core][line].pop_front());
      end else if (kill_open[core].exists(line)) begin
        kill_open[core].delete(line);
      end
    end
    if ((commit_event.src < MaxCores) &&
        ((commit_event.cmd == CMD_READ_SHARED) || (commit_event.cmd == CMD_READ_UNIQUE) ||
         (commit_event.cmd == CMD_UPGRADE) || (commit_event.cmd == CMD_MAKE_UNIQUE))) begin
      own_fetch_cycle[commit_event.src][line] = cycle;
    end
    if (commit_event.killed) return;
    for (int gid = 0; gid < MaxThreads; gid++) begin
      bit own;
      own = (gid / ThreadsPerCore) == commit_event.src;
      for (int index = 0; index < lr_log[gid].size(); index++) begin
        if (!lr_log[gid][index].performed || (lr_log[gid][index].line != line)) continue;
        if (!own && is_invalidating(commit_event.cmd) && !lr_log[gid][index].broken) begin
          lr_log[gid][index].broken = 1'b1;
          lr_log[gid][index].broken_cycle = cycle;
          lr_log[gid][index].broken_why = $sformatf(
              "%s of agent %0d committed in cycle %0d", commit_event.cmd.name(), commit_event.src,
              cycle);
        end
        if (own && ((commit_event.cmd == CMD_CLEAN_INVALID) ||
                    (commit_event.cmd == CMD_MAKE_INVALID) ||
                    (commit_event.cmd == CMD_WRITE_BACK))) begin
          lr_log[gid][index].maybe_lost = 1'b1;
        end
      end
    end

    // Memory image at this core's clean or flush, and writes that supersede it
    if ((commit_event.cmd == CMD_WRITE_BACK) || (commit_event.cmd == CMD_CLEAN_SHARED) ||
        (commit_event.cmd == CMD_CLEAN_INVALID) || (commit_event.cmd == CMD_BACK_INVALIDATE)) begin
      if (!memory_generation.exists(line)) memory_generation[line] = 0;
      memory_generation[line]++;
    end
    if (((commit_event.cmd == CMD_CLEAN_SHARED) || (commit_event.cmd == CMD_CLEAN_INVALID)) &&
        (commit_event.src < MaxCores)) begin
      cbo_rec_t record;
      record.cycle = cycle;
      record.generation = memory_generation[line];
      for (int word = 0; word < WordsPerLine; word++) begin
        record.words[word]   = shadow_word(line * WordsPerLine + word);
        record.unknown[word] = unknown_bytes(line * WordsPerLine + word);
      end
      cbo_commit[commit_event.src][line] = record;
    end
    if (((commit_event.cmd == CMD_CLEAN_SHARED) || (commit_event.cmd == CMD_CLEAN_INVALID) ||
         (commit_event.cmd == CMD_MAKE_INVALID)) && (commit_event.src < MaxCores)) begin
      cbo_order_t order;
      order.cycle = cycle;
      for (int thread = 0; thread < ThreadsPerCore; thread++) begin
        int unsigned gid;
        gid = commit_event.src * ThreadsPerCore + thread;
        order.oldest_pending[thread] = -1;
        for (int index = 0; index < pending_stores[gid].size(); index++) begin
          if (line_of_word(pending_stores[gid][index].word) == line) begin
            order.oldest_pending[thread] = pending_stores[gid][index].seq;
            break;
          end
        end
      end
      cbo_order[commit_event.src][line] = order;
    end
  endfunction

  // A clean, flush or inval commits only after its thread's older stores to the line performed
  function automatic void cbo_ordered(int unsigned core, dv_req_t item);
    longint unsigned line;
    longint oldest;
    line = line_of_req(item.req);
    if (!cbo_order[core].exists(line) || (cbo_order[core][line].cycle < item.accept_cycle)) begin
      fail($sformatf("%s by %s tag %0d at 0x%0x answered with no command of its core on the bus",
                     item.req.op.name(), who(core * ThreadsPerCore + item.thread), item.req.tag,
                     item.req.addr));
      return;
    end
    oldest = cbo_order[core][line].oldest_pending[item.thread];
    if ((oldest >= 0) && (oldest < item.seq)) begin
      fail($sformatf(
           "%s by %s tag %0d at 0x%0x committed in cycle %0d before an older store of its thread performed",
           item.req.op.name(), who(core * ThreadsPerCore + item.thread), item.req.tag,
           item.req.addr, cbo_order[core][line].cycle));
    end
  endfunction

  // After a MakeInvalid every copy is gone and the line holds what memory holds
  function automatic void adopt_memory(longint unsigned line);
    for (int word = 0; word < WordsPerLine; word++) begin
      longint unsigned index;
      index = line * WordsPerLine + word;
      shadow[index] = memory_word(index);
      shadow_poison[index] = read_poisoned(index);
      if (unknown.exists(index)) unknown.delete(index);
    end
  endfunction

  // A successful SC needs its reservation
  function automatic void sc_performed(int unsigned gid, dv_req_t item);
    sc_rec_t sc;
    int index;
    if (!sc_info.exists(item.seq)) return;
    sc = sc_info[item.seq];
    if (sc.verdict == ScMustFail) begin
      fail($sformatf("SC by %s tag %0d at 0x%0x performed, but %s", who(gid), item.req.tag,
                     item.req.addr, sc.why));
      return;
    end
    index = find_lr(gid, sc.lr_seq);
    if (index < 0) return;
    if (!lr_log[gid][index].performed) begin
      fail($sformatf("SC by %s tag %0d performed before its LR", who(gid), item.req.tag));
    end else if (lr_log[gid][index].broken) begin
      fail($sformatf("SC by %s tag %0d at 0x%0x performed, but its reservation was cleared: %s",
                     who(gid), item.req.tag, item.req.addr, lr_log[gid][index].broken_why));
    end else if (lr_log[gid][index].responded && (lr_log[gid][index].status != RSP_OKAY)) begin
      fail($sformatf("SC by %s tag %0d at 0x%0x performed, but its LR answered %s and set no reservation",
                     who(gid), item.req.tag, item.req.addr, lr_log[gid][index].status.name()));
    end
    sc_success_count++;
  endfunction

  // A failed SC must have had a reason the specification allows
  function automatic void sc_responded(int unsigned gid, dv_req_t item, logic [63:0] data);
    sc_rec_t sc;
    int index;
    lr_rec_t lr;
    if (!sc_info.exists(item.seq)) return;
    sc = sc_info[item.seq];
    sc_info.delete(item.seq);
    if ((data != 64'd0) && (data != 64'd1)) begin
      fail($sformatf("SC by %s tag %0d answered 0x%016x, not 0 or 1", who(gid), item.req.tag, data
           ));
    end
    if (data != 64'd0) sc_fail_count++;
    if ((data != 64'd0) && (sc.verdict == ScMustFail)) sc_must_fail_count++;

    // An SC that found its reservation gone fails in S2 without a bus request. Checked only
    // while no other request of its core on the line was outstanding, buffered or accepted.
    if ((data != 64'd0) && sc.quiet &&
        (last_local_seq[gid/ThreadsPerCore][line_of_req(item.req)] == item.seq)) begin
      longint unsigned line;
      line = line_of_req(item.req);
      sc_quiet_checks++;
      if (own_fetch_cycle[gid/ThreadsPerCore].exists(line) &&
          (own_fetch_cycle[gid/ThreadsPerCore][line] > sc.accept_cycle)) begin
        fail($sformatf(
             "SC by %s tag %0d at 0x%0x had no reservation, but its core put a read or upgrade of the line on the bus in cycle %0d",
             who(gid), item.req.tag, item.req.addr, own_fetch_cycle[gid/ThreadsPerCore][line]));
      end
    end
    if ((sc.verdict != ScMustSucceed) || !sc.adjacent) return;

    // A younger request of the thread may overtake the SC on another line and close the window,
    // and a younger LR replaces the reservation
    if (last_seq[gid] > item.seq) return;
    index = find_lr(gid, sc.lr_seq);
    if (index < 0) return;
    lr = lr_log[gid][index];
    if (!lr.responded || (lr.status != RSP_OKAY) || lr.broken || lr.maybe_lost ||
        lr.maybe_blocked || (sc.accept_cycle > lr.rsp_cycle + lrsc_window / 2) ||
        kill_near(gid / ThreadsPerCore, lr) || other_window(gid, lr, sc.accept_cycle)) begin
      return;
    end
    sc_window_checks++;
    if (data == 64'd0) return;
    sc_window_fail_count++;
    fail($sformatf(
         {
           "SC by %s tag %0d at 0x%0x failed inside its window: accepted in cycle %0d, its LR ",
           "performed in cycle %0d and responded in cycle %0d, window %0d cycles"
         },
         who(
             gid
         ),
         item.req.tag,
         item.req.addr,
         sc.accept_cycle,
         lr.perf_cycle,
         lr.rsp_cycle,
         lrsc_window
         ));
  endfunction

  // A kill of another agent on the line around the LR may have set a window block before the
  // window opened; one from three cycles after the response on is the window's own
  function automatic bit kill_near(int unsigned core, lr_rec_t lr);
    if (!kill_cycles[core].exists(lr.line)) return 1'b0;
    for (int index = 0; index < kill_cycles[core][lr.line].size(); index++) begin
      if ((kill_cycles[core][lr.line][index] > lr.perf_cycle - 8) &&
          (kill_cycles[core][lr.line][index] <= lr.rsp_cycle + 2)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Another local thread's window on the line may hold the SC back past its own window
  function automatic bit other_window(int unsigned gid, lr_rec_t lr, longint sc_accept);
    int unsigned core;
    core = gid / ThreadsPerCore;
    for (int other = core * ThreadsPerCore; other < (core + 1) * ThreadsPerCore; other++) begin
      if (other == gid) continue;
      for (int index = 0; index < lr_log[other].size(); index++) begin
        if ((lr_log[other][index].line == lr.line) && lr_log[other][index].responded &&
            (lr_log[other][index].rsp_cycle <= cycle) &&
            (lr_log[other][index].rsp_cycle + lrsc_window >= sc_accept)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A clean or flush answers only once memory holds the line as it stood at its commit
  function automatic void cbo_responded(int unsigned core, dv_req_t item);
    longint unsigned line;
    cbo_rec_t record;
    line = line_of_req(item.req);
    if (!cbo_commit[core].exists(line) || (cbo_commit[core][line].cycle < item.accept_cycle)) begin
      fail($sformatf("%s by %s tag %0d at 0x%0x answered with no %s of its core on the bus",
                     item.req.op.name(), who(core * ThreadsPerCore + item.thread), item.req.tag,
                     item.req.addr, (item.req.op == OP_CBO_CLEAN) ? "CleanShared" :
                     "CleanInvalid"));
      return;
    end
    record = cbo_commit[core][line];
    if (record.generation != memory_generation[line]) begin
      cbo_memory_skipped++;
      return;
    end
    for (int word = 0; word < WordsPerLine; word++) begin
      logic [63:0] mask;
      logic [63:0] seen;
      seen = memory_word(line * WordsPerLine + word);
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        mask[byte_index*8+:8] = record.unknown[word][byte_index] ? 8'h00 : 8'hff;
      end
      if (((seen ^ record.words[word]) & mask) != 0) begin
        fail($sformatf(
             {
               "%s by %s tag %0d answered while memory word %0d of line 0x%0x holds ",
               "0x%016x, the line held 0x%016x at its commit in cycle %0d"
             },
             item.req.op.name(),
             who(
                 core * ThreadsPerCore + item.thread
             ),
             item.req.tag,
             word,
             line,
             seen,
             record.words[word],
             record.cycle
             ));
      end
    end
    cbo_memory_checks++;
  endfunction

  // An aq, rl or fence holds every younger request of its thread at the port
  function automatic void check_held_behind(int unsigned gid, int index);
    dv_req_t item;
    item = outstanding[gid][index];
    if (is_malformed(item.req)) return;
    for (int older = 0; older < index; older++) begin
      dv_req_t prior;
      prior = outstanding[gid][older];
      if (is_malformed(prior.req)) continue;
      if ((prior.req.op == OP_FENCE) || prior.req.aq || prior.req.rl) begin
        fail($sformatf(
             "%s %s tag %0d was accepted in cycle %0d while older %s%s tag %0d was pending",
             who(
                 gid
             ),
             item.req.op.name(),
             item.req.tag,
             item.accept_cycle,
             prior.req.op.name(),
             prior.req.aq ? ".aq" : prior.req.rl ? ".rl" : "",
             prior.req.tag
             ));
      end
    end
    if ((item.req.op == OP_FENCE) || item.req.aq || item.req.rl) begin
      for (int younger = index + 1; younger < outstanding[gid].size(); younger++) begin
        if (is_malformed(outstanding[gid][younger].req)) continue;
        if (outstanding[gid][younger].accept_cycle < cycle) begin
          fail($sformatf(
               "%s %s tag %0d was accepted in cycle %0d while older %s tag %0d was pending",
               who(
                   gid
               ),
               outstanding[gid][younger].req.op.name(),
               outstanding[gid][younger].req.tag,
               outstanding[gid][younger].accept_cycle,
               item.req.op.name(),
               item.req.tag
               ));
        end
      end
    end
  endfunction

  // Every older aq or rl operation of the thread has performed
  function automatic void check_rcsc_performed(int unsigned gid, dv_req_t item);
    if (!item.req.aq && !item.req.rl) return;
    for (int older = 0; older < outstanding[gid].size(); older++) begin
      dv_req_t prior;
      prior = outstanding[gid][older];
      if (prior.seq >= item.seq) break;
      if ((prior.req.aq || prior.req.rl) && !prior.performed &&
          (prior.expect_status == RSP_OKAY) && !is_malformed(prior.req) &&
          ((prior.req.op == OP_LOAD) || (prior.req.op == OP_LR) || (prior.req.op == OP_AMO))) begin
        fail($sformatf("%s %s tag %0d performs before older %s tag %0d with aq or rl", who(gid),
                       item.req.op.name(), item.req.tag, prior.req.op.name(), prior.req.tag));
      end
    end
  endfunction

  // Each lock's counter grew by one per acquisition, unless a reset dropped cached lines
  function automatic void check_lock_counters();
    for (int lock = 0; lock < lock_lines; lock++) begin
      logic [63:0] grown;
      if (lock_acquired[lock] == 0) continue;
      if (!lock_count_valid) begin
        $display("checker: lock %0d taken %0d times; counter not checked after a reset", lock,
                 lock_acquired[lock]);
        continue;
      end
      grown = shadow_word(lock_counter_word(lock)) - initial_word(lock_counter_word(lock));
      checks++;
      if (grown != lock_acquired[lock]) begin
        fail($sformatf("lock %0d was taken %0d times but its counter grew by %0d", lock,
                       lock_acquired[lock], grown));
      end else begin
        $display("checker: lock %0d taken %0d times, its counter agrees", lock,
                 lock_acquired[lock]);
      end
    end
  endfunction

