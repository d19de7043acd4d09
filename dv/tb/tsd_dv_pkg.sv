// Testbench shared state

package tsd_dv_pkg;

  import tsd_pkg::*;

  localparam int unsigned MaxThreads = MaxCores * ThreadsPerCore;
  localparam int unsigned TagCount = 1 << ReqTagW;

  // AXI response codes
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

  // Address map of the stimulus, in lines
  localparam longint unsigned SharedBase = 64'h00_0010_0000;
  localparam longint unsigned SetBase = 64'h00_0040_0000;
  localparam longint unsigned PrivateBase = 64'h00_1000_0000;
  localparam longint unsigned StreamBase = 64'h00_4000_0000;
  localparam longint unsigned SlvErrBase = 64'h80_0000_0000;
  localparam longint unsigned DecErrBase = 64'h90_0000_0000;
  localparam longint unsigned PoisonBase = 64'ha0_0000_0000;
  localparam longint unsigned WrErrBase = 64'hb0_0000_0000;
  localparam longint unsigned RegionSize = 64'h01_0000_0000;
  localparam longint unsigned LockBase = 64'h00_0080_0000;

  // One request as the testbench sees it
  typedef struct {
    longint      seq;
    int unsigned core;
    int unsigned thread;
    core_req_t   req;
    longint      accept_cycle;
    bit          performed;
    logic [63:0] perf_rdata;
    rsp_status_e expect_status;
    int unsigned gap;
    bit          wait_idle;
    bit          late;
  } dv_req_t;

  // Observed events, stamped with the cycle of the rising edge that sampled them
  typedef struct {
    longint      cycle;
    int unsigned core;
    int unsigned slot;
    perf_event_t perf;
  } perf_rec_t;

  typedef struct {
    longint      cycle;
    bus_commit_t commit;
  } commit_rec_t;

  typedef struct {
    longint    cycle;
    bus_beat_t beat;
  } beat_rec_t;

  typedef struct {
    longint      cycle;
    int unsigned core;
    core_rsp_t   rsp;
  } rsp_rec_t;

  // Event log kept for the corner-case covers
  typedef enum int unsigned {
    LogAccept,
    LogResponse,
    LogCommit,
    LogBeat,
    LogWriteDone,
    LogPerfRecord,
    LogRequest,
    LogAnswer,
    LogCompletion
  } log_kind_e;

  typedef struct {
    longint             cycle;
    log_kind_e          kind;
    int unsigned        gid;
    logic [ReqTagW-1:0] tag;
    core_op_e           op;
    longint unsigned    line;
    bus_commit_t        commit;
    logic [TxnIdW-1:0]  tid;
    logic               beat;
    logic [63:0]        data;
    rsp_status_e        status;
    int unsigned        agent;
    int unsigned        slot;
    perf_event_t        perf;
    bus_req_t           bus_req;
    bus_sresp_t         sresp;
  } log_rec_t;

  // Global cycle count, advanced by the clock generator, and the last request or response
  longint cycle;
  longint last_activity;
  int unsigned num_cores = 2;
  bit build_l2 = 1'b0;

  // Event queues filled by monitors at the rising edge, drained by the checker
  dv_req_t accept_queue[$];
  perf_rec_t perf_queue[$];
  commit_rec_t commit_queue[$];
  beat_rec_t beat_queue[$];
  rsp_rec_t rsp_queue[$];
  longint unsigned lost_line_queue[$];

  // Set by a throughput test over its measured window, for monitors that count only there
  bit perf_window = 1'b0;

  // Unkilled L1 reads and the clean-eviction notices carried by unkilled commits
  longint unsigned l1_reads_committed;
  longint unsigned notices_committed;

  // BackInvalidates in the L2's memory-side queue not yet granted, in the current cycle, and
  // the BackInvalidates broadcast so far, from the L2 load monitor
  int unsigned back_queued_now;
  longint unsigned back_broadcasts;

  // Lines whose dirty data an L1 supplied to another L1 while a walk was watched
  bit watching_moves = 1'b0;
  bit moved_lines[longint unsigned];

  // Line whose events are printed, from +trace_line, or -1 for none
  longint trace_line = -1;

  // Stimulus kinds of the random generator
  typedef enum int unsigned {
    GenMix,
    GenStream,
    GenHits,
    GenLock
  } gen_mode_e;

  // Scripted requests per thread, taken before any random ones
  dv_req_t script[MaxThreads][$];
  int unsigned random_left[MaxThreads];
  gen_mode_e gen_mode[MaxThreads];
  bit thread_has_item[MaxThreads];

  // Counters for the performance tests and the corner-case covers
  longint unsigned accepted[MaxCores];
  longint unsigned beats_seen;
  int unsigned stream_outstanding[MaxCores];
  longint unsigned idle_cycles[MaxCores];
  longint unsigned blocked_cycles[MaxCores];
  bit log_events = 1'b0;
  log_rec_t event_log[$];
  int unsigned axi_reads_of_line[longint unsigned];
  longint unsigned commits_of_cmd[int unsigned];
  int unsigned axi_writes_of_line[longint unsigned];
  longint axi_bresp_cycle_of_line[longint unsigned];
  logic [1:0] axi_read_error_once[longint unsigned];
  logic [1:0] axi_write_error_once[longint unsigned];

  // L1 waits of the response-time bound, per L1
  int unsigned install_waits[MaxCores];
  int unsigned install_rewaits[MaxCores];
  int unsigned install_claims[MaxCores];
  int unsigned install_held_off[MaxCores];
  int unsigned install_waits_most[MaxCores];
  int unsigned chain_rewaits[MaxCores];
  int unsigned chain_refusals[MaxCores];
  int unsigned refusals_most[MaxCores];
  int unsigned claims_kept[MaxCores];
  int unsigned claim_wakes[MaxCores];
  int unsigned bus_kills[MaxCores];
  int unsigned bus_retries_behind[MaxCores];
  int unsigned bus_ahead_most[MaxCores];
  int unsigned mshr_waits[MaxCores];
  int unsigned mshr_passovers[MaxCores];
  int unsigned mshr_overtaken_most[MaxCores];

  // Kill rounds on a line conflict, per request, over the whole run
  int unsigned hot_requests_killed;
  int unsigned hot_requests_done;
  int unsigned hot_requests_gone;
  int unsigned hot_conflict_kills;
  int unsigned hot_order_kills;
  int unsigned hot_passes;
  int unsigned hot_wb_passes;
  int unsigned hot_mem_passes;
  int unsigned hot_snarfs;
  int unsigned hot_rounds_most;
  int unsigned hot_round_counts[int unsigned];
  string hot_rounds_worst = "none";

  // Maintenance walk waits in each L1's MSHR waiter order
  int unsigned walk_waits[MaxCores];
  longint walk_wait_longest[MaxCores];
  int unsigned walk_overtaken_most[MaxCores];
  longint walk_busy_cycles[MaxCores];
  longint walk_crowded_cycles[MaxCores];
  int unsigned walk_position[MaxCores];
  bit walk_busy[MaxCores];
  int unsigned walk_clean_way[longint unsigned];

  // Core passes in S1 while a walk pass of their set took an MSHR in S2
  int unsigned walk_miss_meets;

  // Walk passes in S1 behind a walk pass of the same line that missed its own way
  int unsigned walk_stale_meets;

  // Cycles in which a CBO's MSHR installs a line that another MSHR of its L1 holds as its
  // clean-eviction notice, per L1
  int unsigned cbo_notice_installs[MaxCores];

  // Cycles in which an atomic pass in A2 was dropped for a snoop to its line, per L1
  longint unsigned a2_drop_cycles[MaxCores];

  // End-of-test handshake with the checker
  bit end_requested;
  bit end_done;
  int unsigned thread_outstanding[MaxThreads];
  longint issue_seq;

  // Random mix knobs, in percent
  int unsigned mix_store_pct = 35;
  int unsigned mix_fence_pct = 3;
  int unsigned mix_bad_pct = 0;
  int unsigned mix_atomic_pct = 10;
  int unsigned mix_shared_pct = 30;
  int unsigned mix_set_pct = 25;
  int unsigned mix_error_pct = 0;
  int unsigned mix_gap_max = 3;
  int unsigned hit_mix_misses = 0;
  int unsigned miss_target = 8;
  int unsigned stream_skew = 0;
  int unsigned stream_offset = 0;

  // Stream the same lines from the odd threads of every core, each with the same thread of the
  // other cores, so that the L1s snarf each other while the even threads use up the slots
  bit stream_shared = 1'b0;

  // Store to the shared lines in place of loading them, so that the L1s kill each other's
  // requests at their commits on those lines
  bit stream_shared_store = 1'b0;
  int unsigned l2_sweep_cycles = 256;
  int unsigned misses_in_flight[MaxCores];
  bit drive_unready = 1'b0;
  longint first_accept[MaxThreads];
  int unsigned shared_lines = 4;
  int unsigned set_lines = 6;
  int unsigned private_lines = 16;

  // Checker knobs; a response bound of 0 takes the specification's formula
  bit atomics_built = 1'b0;
  longint rsp_bound = 0;
  int unsigned lrsc_window = 128;
  longint axi_max_latency;
  longint watchdog_cycles = 20000;
  int unsigned errors;
  int unsigned checks;
  bit quiet = 1'b0;

  // Lock loops, and what the checker saw of SCs and cache-block operations
  int unsigned mix_lock_pct = 0;
  bit mix_cbos = 1'b1;
  int unsigned lock_lines = 1;
  int unsigned lock_spin_limit = 64;
  longint unsigned lock_acquired[8];
  bit lock_count_valid = 1'b1;
  int unsigned sc_success_count;
  int unsigned sc_fail_count;
  int unsigned sc_must_fail_count;
  int unsigned sc_window_fail_count;
  int unsigned sc_window_checks;
  int unsigned sc_quiet_checks;
  int unsigned lr_passed_count;
  int unsigned lr_passed_window_count;
  int unsigned cbo_memory_checks;
  int unsigned cbo_memory_skipped;

  // Memory contents behind the AXI port
  logic [63:0] axi_mem[longint unsigned];
  bit axi_poison[longint unsigned];

  // AXI slave knobs
  bit axi_fixed = 1'b0;
  int unsigned axi_fixed_latency = 60;
  int unsigned axi_lat_min = 4;
  int unsigned axi_lat_max = 80;
  int unsigned axi_ready_pct = 70;
  int unsigned axi_gap_pct = 20;
  bit axi_interleave = 1'b0;
  bit axi_regions_on = 1'b1;
  bit axi_hold_writes = 1'b0;
  bit axi_hold_reads = 1'b0;
  bit axi_hold_bresp = 1'b0;

  // Cycles from the last W beat of a write to its response, or 0 for the latency of the mode
  int unsigned axi_bresp_delay = 0;
  int unsigned axi_reads_waiting;
  int unsigned axi_bresp_waiting;
  int unsigned axi_reads;
  int unsigned axi_writes;
  int unsigned axi_read_errors;

  // Contents of a word never written
  function automatic logic [63:0] initial_word(longint unsigned word);
    logic [31:0] low;
    low = word[31:0];
    return {low * 32'h9e37_79b1 ^ 32'h7f4a_7c15, low ^ 32'hc2b2_ae35 ^ {word[39:32], 24'h0}};
  endfunction

  // Lock k and the counter it guards sit on two lines of their own
  function automatic longint unsigned lock_word(int unsigned lock);
    return (LockBase >> 3) + lock * 2 * WordsPerLine;
  endfunction

  function automatic longint unsigned lock_counter_word(int unsigned lock);
    return lock_word(lock) + WordsPerLine;
  endfunction

  function automatic logic [63:0] memory_word(longint unsigned word);
    if (axi_mem.exists(word)) return axi_mem[word];
    return initial_word(word);
  endfunction

  // Regions by byte address
  function automatic bit in_region(longint unsigned addr, longint unsigned base);
    return (addr >= base) && (addr < base + RegionSize);
  endfunction

  // Error of one read beat: by line, both beats, only beat 0 or only beat 1 carry it
  function automatic logic [1:0] beat_resp_of(longint unsigned addr);
    logic [1:0] resp;
    resp = read_resp_of(addr);
    case ((addr >> OffsetW) & 3)
      1: return ((addr >> 5) & 1) == 0 ? resp : AxiOkay;
      2: return ((addr >> 5) & 1) == 1 ? resp : AxiOkay;
      default: return resp;
    endcase
  endfunction

  function automatic logic [1:0] read_resp_of(longint unsigned addr);
    if (!axi_regions_on) return AxiOkay;
    if (in_region(addr, SlvErrBase)) return AxiSlvErr;
    if (in_region(addr, DecErrBase)) return AxiDecErr;
    return AxiOkay;
  endfunction

  function automatic logic [1:0] write_resp_of(longint unsigned addr);
    if (!axi_regions_on) return AxiOkay;
    if (in_region(addr, WrErrBase)) return AxiSlvErr;
    if (in_region(addr, DecErrBase)) return AxiDecErr;
    return AxiOkay;
  endfunction

  // Poison of each word in witness order, which a store of the whole word clears
  bit shadow_poison[longint unsigned];

  function automatic bit word_poisoned(longint unsigned word);
    if (shadow_poison.exists(word)) return shadow_poison[word];
    return axi_regions_on && in_region(word << 3, PoisonBase);
  endfunction

  function automatic void poison_word(longint unsigned word);
    axi_poison[word] = 1'b1;
    shadow_poison[word] = 1'b1;
  endfunction

  // Response-time bound of the specification, with the slowest AXI answer seen so far
  function automatic longint response_bound();
    if (rsp_bound > 0) return rsp_bound;
    return longint'(tsd_bus_fabric_bound_pkg::response_bound(num_cores, axi_max_latency,
                                                             lrsc_window, build_l2));
  endfunction

  function automatic bit read_poisoned(longint unsigned word);
    if (axi_regions_on && in_region(word << 3, PoisonBase)) return 1'b1;
    return axi_poison.exists(word) && axi_poison[word];
  endfunction

  // Hot lines of one thread for the hit mix, in sets no other thread of its core uses
  function automatic longint unsigned warm_line(int unsigned gid, int unsigned index);
    return (PrivateBase >> OffsetW) + gid * 4096 + (gid % ThreadsPerCore) * 8 + index;
  endfunction

  // Byte enables of a naturally aligned access
  function automatic logic [ByteEnW-1:0] be_of(int unsigned size, int unsigned offset);
    return ByteEnW'(((1 << size) - 1) << offset);
  endfunction

  function automatic bit be_legal(logic [ByteEnW-1:0] be);
    for (int size = 1; size <= 8; size *= 2) begin
      for (int offset = 0; offset < 8; offset += size) begin
        if (be == be_of(size, offset)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Request builders for scripts
  function automatic core_req_t make_req(core_op_e op, longint unsigned addr,
                                         logic [ByteEnW-1:0] be, logic [63:0] data);
    core_req_t req;
    req = '0;
    req.op = op;
    req.addr = PaddrW'(addr);
    req.be = be;
    req.data = data;
    return req;
  endfunction

  function automatic core_req_t make_fence(logic [3:0] pred, logic [3:0] succ);
    core_req_t req;
    req = '0;
    req.op = OP_FENCE;
    req.fence_pred = pred;
    req.fence_succ = succ;
    return req;
  endfunction

  function automatic dv_req_t empty_item();
    dv_req_t item;
    item.seq = 0;
    item.core = 0;
    item.thread = 0;
    item.req = '0;
    item.accept_cycle = 0;
    item.performed = 1'b0;
    item.perf_rdata = '0;
    item.expect_status = RSP_OKAY;
    item.gap = 0;
    item.wait_idle = 1'b0;
    item.late = 1'b0;
    return item;
  endfunction

  function automatic void push_script(int unsigned core, int unsigned thread, core_req_t req,
                                      int unsigned gap = 0, bit wait_idle = 1'b0);
    dv_req_t item;
    item = empty_item();
    item.core = core;
    item.thread = thread;
    item.req = req;
    item.req.thread = ThreadW'(thread);
    item.gap = gap;
    item.wait_idle = wait_idle;
    script[core*ThreadsPerCore+thread].push_back(item);
  endfunction

  function automatic void log_event(log_kind_e kind, int unsigned gid, logic [ReqTagW-1:0] tag,
                                    core_op_e op, longint unsigned line, bus_commit_t commit,
                                    logic [TxnIdW-1:0] tid, logic beat, logic [63:0] data,
                                    rsp_status_e status);
    log_rec_t record;
    if (!log_events) return;
    record.cycle = cycle;
    record.kind = kind;
    record.gid = gid;
    record.tag = tag;
    record.op = op;
    record.line = line;
    record.commit = commit;
    record.tid = tid;
    record.beat = beat;
    record.data = data;
    record.status = status;
    record.agent = 0;
    record.slot = 0;
    record.perf = '0;
    record.bus_req = '0;
    record.sresp = '0;
    event_log.push_back(record);
  endfunction

  // Checker messages
  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void note(string text);
    if (!quiet) $display("[%0d] %s", cycle, text);
  endfunction

endpackage
