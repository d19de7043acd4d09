// L1 cache testbench

module tsd_l1_tb;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_l1_tb_pkg::*;
  import tsd_l1_agents_pkg::*;

  localparam logic [AgentW-1:0] AgentId = '0;
  localparam int unsigned DefaultMaxCycles = 400000;

  logic                             clk;
  logic                             rst_n;

  logic                             core_l1_req_valid;
  core_req_t                        core_l1_req;
  logic        [ThreadsPerCore-1:0] l1_core_req_ready;
  logic                             l1_core_rsp_valid;
  core_rsp_t                        l1_core_rsp;

  bus_req_t                         l1_bus_req;
  logic                             bus_l1_grant;
  bus_snoop_t                       bus_l1_snoop;
  bus_sresp_t                       l1_bus_sresp;
  bus_commit_t                      bus_l1_commit;
  bus_beat_t                        l1_bus_beat;
  logic                             bus_l1_beat_ready;
  bus_beat_t                        bus_l1_beat;
  bus_cmpl_t                        bus_l1_cmpl;

  tsd_cfg_t                         cfg_l1;
  err_event_t                       l1_regs_err;
  perf_event_t [     PerfSlots-1:0] l1_perf;

  maint_req_t                       maint_req;
  logic                             maint_done;
  inj_ctrl_t                        l1_inj;

  string                            test_name;
  err_event_t                       error_events      [$];
  longint                           max_cycles;

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) tsd_l1_tb_pkg::cycle <= tsd_l1_tb_pkg::cycle + 1;

  assign cfg_l1.lrsc_window = 16'd128;

  tsd_l1 #(
      .AgentId(AgentId)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_l1_req_valid_i(core_l1_req_valid),
      .core_l1_req_i      (core_l1_req),
      .l1_core_req_ready_o(l1_core_req_ready),
      .l1_core_rsp_valid_o(l1_core_rsp_valid),
      .l1_core_rsp_o      (l1_core_rsp),
      .l1_bus_req_o       (l1_bus_req),
      .bus_l1_grant_i     (bus_l1_grant),
      .bus_l1_snoop_i     (bus_l1_snoop),
      .l1_bus_sresp_o     (l1_bus_sresp),
      .bus_l1_commit_i    (bus_l1_commit),
      .l1_bus_beat_o      (l1_bus_beat),
      .bus_l1_beat_ready_i(bus_l1_beat_ready),
      .bus_l1_beat_i      (bus_l1_beat),
      .bus_l1_cmpl_i      (bus_l1_cmpl),
      .cfg_l1_i           (cfg_l1),
      .l1_regs_err_o      (l1_regs_err),
      .regs_l1_inj_i      (l1_inj),
      .l1_regs_inj_done_o (),
      .regs_l1_maint_i    (maint_req),
      .l1_regs_maint_done_o(maint_done),
      .l1_perf_o          (l1_perf)
  );

  tsd_l1_core_bfm u_core (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_l1_req_valid_o(core_l1_req_valid),
      .core_l1_req_o      (core_l1_req),
      .l1_core_req_ready_i(l1_core_req_ready),
      .l1_core_rsp_valid_i(l1_core_rsp_valid),
      .l1_core_rsp_i      (l1_core_rsp),
      .l1_perf_i          (l1_perf)
  );

  tsd_l1_bus_model #(
      .AgentId(AgentId)
  ) u_bus (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .l1_bus_req_i       (l1_bus_req),
      .bus_l1_grant_o     (bus_l1_grant),
      .bus_l1_snoop_o     (bus_l1_snoop),
      .l1_bus_sresp_i     (l1_bus_sresp),
      .bus_l1_commit_o    (bus_l1_commit),
      .l1_bus_beat_i      (l1_bus_beat),
      .bus_l1_beat_ready_o(bus_l1_beat_ready),
      .bus_l1_beat_o      (bus_l1_beat),
      .bus_l1_cmpl_o      (bus_l1_cmpl)
  );

  // Stop a run that hangs
  always @(posedge clk) begin
    if (tsd_l1_tb_pkg::cycle > max_cycles) begin
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "cycle watchdog: test %s still running after %0d cycles", test_name, max_cycles);
    end
  end

  // Address helpers
  function automatic line_t make_line(input int tag, input int set);
    return line_t'({TagW'(tag), IndexW'(set)});
  endfunction

  function automatic logic [PaddrW-1:0] addr_of(input line_t line, input int word,
                                                input int byte_offset = 0);
    return {line, 3'(word), 3'(byte_offset)};
  endfunction

  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load(input int thread, input logic [PaddrW-1:0] addr, input int latency = -1,
                      input logic [7:0] be = 8'hff);
    u_core.push(thread, OP_LOAD, addr, be, '0, latency);
  endtask

  task automatic store(input int thread, input logic [PaddrW-1:0] addr, input logic [63:0] data,
                       input logic [7:0] be = 8'hff);
    u_core.push(thread, OP_STORE, addr, be, data);
  endtask

  task automatic fence(input int thread);
    u_core.push(thread, OP_FENCE, '0, '0, '0);
  endtask

  function automatic logic [63:0] random_word();
    return stim_dword(StreamTest);
  endfunction

  // Wait until every request has answered and the bus is quiet
  task automatic wait_idle(input int limit = 50000);
    int waited;
    waited = 0;
    while (!(u_core.idle() && agents_quiet()) && waited < limit) begin
      tick();
      waited++;
    end
    check(waited < limit, $sformatf(
          "not idle after %0d cycles (queued %0d, outstanding %0d)",
          limit,
          u_core.queued_count(),
          u_core.outstanding_count()
          ));
  endtask

  // Fence every thread so all stores perform, then settle
  task automatic drain();
    for (int t = 0; t < ThreadsPerCore; t++) fence(t);
    wait_idle();
    tick(20);
    check(u_core.pending_store_count() == 0, "stores still pending after every thread fenced");
  endtask

  task automatic wait_remote(input int limit = 20000);
    int waited;
    waited = 0;
    while (!remote_quiet() && waited < limit) begin
      tick();
      waited++;
    end
    check(waited < limit, "remote requests not granted");
  endtask

  task automatic apply_reset(input int cycles = 5, input int first_thread = 0,
                             input logic [PaddrW-1:0] first_addr = '0);
    #2;
    rst_n = 1'b0;
    in_reset = 1'b1;
    u_core.flush();
    model_reset();
    tick(cycles);

    // Offer a load from the first cycle after reset, while the readies are still low
    u_core.push(first_thread, OP_LOAD, first_addr, 8'hff, '0);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    @(posedge clk);
    check(l1_core_req_ready == '0, "a thread is ready in the first cycle after reset");
    @(posedge clk);
    check(l1_core_req_ready == '1, $sformatf(
          "readies %b in the second cycle after reset", l1_core_req_ready));
  endtask

  // Log every error event the cache reports
  always @(posedge clk) begin
    if (rst_n && l1_regs_err.valid) begin
      error_events.push_back(l1_regs_err);
      note($sformatf("error event %s address %h", l1_regs_err.kind.name(), l1_regs_err.addr));
    end
  end

  // Count merge evidence: line-buffer performs and ReadShared requests turned unique
  int unsigned line_buffer_performs = 0;
  int unsigned unique_turn_count = 0;
  bus_req_t    last_bus_req[Mshrs];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (l1_perf[slot].valid && tsd_merge_pkg::from_line_buffer_slot(slot, l1_perf[slot])) begin
          line_buffer_performs++;
        end
      end
      if (l1_bus_req.valid && (l1_bus_req.src_tag < SrcTagW'(Mshrs))) begin
        if (last_bus_req[l1_bus_req.src_tag].valid &&
            (last_bus_req[l1_bus_req.src_tag].line == l1_bus_req.line) &&
            (last_bus_req[l1_bus_req.src_tag].cmd == CMD_READ_SHARED) &&
            (l1_bus_req.cmd == CMD_READ_UNIQUE)) begin
          unique_turn_count++;
        end
        last_bus_req[l1_bus_req.src_tag] = l1_bus_req;
      end
    end else begin
      for (int mshr = 0; mshr < Mshrs; mshr++) last_bus_req[mshr] = '0;
    end
  end

  // Follow the local responses of one thread: when each became ready, how often the register
  // took another response meanwhile, and how long each waited for its answer
  localparam int unsigned Slots = tsd_pipe_pkg::QueueDepth;

  int unsigned watch_thread = 0;
  logic [PaddrW-1:0] watch_addr;
  bit          watch_on = 1'b0;
  longint      slot_ready[Slots];
  bit          slot_loaded[Slots];
  int unsigned slot_passed[Slots];
  int unsigned slot_younger_waiting[Slots];
  longint      watch_wait;
  int          watch_slot;
  int unsigned watch_passed;
  int unsigned watch_younger_waiting;
  longint      worst_wait;
  int          worst_slot;
  int unsigned younger_taken;
  int unsigned passes_beside_younger;
  int unsigned local_answers;
  int unsigned local_hold;
  int unsigned local_longest_hold;

  task automatic watch_local(input int thread, input logic [PaddrW-1:0] addr);
    watch_thread = thread;
    watch_addr = addr;
    watch_wait = -1;
    watch_slot = -1;
    watch_passed = 0;
    watch_younger_waiting = 0;
    for (int i = 0; i < Slots; i++) begin
      slot_ready[i] = -1;
      slot_loaded[i] = 1'b0;
      slot_passed[i] = 0;
      slot_younger_waiting[i] = 0;
    end
    worst_wait = -1;
    worst_slot = -1;
    younger_taken = 0;
    passes_beside_younger = 0;
    local_answers = 0;
    local_hold = 0;
    local_longest_hold = 0;
    watch_on = 1'b1;
  endtask

  always @(negedge clk) begin
    if (rst_n && watch_on) begin
      automatic tsd_pipe_pkg::q_entry_t [Slots-1:0] queue;
      automatic logic [Slots-1:0] ready;
      automatic logic [Slots-1:0] freed;
      automatic bit load_now;
      automatic int load_thread;
      automatic int load_slot;
      queue = u_dut.u_core_port.q_q[watch_thread];
      ready = u_dut.u_core_port.local_ok[watch_thread];
      freed = u_dut.u_core_port.freed[watch_thread];
      load_now = u_dut.u_core_port.u_rsp.local_load && u_dut.u_core_port.u_rsp.local_any;
      load_thread = int'(u_dut.u_core_port.u_rsp.local_thread);
      load_slot = int'(u_dut.u_core_port.u_rsp.local_idx);

      for (int i = 0; i < Slots; i++) begin
        if (slot_ready[i] < 0 && ready[i]) slot_ready[i] = tsd_l1_tb_pkg::cycle;

        // Count the loads of the register that pass over a ready slot
        if (slot_ready[i] >= 0 && !slot_loaded[i] && load_now) begin
          if (load_thread == int'(watch_thread) && load_slot == i) begin
            slot_loaded[i] = 1'b1;
          end else begin
            slot_passed[i]++;
            for (int j = 0; j < Slots; j++) begin
              if (j != i && ready[j] && queue[j].older[i]) begin
                slot_younger_waiting[i]++;
                passes_beside_younger++;
                break;
              end
            end
            if (load_thread == int'(watch_thread) && queue[load_slot].older[i]) younger_taken++;
          end
        end

        // Keep the wait of the watched store and the longest wait from ready to answer
        if (freed[i]) begin
          if (slot_ready[i] >= 0) begin
            local_answers++;
            if (queue[i].addr == watch_addr && queue[i].kind == tsd_pipe_pkg::Q_ACK) begin
              watch_wait = tsd_l1_tb_pkg::cycle - slot_ready[i];
              watch_slot = i;
              watch_passed = slot_passed[i];
              watch_younger_waiting = slot_younger_waiting[i];
            end
            if (tsd_l1_tb_pkg::cycle - slot_ready[i] > worst_wait) begin
              worst_wait = tsd_l1_tb_pkg::cycle - slot_ready[i];
              worst_slot = i;
            end
          end
          slot_ready[i] = -1;
          slot_loaded[i] = 1'b0;
          slot_passed[i] = 0;
          slot_younger_waiting[i] = 0;
        end
      end

      // Track the longest time a response sits in the register
      if (u_dut.u_core_port.u_rsp.local_q.valid && !u_dut.u_core_port.u_rsp.local_take) begin
        local_hold++;
        if (local_hold > local_longest_hold) local_longest_hold = local_hold;
      end else begin
        local_hold = 0;
      end
    end
  end

  // Count the notices that a new miss clears before their grant, and the misses that replay
  // while their line's notice is in the window
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < Mshrs; i++) begin
        if (u_dut.u_mshr_file.notice_clear[i] && u_dut.u_mshr_file.entry[i].notice_valid)
          stat_notice_clears++;
      end
      if (u_dut.u_tag_pipe.u_decide.s2_notice_replay) stat_notice_replays++;
    end
  end

  // Count atomic answers that a snoop drops in A2, with the port then showing no response
  int unsigned amo_a2_drops = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_atomics.a2_drop && (u_dut.u_atomics.a2_q.kind == tsd_atomics_pkg::AU_AMO)
        && !l1_core_rsp_valid) begin
      amo_a2_drops++;
      note($sformatf("AMO of thread %0d tag %0d dropped in A2", u_dut.u_atomics.a2_q.thread,
                     u_dut.u_atomics.a2_q.tag));
    end
  end

  // Follow the sticky store error of one thread: its rl atomics that a snoop drops in A2 while
  // the error is set, its answers, the words its atomics read, and the edges that clear it
  typedef struct {
    longint    cycle;
    core_op_e  op;
    core_rsp_t rsp;
  } answer_t;

  int          sticky_thread = -1;
  int unsigned sticky_amo_drops = 0;
  int unsigned sticky_lr_drops = 0;
  answer_t     sticky_answers[$];
  logic [63:0] sticky_reads[int unsigned];

  always @(posedge clk) begin
    if (rst_n && sticky_thread >= 0) begin
      automatic int unsigned thread = sticky_thread;
      automatic int unsigned tag = u_dut.u_atomics.a2_q.tag;
      automatic bit set = u_dut.u_core_port.u_rsp.sticky_err_q[thread];

      // Count the dropped rl passes, and check that the port is empty in their cycle
      if (set && u_dut.u_atomics.a2_drop && (u_dut.u_atomics.a2_q.thread == ThreadW'(thread))
          && outstanding[thread].exists(tag) && outstanding[thread][tag].req.rl) begin
        if (u_dut.u_atomics.a2_q.kind == tsd_atomics_pkg::AU_AMO) sticky_amo_drops++;
        if (u_dut.u_atomics.a2_q.kind == tsd_atomics_pkg::AU_LR) sticky_lr_drops++;
        note($sformatf("rl %s of thread %0d tag %0d dropped in A2 with the sticky error set",
                       outstanding[thread][tag].req.op.name(), thread, tag));
        check(!l1_core_rsp_valid && (l1_core_rsp == '0), $sformatf(
              "port shows valid %b thread %0d tag %0d data %h %s while the rl %s of thread %0d tag %0d is dropped in A2",
              l1_core_rsp_valid, l1_core_rsp.thread, l1_core_rsp.tag, l1_core_rsp.data,
              l1_core_rsp.status.name(), outstanding[thread][tag].req.op.name(), thread, tag));
      end

      // Keep the thread's answers and the words its atomics read
      if (l1_core_rsp_valid && (l1_core_rsp.thread == ThreadW'(thread))) begin
        automatic answer_t answer;
        answer.cycle = tsd_l1_tb_pkg::cycle;
        answer.op    = outstanding[thread].exists(l1_core_rsp.tag)
                     ? outstanding[thread][l1_core_rsp.tag].req.op : OP_LOAD;
        answer.rsp   = l1_core_rsp;
        sticky_answers.push_back(answer);
      end
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (l1_perf[slot].valid && (l1_perf[slot].thread == ThreadW'(thread))
            && (l1_perf[slot].kind inside {PERF_AMO, PERF_LR})) begin
          sticky_reads[l1_perf[slot].tag] = l1_perf[slot].rdata;
        end
      end

      // Clear the error only with an ERROR answer of the thread in the same cycle
      if (set && !u_dut.u_core_port.u_rsp.sticky_err_d[thread]) begin
        check(l1_core_rsp_valid && (l1_core_rsp.thread == ThreadW'(thread))
              && (l1_core_rsp.status == RSP_ERROR), $sformatf(
              "sticky error of thread %0d cleared with valid %b thread %0d %s on the port",
              thread, l1_core_rsp_valid, l1_core_rsp.thread, l1_core_rsp.status.name()));
      end
    end
  end

  // Count the CBO MSHRs of each kind that finish on a line that another MSHR carries as its
  // clean-eviction notice
  int unsigned cbo_notice_ends[tsd_l1_pkg::mshr_req_e];

  always @(posedge clk) begin
    if (rst_n && u_dut.mf_tp_install.valid) begin
      tsd_l1_bus_pkg::mshr_entry_t done;
      done = u_dut.u_mshr_file.entry[u_dut.mf_tp_install.idx];
      if (tsd_l1_pkg::req_is_cbo(done.req)) begin
        for (int i = 0; i < Mshrs; i++) begin
          if ((i != int'(u_dut.mf_tp_install.idx)) && u_dut.u_mshr_file.entry[i].valid
              && u_dut.u_mshr_file.entry[i].notice_valid
              && (u_dut.u_mshr_file.entry[i].notice_line == u_dut.mf_tp_install.line)) begin
            if (!cbo_notice_ends.exists(done.req)) cbo_notice_ends[done.req] = 0;
            cbo_notice_ends[done.req]++;
            note($sformatf("%s MSHR %0d of line %h ends while MSHR %0d carries it as its notice",
                           done.req.name(), u_dut.mf_tp_install.idx, u_dut.mf_tp_install.line, i));
          end
        end
      end
    end
  end

  // Warm lines into the cache and wait for their installs
  task automatic warm(input line_t lines[$], input bit dirty = 1'b0);
    foreach (lines[i]) begin
      if (dirty) store(i % ThreadsPerCore, addr_of(lines[i], 0), random_word());
      else load(i % ThreadsPerCore, addr_of(lines[i], 0));
    end
    drain();
    tick(cfg_install_grace / 4);
  endtask

  // Count the walker's issues and the longest gap between two of them
  int unsigned walk_issues = 0;
  int unsigned walk_gap = 0;
  int unsigned walk_longest_gap = 0;

  always @(posedge clk) begin
    if (!rst_n || maint_req.start) begin
      walk_issues = 0;
      walk_gap = 0;
      walk_longest_gap = 0;
    end else if (u_dut.u_maint.busy_q) begin
      if (u_dut.tp_mt_issue) begin
        walk_issues++;
        walk_gap = 0;
      end else if (u_dut.mt_tp_pass.valid) begin
        walk_gap++;
        if (walk_gap > walk_longest_gap) walk_longest_gap = walk_gap;
      end
    end
  end

  // Run one maintenance operation over the whole cache and return its length in cycles
  task automatic maint_walk(input maint_op_e op, output int unsigned cycles, input int limit = 20000);
    @(negedge clk);
    maint_req = '0;
    maint_req.start = 1'b1;
    maint_req.op = op;
    @(negedge clk);
    maint_req = '0;
    cycles = 1;
    while (!maint_done && cycles < limit) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < limit, $sformatf("%s walk not done after %0d cycles", op.name(), limit));
    @(negedge clk);
  endtask

  // Watch the loads of the lines of an Upgrade test: lookups that meet a dropped load still in
  // S2, load targets merged into an MSHR, line-buffer performs and latencies
  line_t       upgrade_lines        [$];
  int unsigned upgrade_ghost_lookups = 0;
  int unsigned upgrade_load_merges   = 0;
  int unsigned upgrade_buffer_loads  = 0;
  longint      upgrade_accept       [ThreadsPerCore][int unsigned];
  longint      upgrade_latency      [$];

  function automatic bit upgrade_line(input line_t line);
    foreach (upgrade_lines[i]) if (upgrade_lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < ThreadsPerCore; t++) upgrade_accept[t].delete();
    end else if (upgrade_lines.size() > 0) begin
      tsd_l1_pkg::l1_alloc_t alloc;
      alloc = u_dut.tp_mf_alloc_s2;

      // Count S1 lookups of a line with an Upgrade MSHR while S2 holds a dropped load to it
      if (u_dut.tp_h4_lookup_valid_s1 && upgrade_line(u_dut.tp_h4_lookup_line_s1) && !alloc.valid
          && (alloc.line == u_dut.tp_h4_lookup_line_s1) && (alloc.target.kind == tsd_l1_pkg::TGT_LOAD)) begin
        for (int i = 0; i < Mshrs; i++) begin
          if (u_dut.u_mshr_file.entry[i].valid && (u_dut.u_mshr_file.entry[i].line == alloc.line)
              && (u_dut.u_mshr_file.entry[i].req == tsd_l1_pkg::MREQ_UPGRADE)) begin
            upgrade_ghost_lookups++;
          end
        end
      end

      // Count load targets merged into an MSHR of the lines
      if (alloc.valid && alloc.merge && (alloc.target.kind == tsd_l1_pkg::TGT_LOAD) && upgrade_line(alloc.line))
        upgrade_load_merges++;

      // Count loads of the lines served from a line buffer
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (l1_perf[slot].valid && (l1_perf[slot].kind == PERF_LOAD)
            && upgrade_line(line_of_word(l1_perf[slot].addr))
            && tsd_merge_pkg::from_line_buffer_slot(slot, l1_perf[slot])) begin
          upgrade_buffer_loads++;
        end
      end

      // Time each load from acceptance to response
      if (core_l1_req_valid && l1_core_req_ready[core_l1_req.thread] && (core_l1_req.op == OP_LOAD)
          && upgrade_line(line_of(core_l1_req.addr))) begin
        upgrade_accept[core_l1_req.thread][core_l1_req.tag] = tsd_l1_tb_pkg::cycle;
      end
      if (l1_core_rsp_valid && upgrade_accept[l1_core_rsp.thread].exists(l1_core_rsp.tag)) begin
        upgrade_latency.push_back(tsd_l1_tb_pkg::cycle
                                  - upgrade_accept[l1_core_rsp.thread][l1_core_rsp.tag]);
        upgrade_accept[l1_core_rsp.thread].delete(l1_core_rsp.tag);
      end
    end
  end

  `include "tsd_l1_tests.svh"

  // Pick and run the test
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = longint'(DefaultMaxCycles);
    trace = $test$plusargs("trace");
    maint_req = '0;
    l1_inj = '0;
    $display("[l1] test %s", test_name);

    // Start out of reset and fall before the first clock edge, so the asynchronous resets see
    // an edge from a random start
    in_reset = 1'b1;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    tick(5);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    tick(5);
    run_test(test_name);
    $display("[l1] requests %0d responses %0d timed hits %0d own commits %0d retries %0d",
             stat_requests, stat_responses, stat_hits_timed, stat_l1_commits, stat_retries);
    $display("[l1] remote commits %0d kills by the cache %0d supplies %0d writebacks %0d",
             stat_remote_commits, stat_l1_kills, stat_l1_supplies, stat_l1_writebacks);
    $display("[l1] own requests killed while a remote CBO waited for its completion %0d",
             stat_cbo_wait_kills);
    $display("[l1] notices committed %0d cleared %0d, replays behind a notice %0d, snarf wires %0d",
             stat_notices, stat_notice_clears, stat_notice_replays, stat_snarf_wires);
    $display("[l1] AMOs %0d, own CBOs committed %0d, cycles with the response valid low %0d",
             stat_amos, stat_l1_cbos, stat_idle_rsp_cycles);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
