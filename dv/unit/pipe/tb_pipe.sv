// Pipeline-side unit testbench: core port, store buffer, tag pipeline and data array

module tb_pipe;
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_stim_pkg::*;

  localparam int unsigned LinePool = 24;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Start high and fall before the first clock edge, so the asynchronous resets see an edge
  // from a random start
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Knobs
  int latency = 12;
  int shared_pct = 30;
  int snoop_pct = 10;
  int requests = 3000;
  int err_busy_pct = 0;
  logic mshr_ready_stall = 1'b1;
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  logic                       req_valid;
  core_req_t                  req;
  logic [ThreadsPerCore-1:0]  ready;
  logic                       rsp_valid;
  core_rsp_t                  rsp;

  // Hold a victim copy-out off the banks, as bank pressure would
  logic wb_copy_hold = 1'b0;

  // Hold S0 now and then as a full error-event queue would
  logic err_busy;

  always @(posedge clk) err_busy <= rst_n && ((stim_word(StreamLane) % 100) < err_busy_pct);

  `include "tb_pipe_wiring.svh"

  // Request pool: lines in three sets so ways are evicted, words owned by one thread each
  logic [LineAddrW-1:0] pool[LinePool];
  logic [LineAddrW-1:0] window_line;

  initial begin
    for (int i = 0; i < LinePool; i++) begin
      int tag;
      int set;
      tag     = i / 3 + 1;
      set     = 8 + (i % 3) * 40;
      pool[i] = (LineAddrW'(tag) << IndexW) | LineAddrW'(set);
    end
  end

  always @(posedge clk) window_line <= pool[stim_word(StreamLane + 1) % LinePool];

  // Reference of each thread's words in program order
  logic [63:0] model[logic [WordAddrW-1:0]];

  typedef struct {
    core_req_t req;
    logic [63:0] expect_data;
    int          accepted;
  } pending_t;

  pending_t pending[ThreadsPerCore][$];
  logic     [7:0] tag_busy[ThreadsPerCore];

  function automatic logic [63:0] model_word(input logic [WordAddrW-1:0] word);
    if (!model.exists(word)) begin
      logic [511:0] line;
      line = pipe_mem_pkg::read_line(word[WordAddrW-1:3]);
      model[word] = line[word[2:0]*64+:64];
    end
    return model[word];
  endfunction

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%0d] %s", cycle, what);
    end
  endtask

  // Record each accepted request with its expected result
  logic accept_seen;

  always @(posedge clk) begin
    accept_seen = rst_n && req_valid && ready[req.thread];
    if (rst_n && req_valid && ready[req.thread]) begin
      pending_t entry;
      entry.req         = req;
      entry.accepted    = cycle;
      entry.expect_data = '0;
      if (req.op == OP_LOAD) begin
        entry.expect_data = model_word(req.addr[PaddrW-1:3]);
      end else if ((req.op == OP_STORE) && pipe_be_ok(req.be)) begin
        logic [63:0] value;
        value = model_word(req.addr[PaddrW-1:3]);
        for (int b = 0; b < 8; b++) begin
          if (req.be[b]) value[b*8+:8] = req.data[b*8+:8];
        end
        model[req.addr[PaddrW-1:3]] = value;
      end
      pending[req.thread].push_back(entry);
    end
  end

  function automatic logic pipe_be_ok(input logic [7:0] be);
    return be_aligned(be);
  endfunction

  // Check every response against the oldest matching request
  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      int found;
      found = -1;
      for (int i = 0; i < pending[rsp.thread].size(); i++) begin
        if ((found < 0) && (pending[rsp.thread][i].req.tag == rsp.tag)) found = i;
      end
      if (found < 0) begin
        check($sformatf("response thread %0d tag %0d matches no request", rsp.thread, rsp.tag), 1'b0);
      end else begin
        pending_t entry;
        logic     well_formed;
        entry = pending[rsp.thread][found];
        well_formed = ((entry.req.op == OP_LOAD) || (entry.req.op == OP_STORE)) ? pipe_be_ok(entry.req.be)
                    : (entry.req.op == OP_FENCE);
        for (int i = 0; i < found; i++) begin
          if ((pending[rsp.thread][i].req.op != OP_FENCE)
              && (pending[rsp.thread][i].req.addr[PaddrW-1:OffsetW] == entry.req.addr[PaddrW-1:OffsetW])
              && (entry.req.op != OP_FENCE)) begin
            check($sformatf("thread %0d tag %0d responds before an older request to its line",
                            rsp.thread, rsp.tag), 1'b0);
          end
        end
        if (entry.req.op == OP_FENCE) begin
          check($sformatf("fence of thread %0d responds with %0d older requests open",
                          rsp.thread, found), found == 0);
        end
        if (!well_formed) begin
          check($sformatf("malformed request tag %0d gets ERROR", rsp.tag), rsp.status == RSP_ERROR);
        end else if (entry.req.op == OP_LOAD) begin
          logic [63:0] mask;
          for (int b = 0; b < 8; b++) mask[b*8+:8] = {8{entry.req.be[b]}};
          check($sformatf("load thread %0d addr %h got %h expected %h", rsp.thread, entry.req.addr,
                          rsp.data & mask, entry.expect_data & mask),
                ((rsp.data & mask) == (entry.expect_data & mask)) && (rsp.status == RSP_OKAY));
        end else begin
          check($sformatf("thread %0d tag %0d status %0d", rsp.thread, rsp.tag, rsp.status),
                rsp.status == RSP_OKAY);
        end
        tag_busy[rsp.thread][rsp.tag] = 1'b0;
        pending[rsp.thread].delete(found);
      end
    end
  end

  // Flip one stored bit of a data array row, as a soft error would
  localparam int unsigned RowColumns = (RowW + 63) / 64;

  event flip_event;
  int   flip_bank;
  int   flip_way;
  int   flip_set;
  int   flip_bit;

  for (genvar b = 0; b < Banks; b++) begin : gen_flip_bank
    for (genvar w = 0; w < Ways; w++) begin : gen_flip_way
      for (genvar c = 0; c < RowColumns; c++) begin : gen_flip_column
        always @(flip_event) begin
          if ((flip_bank == b) && (flip_way == w) && (flip_bit / 64 == c)) begin
            u_data_array.gen_bank[b].gen_way[w].u_ram.gen_macros.gen_stack[0].gen_column[c]
                .gen_128x64.u_macro.mem[flip_set][flip_bit%64] ^= 1'b1;
          end
        end
      end
    end
  end

  task automatic flip_row_bit(input int bank, input int way, input int set, input int bit_idx);
    flip_bank = bank;
    flip_way  = way;
    flip_set  = set;
    flip_bit  = bit_idx;
    ->flip_event;
    #0;
  endtask

  // Flip single bits at random in the sets of the line pool under traffic, never twice in one
  // codeword, so every error stays correctable
  int flip_every = 0;
  int flips = 0;
  bit flipped[int];

  always @(negedge clk) begin
    if (rst_n && (flip_every > 0) && ((stim_word(StreamBench) % flip_every) == 0)) begin
      int bank;
      int way;
      int set;
      int word;
      int key;
      bank = stim_word(StreamBench) % Banks;
      way  = stim_word(StreamBench) % Ways;
      set  = 8 + 40 * int'(stim_word(StreamBench) % 3);
      word = stim_word(StreamBench) % WordsPerRow;
      key  = ((bank * Ways + way) * Sets + set) * WordsPerRow + word;
      if (!flipped.exists(key)) begin
        flipped[key] = 1'b1;
        flips++;
        flip_row_bit(bank, way, set, word * CodeW + int'(stim_word(StreamBench) % CodeW));
      end
    end
  end

  // Count error events by kind
  int ecc_corrected_events = 0;
  int ecc_uncorrectable_events = 0;

  always @(posedge clk) begin
    if (rst_n && tp_regs_err.valid) begin
      if (tp_regs_err.kind == ERR_ECC_CORR) ecc_corrected_events++;
      if (tp_regs_err.kind == ERR_ECC_UNCORR) ecc_uncorrectable_events++;
    end
  end

  // Pick an aligned group of byte enables
  function automatic logic [7:0] random_be();
    int size;
    size = 1 << (stim_word(StreamTest) % 4);
    return 8'((1 << size) - 1) << (size * (stim_word(StreamTest) % (8 / size)));
  endfunction

  // Build a random request for a thread, on a word only that thread writes
  function automatic core_req_t random_req(input int thread, input int tag, input int mix);
    core_req_t r;
    int        pick;
    int        line_idx;
    int        word;
    r        = '0;
    r.thread = ThreadW'(thread);
    r.tag    = ReqTagW'(tag);
    pick     = stim_word(StreamTest) % 100;
    line_idx = (mix == 1) ? (stim_word(StreamTest) % 2) : (stim_word(StreamTest) % LinePool);
    word     = thread + 4 * int'(stim_word(StreamTest) % 2);
    r.addr   = {pool[line_idx], OffsetW'(8 * word)};
    r.be     = random_be();
    r.data   = stim_dword(StreamTest);
    if (pick < 45) begin
      r.op = OP_LOAD;
      r.aq = (stim_word(StreamTest) % 50) == 0;
    end else if (pick < 88) begin
      r.op = OP_STORE;
      r.rl = (stim_word(StreamTest) % 50) == 0;
    end else if (pick < 92) begin
      r.op = OP_FENCE;
    end else if (pick < 96) begin
      r.op = OP_LOAD;
      r.be = 8'h06;
    end else if (pick < 98) begin
      // An AMO with an unknown function is malformed; this bench has no atomics unit
      r.op     = OP_AMO;
      r.amo_fn = amo_fn_e'(4'd12);
    end else begin
      r.op = core_op_e'(4'd12);
    end
    return r;
  endfunction

  // Offer requests from random threads with free tags
  task automatic drive(input int count, input int mix);
    int sent;
    sent = 0;
    while (sent < count) begin
      int thread;
      int tag;
      thread = stim_word(StreamTest) % ThreadsPerCore;
      tag    = -1;
      for (int g = 0; g < 8; g++) begin
        if (!tag_busy[thread][g] && (tag < 0)) tag = g;
      end
      // Drive off the edge with blocking writes, as issue does
      if ((tag >= 0) && ((stim_word(StreamTest) % 4) != 0)) begin
        #1;
        req_valid = 1'b1;
        req       = random_req(thread, tag, mix);
        @(posedge clk);
        #1;
        if (accept_seen) begin
          tag_busy[thread][tag] = 1'b1;
          sent++;
        end
        req_valid = 1'b0;
      end else begin
        @(posedge clk);
        #1;
      end
    end
    req_valid = 1'b0;
  endtask

  // Wait for every open request to respond
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      int open;
      open = 0;
      for (int t = 0; t < ThreadsPerCore; t++) open += pending[t].size();
      if (open == 0) break;
      @(posedge clk);
      waited++;
    end
    for (int t = 0; t < ThreadsPerCore; t++) begin
      check($sformatf("thread %0d has %0d requests without a response", t, pending[t].size()),
            pending[t].size() == 0);
      foreach (pending[t][i]) begin
        $display("  open: thread %0d tag %0d op %0d addr %h accepted %0d", t, pending[t][i].req.tag,
                 pending[t][i].req.op, pending[t][i].req.addr, pending[t][i].accepted);
      end
    end
  endtask

  // Drop the reference after a reset: the cache loses what it held, memory keeps the rest
  task automatic forget_after_reset();
    model.delete();
    for (int t = 0; t < ThreadsPerCore; t++) begin
      pending[t].delete();
      tag_busy[t] = '0;
    end
  endtask

  `include "tb_pipe_tests.svh"

  initial begin
    string test;
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("shared_pct=%d", shared_pct));
    void'($value$plusargs("snoop_pct=%d", snoop_pct));
    void'($value$plusargs("requests=%d", requests));
    void'($value$plusargs("err_busy_pct=%d", err_busy_pct));
    void'($value$plusargs("flip_every=%d", flip_every));
    if (!$value$plusargs("test=%s", test)) test = "random";
    req_valid = 1'b0;
    req       = '0;
    for (int t = 0; t < ThreadsPerCore; t++) tag_busy[t] = '0;
    $display("tb_pipe: test %s, latency %0d, shared %0d%%, snoop %0d%%", test, latency, shared_pct,
             snoop_pct);
    run_test(test);
    $display("tb_pipe: %0d snoop commits changed a line state", snoop_commits);
    if (((test == "random") || (test == "hot") || (test == "reset")) && (snoop_pct > 0)) begin
      check("snoops committed state changes inside their window", snoop_commits > 0);
    end
    if (flip_every > 0) begin
      $display("tb_pipe: %0d bits flipped, %0d corrected errors logged", flips, ecc_corrected_events);
      check("no uncorrectable error after single flips", ecc_uncorrectable_events == 0);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pipe: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "tb_pipe: global timeout");
  end

endmodule
