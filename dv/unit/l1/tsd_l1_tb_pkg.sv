// L1 testbench reference model

package tsd_l1_tb_pkg;

  import tsd_pkg::*;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [LineBytes*8-1:0] line_data_t;

  // Line state of the cache under test as seen from its ports
  typedef enum int {
    MS_I,
    MS_S,
    MS_E,
    MS_O,
    MS_M
  } model_state_e;

  // Writeback entry of the cache under test as seen on the bus
  typedef enum int {
    WB_NONE,
    WB_UNORDERED,
    WB_ORDERED
  } model_wb_e;

  // Accepted core request waiting for its response
  typedef struct {
    int unsigned seq;
    core_req_t   req;
    longint      accept_cycle;
    int          expect_latency;
    logic        expect_error;
    logic        performed;
    logic [63:0] perf_data;
    logic        waits_older;
    longint      held_at_accept;
  } outstanding_t;

  // Acknowledged or accepted store not yet performed
  typedef struct {
    int unsigned seq;
    word_addr_t  addr;
    logic [7:0]  be;
    logic [63:0] data;
  } pending_store_t;

  // Run configuration
  int unsigned cfg_mem_latency_min = 8;
  int unsigned cfg_mem_latency_max = 24;
  int unsigned cfg_cmpl_latency_min = 4;
  int unsigned cfg_cmpl_latency_max = 16;
  int unsigned cfg_beat_ready_pct = 100;
  int unsigned cfg_mem_kill_pct = 0;
  int unsigned cfg_grant_pct = 100;
  int unsigned cfg_remote_write_pct = 60;
  int unsigned cfg_supply_bound = 400;
  int unsigned cfg_install_grace = 300;
  bit cfg_hold_l1_writeback = 1'b0;
  bit cfg_hold_l1_reads = 1'b0;
  bit cfg_hold_mem_data = 1'b0;
  bit cfg_hold_cmpl = 1'b0;
  bit cfg_hold_remote_data = 1'b0;

  // Run state
  bit trace;
  longint cycle;
  longint report_cycle = -1;
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned max_failures = 20;
  bit in_reset;

  // Coherent memory, backing memory and line states
  line_data_t shadow_mem[line_t];
  line_data_t backing_mem[line_t];
  model_state_e l1_state[line_t];
  model_wb_e l1_wb[line_t];
  longint l1_strict_until[line_t];
  longint l1_loose_until[line_t];
  bit l1_txn_open[line_t];
  longint last_store_cycle[line_t];
  line_t hot_lines[$];

  // Core side state
  outstanding_t outstanding[ThreadsPerCore][int unsigned];
  pending_store_t pending_stores[ThreadsPerCore][$];
  int unsigned next_seq[ThreadsPerCore];

  // Statistics
  int unsigned stat_requests;
  int unsigned stat_responses;
  int unsigned stat_hits_timed;
  int unsigned stat_l1_kills;
  int unsigned stat_l1_supplies;
  int unsigned stat_l1_writebacks;
  int unsigned stat_remote_commits;
  int unsigned stat_l1_commits;
  int unsigned stat_retries;
  int unsigned stat_max_open;
  int unsigned stat_snarfs;
  int unsigned stat_dropped_stores;
  int unsigned stat_cbo_wait_kills;
  int unsigned stat_notices;
  int unsigned stat_snarf_wires;
  int unsigned stat_notice_clears;
  int unsigned stat_notice_replays;
  int unsigned stat_idle_rsp_cycles;
  int unsigned stat_amos;
  int unsigned stat_l1_cbos;
  longint max_supply_delay;
  longint max_line_buffer_delay;
  bus_cmd_e own_commits[line_t][$];

  // Clean-eviction notice of the last request presented for a line, of each own grant, and of
  // each own commit
  typedef struct {
    bit    valid;
    line_t line;
  } notice_t;

  typedef struct {
    longint   cycle;
    bus_cmd_e cmd;
    notice_t  notice;
  } own_commit_t;

  notice_t     req_notice[line_t];
  notice_t     grant_notices[line_t][$];
  own_commit_t own_commit_log[line_t][$];
  longint fill_cycle[line_t];

  // Cycles in which a test held some agent back on purpose, and the longest memory latency
  longint held_cycles;
  int unsigned max_mem_latency;

  // Response-time bound of the specification, with W = 128 and L the memory model's latency
  function automatic longint response_bound();
    longint data;
    data = longint'(max_mem_latency) + 2 + 36;
    return 2 * (9 * (42 + 5 + data) + 128 + 40);
  endfunction

  // Report one check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("[%0d] check failed: %s", report_cycle >= 0 ? report_cycle : cycle, what);
      if (checks_failed >= max_failures) begin
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        $fatal(1, "too many failures");
      end
    end
  endfunction

  // Print one event when tracing
  function automatic void note(input string what, input longint at = -1);
    if (trace) $display("[%0d] %s", at >= 0 ? at : cycle, what);
  endfunction

  // Make the first contents of a line unique per word
  function automatic line_data_t initial_line(input line_t line);
    line_data_t data;
    for (int w = 0; w < WordsPerLine; w++) begin
      data[w*64+:64] = {8'hc0 | 8'(w), 22'(line >> 12), 34'(line)} ^ 64'h5a5a_0000_0000_a5a5;
    end
    return data;
  endfunction

  function automatic line_data_t shadow_line(input line_t line);
    if (!shadow_mem.exists(line)) shadow_mem[line] = initial_line(line);
    return shadow_mem[line];
  endfunction

  function automatic line_data_t memory_line(input line_t line);
    if (!backing_mem.exists(line)) backing_mem[line] = initial_line(line);
    return backing_mem[line];
  endfunction

  function automatic model_state_e state_of(input line_t line);
    if (!l1_state.exists(line)) return MS_I;
    return l1_state[line];
  endfunction

  function automatic model_wb_e wb_of(input line_t line);
    if (!l1_wb.exists(line)) return WB_NONE;
    return l1_wb[line];
  endfunction

  function automatic bit strict_kill(input line_t line);
    if (l1_txn_open.exists(line) && l1_txn_open[line]) return 1'b1;
    if (!l1_strict_until.exists(line)) return 1'b0;
    return cycle <= l1_strict_until[line];
  endfunction

  function automatic bit loose_kill(input line_t line);
    if (!l1_loose_until.exists(line)) return 1'b0;
    return cycle <= l1_loose_until[line];
  endfunction

  function automatic logic [63:0] shadow_word(input word_addr_t addr);
    line_data_t data;
    data = shadow_line(line_t'(addr >> WordSelW));
    return data[addr[WordSelW-1:0]*64+:64];
  endfunction

  function automatic void shadow_write(input word_addr_t addr, input logic [7:0] be,
                                       input logic [63:0] wdata);
    line_t      line;
    line_data_t data;
    line = line_t'(addr >> WordSelW);
    data = shadow_line(line);
    for (int b = 0; b < 8; b++) begin
      if (be[b]) data[addr[WordSelW-1:0]*64+b*8+:8] = wdata[b*8+:8];
    end
    shadow_mem[line] = data;
  endfunction

  function automatic word_addr_t word_of(input logic [PaddrW-1:0] addr);
    return addr[PaddrW-1:3];
  endfunction

  function automatic line_t line_of_word(input word_addr_t addr);
    return line_t'(addr >> WordSelW);
  endfunction

  // Drop the pending stores to a line whose fill failed
  function automatic void drop_stores(input line_t line);
    for (int t = 0; t < ThreadsPerCore; t++) begin
      for (int i = pending_stores[t].size() - 1; i >= 0; i--) begin
        if (line_of_word(pending_stores[t][i].addr) == line) begin
          pending_stores[t].delete(i);
          stat_dropped_stores++;
        end
      end
    end
  endfunction

  // Tell whether some thread waits on a load of a line
  function automatic bit core_reads_line(input line_t line);
    for (int t = 0; t < ThreadsPerCore; t++) begin
      outstanding_t row[int unsigned];
      row = outstanding[t];
      foreach (row[tag]) begin
        if (row[tag].req.op == OP_LOAD && line_of(row[tag].req.addr) == line) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Value a load of one thread must see in one byte
  function automatic logic [7:0] expected_byte(input int thread, input int unsigned seq,
                                               input word_addr_t addr, input int b);
    logic [ 7:0] value;
    bit          found;
    logic [63:0] word;
    found = 1'b0;
    for (int i = 0; i < pending_stores[thread].size(); i++) begin
      if (pending_stores[thread][i].seq < seq && pending_stores[thread][i].addr == addr &&
          pending_stores[thread][i].be[b]) begin
        value = pending_stores[thread][i].data[b*8+:8];
        found = 1'b1;
      end
    end
    if (found) return value;
    word = shadow_word(addr);
    return word[b*8+:8];
  endfunction

  // New word of an AMO from the old word and the operand, in the lanes of its byte enables
  function automatic logic [63:0] amo_result(input amo_fn_e fn, input logic [7:0] be,
                                             input logic [63:0] memory,
                                             input logic [63:0] operand);
    logic [63:0] result;
    int unsigned lane;
    int unsigned width;
    longint signed sa;
    longint signed sb;
    longint unsigned ua;
    longint unsigned ub;
    result = memory;
    width  = (be == 8'hff) ? 64 : 32;
    lane   = (be == 8'hf0) ? 32 : 0;
    ua = (width == 64) ? memory : longint'(memory[lane+:32]);
    ub = (width == 64) ? operand : longint'(operand[lane+:32]);
    sa = (width == 64) ? signed'(memory) : longint'(signed'(memory[lane+:32]));
    sb = (width == 64) ? signed'(operand) : longint'(signed'(operand[lane+:32]));
    case (fn)
      AMO_SWAP: ua = ub;
      AMO_ADD:  ua = ua + ub;
      AMO_XOR:  ua = ua ^ ub;
      AMO_AND:  ua = ua & ub;
      AMO_OR:   ua = ua | ub;
      AMO_MIN:  ua = (sa < sb) ? ua : ub;
      AMO_MAX:  ua = (sa > sb) ? ua : ub;
      AMO_MINU: ua = (ua < ub) ? ua : ub;
      AMO_MAXU: ua = (ua > ub) ? ua : ub;
      default:  ua = ub;
    endcase
    if (width == 64) result = ua;
    else result[lane+:32] = ua[31:0];
    return result;
  endfunction

  // Build a byte-enable mask of a naturally aligned access
  function automatic logic [7:0] mask_of(input int size_log2, input logic [PaddrW-1:0] addr);
    logic [7:0] ones;
    ones = 8'((1 << (1 << size_log2)) - 1);
    return ones << (addr[2:0] & ~3'((1 << size_log2) - 1));
  endfunction

  // Forget all state that a reset clears
  function automatic void model_reset();
    // Every cache loses its dirty data, so memory becomes the coherent copy.
    shadow_mem.delete();
    foreach (backing_mem[line]) shadow_mem[line] = backing_mem[line];
    l1_state.delete();
    l1_wb.delete();
    l1_strict_until.delete();
    l1_loose_until.delete();
    l1_txn_open.delete();
    last_store_cycle.delete();
    for (int t = 0; t < ThreadsPerCore; t++) begin
      outstanding[t].delete();
      pending_stores[t].delete();
    end
  endfunction

endpackage
