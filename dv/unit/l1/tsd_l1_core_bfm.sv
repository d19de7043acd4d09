// L1 core port driver and checker

module tsd_l1_core_bfm
  import tsd_pkg::*;
  import tsd_l1_tb_pkg::*;
  import tsd_stim_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic                             core_l1_req_valid_o,
    output core_req_t                        core_l1_req_o,
    input  logic        [ThreadsPerCore-1:0] l1_core_req_ready_i,
    input  logic                             l1_core_rsp_valid_i,
    input  core_rsp_t                        l1_core_rsp_i,
    input  perf_event_t [     PerfSlots-1:0] l1_perf_i
);

  // Request queued by a test, not yet accepted
  typedef struct {
    core_req_t   req;
    int          expect_latency;
    logic        expect_error;
    bit          first;
    int unsigned id;
  } queued_t;

  queued_t                     queue            [ThreadsPerCore][$];
  int unsigned                 issue_pct = 100;
  int unsigned                 next_id;
  int unsigned                 last_thread;
  logic                        driving;
  int unsigned                 drive_thread;
  queued_t                     drive_entry;

  logic                        rsp_valid_q;
  core_rsp_t                   rsp_q;
  perf_event_t [PerfSlots-1:0] perf_q;
  logic                        reset_seen_q;
  bit                          watchdog_reported[ThreadsPerCore][int unsigned];

  // Queue one request
  task automatic push(input int thread, input core_op_e op, input logic [PaddrW-1:0] addr,
                      input logic [7:0] be, input logic [63:0] data, input int expect_latency = -1,
                      input logic expect_error = 1'b0, input bit first = 1'b0,
                      input amo_fn_e amo_fn = AMO_SWAP, input bit aq = 1'b0, input bit rl = 1'b0);
    queued_t entry;
    entry.req = '0;
    entry.req.thread = ThreadW'(thread);
    entry.req.op = op;
    entry.req.addr = addr;
    entry.req.be = be;
    entry.req.data = data;
    entry.req.amo_fn = amo_fn;
    entry.req.aq = aq;
    entry.req.rl = rl;
    if (op == OP_FENCE) begin
      entry.req.fence_pred = 4'b0011;
      entry.req.fence_succ = 4'b0011;
    end
    entry.expect_latency = expect_latency;
    entry.expect_error = expect_error;
    entry.first = first;
    entry.id = next_id++;
    if (first) queue[thread].push_front(entry);
    else queue[thread].push_back(entry);
  endtask

  function automatic bit first_queued(input int thread);
    for (int i = 0; i < queue[thread].size(); i++) if (queue[thread][i].first) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned queued_count();
    int unsigned count = 0;
    for (int t = 0; t < ThreadsPerCore; t++) count += queue[t].size();
    return count;
  endfunction

  function automatic int unsigned outstanding_count();
    int unsigned count = 0;
    for (int t = 0; t < ThreadsPerCore; t++) count += outstanding[t].num();
    return count;
  endfunction

  function automatic int unsigned pending_store_count();
    int unsigned count = 0;
    for (int t = 0; t < ThreadsPerCore; t++) count += pending_stores[t].size();
    return count;
  endfunction

  function automatic bit idle();
    return queued_count() == 0 && outstanding_count() == 0 && !driving;
  endfunction

  function automatic void flush();
    for (int t = 0; t < ThreadsPerCore; t++) queue[t].delete();
  endfunction

  function automatic int free_tag(input int thread);
    for (int tag = 0; tag < (1 << ReqTagW); tag++) begin
      if (!outstanding[thread].exists(tag)) return tag;
    end
    return -1;
  endfunction

  function automatic bit line_match(input core_req_t a, input core_req_t b);
    return line_of(a.addr) == line_of(b.addr);
  endfunction

  // Print requests taken with +stim_log, to compare runs
  bit stim_log;
  initial stim_log = $test$plusargs("stim_log");

  // Accept, then pick the next request to drive
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      driving <= 1'b0;
      core_l1_req_valid_o <= 1'b0;
      core_l1_req_o <= '0;
    end else begin
      if (driving && l1_core_req_ready_i[drive_thread]) begin
        outstanding_t entry;
        entry.seq = next_seq[drive_thread]++;
        entry.req = drive_entry.req;
        entry.accept_cycle = cycle;
        entry.expect_latency = drive_entry.expect_latency;
        entry.expect_error = drive_entry.expect_error;
        entry.performed = 1'b0;
        entry.perf_data = '0;
        entry.held_at_accept = held_cycles;
        entry.waits_older = 1'b0;
        begin
          outstanding_t row[int unsigned];
          row = outstanding[drive_thread];
          // Check the acknowledgment bound only for a store that finds its thread idle and the
          // store buffer half empty, because store-buffer room is not visible at the port.
          entry.waits_older = row.num() > 0 || pending_store_count() >= SbEntries / 2;
        end
        outstanding[drive_thread][int'(drive_entry.req.tag)] = entry;
        note($sformatf(
             "core accept thread %0d tag %0d %s %h be %h data %h",
             drive_thread,
             drive_entry.req.tag,
             drive_entry.req.op.name(),
             drive_entry.req.addr,
             drive_entry.req.be,
             drive_entry.req.data
             ));
        if (stim_log) begin
          $display("stim thread %0d request %0d cycle %0d %s addr %h be %h data %h", drive_thread,
                   entry.seq, cycle, drive_entry.req.op.name(), drive_entry.req.addr,
                   drive_entry.req.be, drive_entry.req.data);
        end
        for (int i = 0; i < queue[drive_thread].size(); i++) begin
          if (queue[drive_thread][i].id == drive_entry.id) begin
            queue[drive_thread].delete(i);
            break;
          end
        end
        stat_requests++;
        if (drive_entry.req.op == OP_STORE && !drive_entry.expect_error) begin
          pending_store_t store;
          store.seq  = entry.seq;
          store.addr = word_of(drive_entry.req.addr);
          store.be   = drive_entry.req.be;
          store.data = drive_entry.req.data;
          pending_stores[drive_thread].push_back(store);
        end
      end

      driving = 1'b0;
      if (stim_range(StreamThread, 99) < issue_pct) begin
        // Prefer threads that were ready in the last cycle
        for (int k = 1; k <= 2 * ThreadsPerCore && !driving; k++) begin
          int t;
          int tag;
          t = (last_thread + k) % ThreadsPerCore;
          if (queue[t].size() == 0 || (k <= ThreadsPerCore && !l1_core_req_ready_i[t])) continue;
          tag = free_tag(t);
          if (tag < 0) continue;
          drive_thread = t;
          drive_entry = queue[t][0];
          drive_entry.req.tag = ReqTagW'(tag);
          driving = 1'b1;
          last_thread = t;
        end
      end
      core_l1_req_valid_o <= driving;
      core_l1_req_o <= driving ? drive_entry.req : '0;
    end
  end

  localparam int unsigned StoreAckBound = 14;

  // Sample the response and perform record
  always @(posedge clk_i) begin
    rsp_valid_q <= l1_core_rsp_valid_i;
    rsp_q <= l1_core_rsp_i;
    perf_q <= l1_perf_i;
    reset_seen_q <= !rst_ni;
  end

  // Check a performed store against the thread's pending stores
  function automatic void perform_store(input perf_event_t event_in);
    int           thread;
    int           matched;
    line_t        line;
    logic  [63:0] merged;
    logic  [ 7:0] merged_be;
    int           prefix    [$];
    thread = int'(event_in.thread);
    line = line_of_word(event_in.addr);
    matched = 0;
    merged = '0;
    merged_be = '0;
    for (int i = 0; i < pending_stores[thread].size(); i++) begin
      if (pending_stores[thread][i].addr != event_in.addr) continue;
      prefix.push_back(i);
      for (int b = 0; b < 8; b++) begin
        if (pending_stores[thread][i].be[b])
          merged[b*8+:8] = pending_stores[thread][i].data[b*8+:8];
      end
      merged_be |= pending_stores[thread][i].be;
      if (merged_be == event_in.be && ((merged ^ event_in.wdata) & be_to_mask(
              merged_be
          )) == '0) begin
        matched = prefix.size();
        break;
      end
    end
    check(matched > 0, $sformatf(
          "store performed by thread %0d to word %h be %h data %h matches no run of its pending stores",
          thread,
          event_in.addr,
          event_in.be,
          event_in.wdata
          ));
    for (int k = matched - 1; k >= 0; k--) pending_stores[thread].delete(prefix[k]);
    check(state_of(line) == MS_E || state_of(line) == MS_M, $sformatf(
          "store performed to line %h held %s, not writable", line, state_of(line).name()));
    l1_state[line] = MS_M;
    last_store_cycle[line] = event_cycle();
    shadow_write(event_in.addr, event_in.be, event_in.wdata);
  endfunction

  // Cycle of the events sampled at the last rising edge, seen from the falling edge
  function automatic longint event_cycle();
    return cycle - 1;
  endfunction

  function automatic logic [63:0] be_to_mask(input logic [7:0] be);
    logic [63:0] mask;
    for (int b = 0; b < 8; b++) mask[b*8+:8] = {8{be[b]}};
    return mask;
  endfunction

  // Check a bound load against the witness order
  function automatic void perform_load(input perf_event_t event_in);
    int                  thread;
    int                  tag;
    outstanding_t        entry;
    logic         [63:0] expected;
    logic         [63:0] current;
    bit                  ok;
    thread = int'(event_in.thread);
    tag = int'(event_in.tag);
    if (!outstanding[thread].exists(tag)) begin
      check(1'b0, $sformatf("load performed for thread %0d tag %0d with no request", thread, tag));
      return;
    end
    entry = outstanding[thread][tag];
    check((entry.req.op inside {OP_LOAD, OP_LR}) && !entry.performed, $sformatf(
          "load event for thread %0d tag %0d is not an unperformed load or LR", thread, tag));
    check(event_in.addr == word_of(entry.req.addr), $sformatf(
          "load event address %h, request word %h", event_in.addr, word_of(entry.req.addr)));

    // Enabled bytes are exact. Other bytes of the word may or may not see own buffered stores.
    current = shadow_word(event_in.addr);
    ok = 1'b1;
    for (int b = 0; b < 8; b++) begin
      expected[b*8+:8] = expected_byte(thread, entry.seq, event_in.addr, b);
      if (entry.req.be[b]) ok &= event_in.rdata[b*8+:8] == expected[b*8+:8];
      else
        ok &= event_in.rdata[b*8+:8] == expected[b*8+:8] || event_in.rdata[b*8+:8] == current[b*8+:8];
    end
    check(ok, $sformatf(
          "thread %0d tag %0d load of word %h bound %h, expected %h (be %h)",
          thread,
          tag,
          event_in.addr,
          event_in.rdata,
          expected,
          entry.req.be
          ));
    outstanding[thread][tag].performed = 1'b1;
    outstanding[thread][tag].perf_data = event_in.rdata;
  endfunction

  // Check an AMO against the witness order and write its new word
  function automatic void perform_amo(input perf_event_t event_in);
    int           thread;
    int           tag;
    outstanding_t entry;
    line_t        line;
    logic  [63:0] current;
    logic  [63:0] mask;
    thread = int'(event_in.thread);
    tag = int'(event_in.tag);
    if (!outstanding[thread].exists(tag)) begin
      check(1'b0, $sformatf("AMO performed for thread %0d tag %0d with no request", thread, tag));
      return;
    end
    entry = outstanding[thread][tag];
    line = line_of_word(event_in.addr);
    check(entry.req.op == OP_AMO && !entry.performed, $sformatf(
          "AMO event for thread %0d tag %0d is not an unperformed AMO", thread, tag));
    check(event_in.addr == word_of(entry.req.addr) && event_in.be == entry.req.be, $sformatf(
          "AMO event word %h be %h, request word %h be %h", event_in.addr, event_in.be,
          word_of(entry.req.addr), entry.req.be));

    // Older stores of the thread have performed, so the old word is the coherent one
    current = shadow_word(event_in.addr);
    mask = be_to_mask(entry.req.be);
    check(((event_in.rdata ^ current) & mask) == '0, $sformatf(
          "thread %0d tag %0d AMO of word %h read %h, expected %h (be %h)", thread, tag,
          event_in.addr, event_in.rdata, current, entry.req.be));
    check(((event_in.wdata ^ amo_result(entry.req.amo_fn, entry.req.be, current, entry.req.data))
           & mask) == '0, $sformatf(
          "thread %0d tag %0d %s of word %h wrote %h from %h and operand %h", thread, tag,
          entry.req.amo_fn.name(), event_in.addr, event_in.wdata, current, entry.req.data));
    check(state_of(line) == MS_E || state_of(line) == MS_M, $sformatf(
          "AMO performed to line %h held %s, not writable", line, state_of(line).name()));
    l1_state[line] = MS_M;
    last_store_cycle[line] = event_cycle();
    shadow_write(event_in.addr, entry.req.be, event_in.wdata);
    stat_amos++;
    outstanding[thread][tag].performed = 1'b1;
    outstanding[thread][tag].perf_data = event_in.rdata;
  endfunction

  // Check one response
  function automatic void respond(input core_rsp_t rsp);
    int           thread;
    int           tag;
    longint       latency;
    outstanding_t entry;
    outstanding_t older   [int unsigned];
    thread = int'(rsp.thread);
    tag = int'(rsp.tag);
    if (!outstanding[thread].exists(tag)) begin
      check(1'b0, $sformatf("response to thread %0d tag %0d with nothing outstanding", thread, tag
            ));
      return;
    end
    entry   = outstanding[thread][tag];
    latency = event_cycle() - entry.accept_cycle;
    stat_responses++;

    // Same-line and fence order
    older = outstanding[thread];
    foreach (older[other]) begin
      if (older[other].seq >= entry.seq) continue;
      if (entry.req.op == OP_FENCE || older[other].req.op == OP_FENCE || line_match(
              older[other].req, entry.req
          )) begin
        check(1'b0, $sformatf(
              "thread %0d tag %0d responded ahead of older tag %0d", thread, tag, other));
      end
    end

    // Status and timing
    if (entry.expect_error) begin
      check(rsp.status == RSP_ERROR, $sformatf(
            "thread %0d tag %0d status %s, expected ERROR", thread, tag, rsp.status.name()));
    end else begin
      check(rsp.status == RSP_OKAY, $sformatf(
            "thread %0d tag %0d status %s, expected OKAY", thread, tag, rsp.status.name()));
    end
    if (entry.expect_latency >= 0) begin
      check(latency == longint'(entry.expect_latency), $sformatf(
            "thread %0d tag %0d answered after %0d cycles, expected %0d",
            thread,
            tag,
            latency,
            entry.expect_latency
            ));
      stat_hits_timed++;
    end
    if (entry.req.op == OP_STORE && !entry.expect_error && !entry.waits_older) begin
      check(latency <= longint'(StoreAckBound), $sformatf(
            "thread %0d tag %0d store acknowledged after %0d cycles, bound %0d",
            thread,
            tag,
            latency,
            StoreAckBound
            ));
    end

    // Data
    if (entry.req.op == OP_LOAD && fill_cycle.exists(line_of(entry.req.addr))) begin
      longint waited;
      waited = event_cycle() - fill_cycle[line_of(entry.req.addr)];
      if (fill_cycle[line_of(
              entry.req.addr
          )] > entry.accept_cycle && waited > max_line_buffer_delay) begin
        max_line_buffer_delay = waited;
      end
    end
    if (entry.req.op == OP_AMO && !entry.expect_error) begin
      check(entry.performed, $sformatf(
            "thread %0d tag %0d AMO responded without a perform event", thread, tag));
      check(((rsp.data ^ entry.perf_data) & be_to_mask(entry.req.be)) == '0, $sformatf(
            "thread %0d tag %0d AMO returned %h, its perform read %h", thread, tag, rsp.data,
            entry.perf_data));
    end else if ((entry.req.op inside {OP_LOAD, OP_LR}) && !entry.expect_error) begin
      check(entry.performed, $sformatf(
            "thread %0d tag %0d load responded without a perform event", thread, tag));
      check(rsp.data == entry.perf_data, $sformatf(
            "thread %0d tag %0d load returned %h, bound %h", thread, tag, rsp.data, entry.perf_data
            ));
    end else if (rsp.status == RSP_OKAY) begin
      check(rsp.data == '0, $sformatf(
            "thread %0d tag %0d %s answered data %h, expected 0",
            thread,
            tag,
            entry.req.op.name(),
            rsp.data
            ));
    end
    if (entry.req.op == OP_FENCE && !entry.expect_error) begin
      bit older_store = 1'b0;
      for (int i = 0; i < pending_stores[thread].size(); i++) begin
        older_store |= pending_stores[thread][i].seq < entry.seq;
      end
      check(!older_store, $sformatf(
            "thread %0d fence tag %0d responded before its older stores performed", thread, tag));
    end
    outstanding[thread].delete(tag);
  endfunction

  // Process events after the commits of their cycle
  always @(negedge clk_i) begin
    report_cycle = event_cycle();
    if (rst_ni && !reset_seen_q && !in_reset) begin
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (!perf_q[slot].valid) continue;
        note($sformatf(
             "perform slot %0d %s thread %0d tag %0d word %h be %h rdata %h wdata %h",
             slot,
             perf_q[slot].kind.name(),
             perf_q[slot].thread,
             perf_q[slot].tag,
             perf_q[slot].addr,
             perf_q[slot].be,
             perf_q[slot].rdata,
             perf_q[slot].wdata
             ), event_cycle());
        case (perf_q[slot].kind)
          PERF_LOAD, PERF_LR: perform_load(perf_q[slot]);
          PERF_STORE: perform_store(perf_q[slot]);
          PERF_AMO: perform_amo(perf_q[slot]);
          default: check(1'b0, $sformatf("unexpected perform event %s", perf_q[slot].kind.name()));
        endcase
      end
      if (!rsp_valid_q) begin
        stat_idle_rsp_cycles++;
        if (rsp_q != '0) begin
          check(1'b0, $sformatf(
                "response fields set while the valid is low: thread %0d tag %0d data %h %s",
                rsp_q.thread, rsp_q.tag, rsp_q.data, rsp_q.status.name()));
        end
      end
      if (rsp_valid_q) begin
        note($sformatf(
             "core response thread %0d tag %0d data %h %s",
             rsp_q.thread,
             rsp_q.tag,
             rsp_q.data,
             rsp_q.status.name()
             ), event_cycle());
        respond(rsp_q);
      end

      for (int t = 0; t < ThreadsPerCore; t++) begin
        outstanding_t row[int unsigned];
        row = outstanding[t];
        foreach (row[tag]) begin
          longint age;
          age = event_cycle() - row[tag].accept_cycle - (held_cycles - row[tag].held_at_accept);
          if (age > response_bound() && !watchdog_reported[t].exists(tag)) begin
            watchdog_reported[t][tag] = 1'b1;
            check(1'b0, $sformatf(
                  "thread %0d tag %0d (%s %h) has no response after %0d cycles",
                  t,
                  tag,
                  row[tag].req.op.name(),
                  row[tag].req.addr,
                  response_bound()
                  ));
          end
        end
      end
    end
    if (!rst_ni) begin
      for (int t = 0; t < ThreadsPerCore; t++) watchdog_reported[t].delete();
    end
    report_cycle = -1;
  end

  // Check that no thread is ready in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      check(l1_core_req_ready_i == '0 && !l1_core_rsp_valid_i && l1_core_rsp_i == '0,
            "core port active in reset");
    end
  end

endmodule
