// Atomics unit tests

localparam logic [63:0] Corner[12] = '{
  64'h0000_0000_0000_0000, 64'h0000_0000_0000_0001, 64'hffff_ffff_ffff_ffff,
  64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000, 64'h0000_0000_7fff_ffff,
  64'h0000_0000_8000_0000, 64'h0000_0000_ffff_ffff, 64'h7fff_ffff_8000_0000,
  64'h8000_0000_7fff_ffff, 64'hffff_ffff_0000_0000, 64'h1234_5678_9abc_def0
};

localparam logic [7:0] WidthBe[3] = '{8'h0f, 8'hf0, 8'hff};

// Word address of a line and word, spread over sets and banks
function automatic logic [WordAddrW-1:0] word_at(input int unsigned line, input int unsigned word);
  return {LineAddrW'(line), WordSelW'(word)};
endfunction

// Every function at both widths on the corner operands, one per cycle
task automatic test_alu_corners();
  int unsigned count;
  int unsigned line;
  $display("tb_amo: alu corners");
  count = 0;
  line  = 16;
  for (int f = 0; f <= 8; f++) begin
    for (int w = 0; w < 3; w++) begin
      for (int m = 0; m < 12; m++) begin
        for (int o = 0; o < 12; o++) begin
          logic [1:0] thread;
          logic [2:0] tag;
          step();
          thread = 2'(stim_word(StreamTest));
          tag = 3'(stim_word(StreamTest));
          present(AU_AMO, amo_fn_e'(f), thread, tag, word_at(line, stim_range(StreamTest, 0, 7)),
                  WidthBe[w], Corner[o], Corner[m]);
          line = (line + 1) % 512 + 16;
          count++;
        end
      end
    end
  end
  step(3);
  $display("tb_amo: alu corners, %0d operations", count);
endtask

// Fixed results worked out by hand, independent of the reference function
task automatic test_alu_fixed();
  $display("tb_amo: alu fixed results");
  step();
  // Signed word minimum across the sign boundary, upper half untouched
  present(AU_AMO, AMO_MIN, 0, 1, word_at(40, 0), 8'h0f, 64'h5555_5555_7fff_ffff,
          64'hdead_beef_8000_0000);
  check(expected[$].new_word == 64'hdead_beef_8000_0000, "amomin.w boundary");
  step();
  // Word add wraps without carrying into the other half
  present(AU_AMO, AMO_ADD, 1, 2, word_at(41, 1), 8'h0f, 64'h0000_0000_0000_0001,
          64'h1111_1111_ffff_ffff);
  check(expected[$].new_word == 64'h1111_1111_0000_0000, "amoadd.w wrap");
  step();
  // Upper word maximum, unsigned and signed
  present(AU_AMO, AMO_MAXU, 2, 3, word_at(42, 2), 8'hf0, 64'h8000_0000_0000_0000,
          64'h7fff_ffff_2222_2222);
  check(expected[$].new_word == 64'h8000_0000_2222_2222, "amomaxu.w upper");
  step();
  present(AU_AMO, AMO_MAX, 3, 4, word_at(43, 3), 8'hf0, 64'h8000_0000_0000_0000,
          64'h7fff_ffff_2222_2222);
  check(expected[$].new_word == 64'h7fff_ffff_2222_2222, "amomax.w upper");
  step();
  // Doubleword signed minimum and unsigned minimum disagree on a negative operand
  present(AU_AMO, AMO_MIN, 0, 5, word_at(44, 4), 8'hff, 64'hffff_ffff_ffff_fffe,
          64'h0000_0000_0000_0003);
  check(expected[$].new_word == 64'hffff_ffff_ffff_fffe, "amomin.d negative");
  step();
  present(AU_AMO, AMO_MINU, 0, 6, word_at(45, 5), 8'hff, 64'hffff_ffff_ffff_fffe,
          64'h0000_0000_0000_0003);
  step(4);
  check(last_rsp_data == 64'h0000_0000_0000_0003, "amominu.d returns the old word");
endtask

// Random functions, widths and operands, back to back with rows kept apart as rule 5 does
task automatic test_alu_random(input int unsigned count);
  logic [WordAddrW-1:0] recent[2];
  $display("tb_amo: alu random, %0d operations", count);
  recent[0] = '1;
  recent[1] = '1;
  for (int unsigned i = 0; i < count; i++) begin
    logic [WordAddrW-1:0] word;
    logic [63:0] memory;
    logic [63:0] operand;
    int unsigned line;
    amo_fn_e fn;
    logic [1:0] thread;
    logic [2:0] tag;
    int unsigned width;
    line    = stim_range(StreamTest, 16, 23);
    word    = word_at(line, stim_range(StreamTest, 0, 7));
    memory  = stim_dword(StreamTest);
    operand = stim_dword(StreamTest);
    if (stim_range(StreamTest, 0, 3) == 0) memory = Corner[stim_range(StreamTest, 0, 11)];
    if (stim_range(StreamTest, 0, 3) == 0) operand = Corner[stim_range(StreamTest, 0, 11)];
    step();
    if ((word[WordAddrW-1:2] == recent[0][WordAddrW-1:2])
        || (word[WordAddrW-1:2] == recent[1][WordAddrW-1:2])) begin
      recent[1] = recent[0];
      recent[0] = '1;
      continue;
    end
    fn = amo_fn_e'(stim_range(StreamTest, 0, 8));
    thread = 2'(stim_word(StreamTest));
    tag = 3'(stim_word(StreamTest));
    width = stim_range(StreamTest, 0, 2);
    present(AU_AMO, fn, thread, tag, word, WidthBe[width], operand, memory,
            stim_range(StreamTest, 0, 15) == 0);
    recent[1] = recent[0];
    recent[0] = word;
  end
  step(3);
endtask

// LR, then SC, with the reservation ended by each event in turn
task automatic lr(input logic [1:0] thread, input int unsigned line);
  step();
  present(AU_LR, AMO_SWAP, thread, 3'd1, word_at(line, 0), 8'hff, 64'd0, 64'h0123);
  step(3);
endtask

task automatic sc(input logic [1:0] thread, input int unsigned line, input bit ok,
                  input string what);
  step();
  present(AU_SC, AMO_SWAP, thread, 3'd2, word_at(line, 1), 8'h0f, 64'h77, 64'h99, 1'b0, 1'b0,
          1'b0, ok);
  step(3);
  check(last_rsp_data == (ok ? 64'd0 : 64'd1), $sformatf("%s: SC answered %0d", what,
                                                         last_rsp_data));
endtask

task automatic lookup(input logic [1:0] thread, input int unsigned line, input bit resv,
                      input string what);
  tp_lookup.thread = thread;
  tp_lookup.line   = LineAddrW'(line);
  #1;
  check(lookup_rsp.resv == resv, $sformatf("%s: lookup resv %0d", what, lookup_rsp.resv));
endtask

task automatic test_reservations();
  $display("tb_amo: reservations");
  cfg.lrsc_window = 16'd0;
  sc(0, 100, 0, "SC without LR");
  lr(0, 100);
  lookup(0, 100, 1, "after LR");
  lookup(1, 100, 0, "other thread");
  sc(0, 101, 0, "SC to another line");
  sc(0, 100, 0, "SC after an SC to another line");
  lr(0, 100);
  sc(0, 100, 1, "SC after LR");
  sc(0, 100, 0, "second SC");

  lr(1, 100);
  step();
  tp_write = '{valid: 1'b1, thread: 2'd1, wrote: 1'b1, line: LineAddrW'(100)};
  sc(1, 100, 1, "SC after own store");

  lr(1, 100);
  step();
  tp_write = '{valid: 1'b1, thread: 2'd2, wrote: 1'b1, line: LineAddrW'(100)};
  sc(1, 100, 0, "SC after another thread's store");

  lr(1, 100);
  step();
  mf_write = '{valid: 1'b1, thread: 2'd3, wrote: 1'b1, line: LineAddrW'(100)};
  sc(1, 100, 0, "SC after another thread's store in an MSHR");

  lr(1, 100);
  step();
  mf_write = '{valid: 1'b1, thread: 2'd3, wrote: 1'b0, line: LineAddrW'(100)};
  sc(1, 100, 1, "SC after another thread's CBO that wrote nothing");

  lr(2, 100);
  step();
  present(AU_AMO, AMO_ADD, 3, 3'd5, word_at(100, 6), 8'hff, 64'd1, 64'd1);
  step(3);
  sc(2, 100, 0, "SC after another thread's AMO");

  lr(2, 100);
  lr(3, 100);
  sc(3, 100, 1, "first SC of two reservations");
  sc(2, 100, 0, "SC after another thread's SC");

  lr(2, 100);
  step();
  tp_evict = '{valid: 1'b1, line: LineAddrW'(100)};
  sc(2, 100, 0, "SC after eviction");

  lr(2, 100);
  step();
  sp_inval = '{valid: 1'b1, line: LineAddrW'(100)};
  sc(2, 100, 0, "SC after a snoop invalidation");

  lr(2, 100);
  step();
  sp_inval = '{valid: 1'b1, line: LineAddrW'(101)};
  tp_evict = '{valid: 1'b1, line: LineAddrW'(102)};
  sc(2, 100, 1, "SC after events on other lines");

  // A store of another thread while the LR is in A1 ends the reservation it is about to set
  step();
  present(AU_LR, AMO_SWAP, 0, 3'd1, word_at(100, 0), 8'hff, 64'd0, 64'h5);
  step();
  tp_write = '{valid: 1'b1, thread: 2'd1, wrote: 1'b1, line: LineAddrW'(100)};
  step(3);
  sc(0, 100, 0, "SC after a store during the LR");

  // An SC whose Upgrade lost the line fails although the reservation is held
  lr(0, 100);
  step();
  present(AU_SC, AMO_SWAP, 0, 3'd2, word_at(100, 1), 8'h0f, 64'h77, 64'h99, 1'b0, 1'b1, 1'b1);
  step(3);
  check(last_rsp_data == 64'd1, "MSHR SC with a lost Upgrade");
  cfg.lrsc_window = 16'd128;
endtask

// Window length, closing rules and the lookup other threads see
task automatic open_window(input logic [1:0] thread, input int unsigned line,
                           output int unsigned opened);
  step();
  cp_req = '{valid: 1'b1, thread: thread, tag: 3'd1, op: OP_LR};
  step();
  present(AU_LR, AMO_SWAP, thread, 3'd1, word_at(line, 0), 8'hff, 64'd0, 64'h42);
  step();
  check(protected_by(LineAddrW'(line)) == thread, "window protects from A1");
  step();
  check(protected_by(LineAddrW'(line)) == thread, "window protects in A2");
  opened = cycle;
endtask

task automatic test_windows();
  int unsigned opened;
  int unsigned length;
  $display("tb_amo: windows");
  cfg.lrsc_window = 16'd20;

  // Timeout after exactly the configured cycles
  open_window(0, 200, opened);
  length = 0;
  step();
  while (protected_by(LineAddrW'(200)) == 0 && length < 100) begin
    length++;
    step();
  end
  check(length == 20, $sformatf("window lasted %0d cycles, expected 20", length));
  lookup(0, 200, 1, "reservation outlives the window");
  sc(0, 200, 1, "SC after timeout with the reservation");

  // Closed by the thread's next other request, not by its SC request or a fence
  open_window(1, 201, opened);
  step();
  cp_req = '{valid: 1'b1, thread: 2'd1, tag: 3'd0, op: OP_SC};
  step();
  cp_req = '{valid: 1'b1, thread: 2'd1, tag: 3'd0, op: OP_FENCE};
  step();
  cp_req = '{valid: 1'b1, thread: 2'd2, tag: 3'd0, op: OP_LOAD};
  step();
  check(protected_by(LineAddrW'(201)) == 1, "SC request, fence and other threads keep it");
  cp_req = '{valid: 1'b1, thread: 2'd1, tag: 3'd0, op: OP_LOAD};
  step();
  check(protected_by(LineAddrW'(201)) == -1, "next load closes it");

  // Closed by its SC, which lands inside
  open_window(2, 202, opened);
  step(3);
  tp_lookup = '{thread: 2'd3, line: LineAddrW'(202)};
  #1;
  check(lookup_rsp.other_window, "other thread sees the window");
  tp_lookup = '{thread: 2'd2, line: LineAddrW'(202)};
  #1;
  check(!lookup_rsp.other_window, "own thread does not");
  sc(2, 202, 1, "SC inside the window");
  check(protected_by(LineAddrW'(202)) == -1, "SC closes it");

  // An SC on its way holds the window past its timeout
  open_window(3, 203, opened);
  step();
  tp_sc_pending[3] = 1'b1;
  for (int i = 0; i < 30; i++) begin
    step();
    tp_sc_pending[3] = 1'b1;
  end
  check(protected_by(LineAddrW'(203)) == 3, "pending SC freezes the timeout");
  sc(3, 203, 1, "frozen window SC");

  // A second LR of another thread on a windowed line sets only a reservation
  open_window(0, 204, opened);
  lr(1, 204);
  check(protected_by(LineAddrW'(204)) == 0, "second thread opens no window");
  lookup(1, 204, 1, "second thread holds a reservation");
  sc(0, 204, 1, "window SC");
  lookup(1, 204, 0, "window SC ends the other reservation");

  // A window of length zero never opens
  cfg.lrsc_window = 16'd0;
  lr(0, 205);
  check(protected_by(LineAddrW'(205)) == -1, "no window with length zero");
  sc(0, 205, 1, "SC without a window");
  cfg.lrsc_window = 16'd20;

  // A snoop invalidation ends the reservation and the window with it
  open_window(1, 206, opened);
  step();
  sp_inval = '{valid: 1'b1, line: LineAddrW'(206)};
  step();
  check(protected_by(LineAddrW'(206)) == -1, "invalidation closes the window");
  step(25);
endtask

// Hazard rule 3 in A1 and A2: writes replay, the SC inside its window does not
task automatic test_rule3();
  int unsigned opened;
  $display("tb_amo: rule 3 in the atomic stages");
  for (int stage = 0; stage < 2; stage++) begin
    step();
    tp_claim = 1'b1;
    tp_op = '0;
    tp_op.valid = 1'b1;
    tp_op.kind = AU_AMO;
    tp_op.amo_fn = AMO_ADD;
    tp_op.thread = 2'd1;
    tp_op.qidx = 2'd3;
    tp_op.word = word_at(300, 2);
    tp_op.be = 8'hff;
    step(stage + 1);
    sp_window[2] = '{valid: 1'b1, line: LineAddrW'(300)};
    #1;
    check(replay[stage].valid && replay[stage].thread == 1 && replay[stage].idx == 3,
          $sformatf("AMO replayed from stage %0d", stage + 1));
    step(3);
  end

  open_window(0, 301, opened);
  step();
  present(AU_SC, AMO_SWAP, 0, 3'd2, word_at(301, 1), 8'hff, 64'h5, 64'h6, 1'b0, 1'b0, 1'b0, 1'b1);
  step();
  sp_window[0] = '{valid: 1'b1, line: LineAddrW'(301)};
  #1;
  check(!replay[0].valid, "SC inside its window is not replayed");
  step();
  sp_window[0] = '{valid: 1'b1, line: LineAddrW'(301)};
  step(3);
  check(last_rsp_data == 64'd0, "SC inside its window succeeds");
  cfg.lrsc_window = 16'd128;
endtask

// Atomic targets served from an MSHR line buffer, and the hand-off with the pipeline
task automatic test_mshr();
  $display("tb_amo: MSHR targets");
  step();
  present(AU_AMO, AMO_XOR, 2, 3'd4, word_at(400, 3), 8'hf0, 64'hffff_0000_0000_0000,
          64'h1234_5678_9abc_def0, 1'b0, 1'b1);
  step();
  tp_claim = 1'b1;
  #1;
  check(!mf_ready, "MSHR waits while the pipeline claims the stage");
  step();
  cp_req = '{valid: 1'b1, thread: 2'd3, tag: 3'd5, op: OP_LR};
  present(AU_LR, AMO_SWAP, 3, 3'd5, word_at(401, 0), 8'hff, 64'd0, 64'h77, 1'b0, 1'b1);
  step(3);
  lookup(3, 401, 1, "MSHR LR sets the reservation");
  step();
  present(AU_SC, AMO_SWAP, 3, 3'd6, word_at(401, 0), 8'hff, 64'h88, 64'h77, 1'b0, 1'b1, 1'b0,
          1'b1);
  step(4);
endtask

// Poisoned words answer POISON; an AMO does not write, an LR sets nothing
task automatic test_poison();
  $display("tb_amo: poison");
  step();
  present(AU_AMO, AMO_ADD, 0, 3'd1, word_at(500, 0), 8'hff, 64'd1, 64'd2, 1'b1);
  step();
  present(AU_LR, AMO_SWAP, 1, 3'd2, word_at(501, 0), 8'hff, 64'd0, 64'd2, 1'b1);
  step(3);
  lookup(1, 501, 0, "poisoned LR sets no reservation");
  lr(2, 502);
  step();
  present(AU_SC, AMO_SWAP, 2, 3'd3, word_at(502, 1), 8'h0f, 64'h5, 64'h6, 1'b1, 1'b0, 1'b0, 1'b1);
  step(3);
endtask

// Blocks: after a window kills a snoop or replays a write, no new window on the line
task automatic test_blocks();
  int unsigned opened;
  int unsigned length;
  $display("tb_amo: no new window after a kill or a replay");
  cfg.lrsc_window = 16'd30;
  open_window(0, 600, opened);
  step();
  sp_kill = '{valid: 1'b1, line: LineAddrW'(600)};
  step();
  check(block[0].valid && block[0].line == 600, "kill records a block");
  sc(0, 600, 1, "window SC");
  lr(1, 600);
  check(protected_by(LineAddrW'(600)) == -1, "blocked line opens no window");
  lr(0, 610);
  check(protected_by(LineAddrW'(610)) == -1, "blocked thread opens no window elsewhere");
  lr(2, 611);
  check(protected_by(LineAddrW'(611)) == 2, "other lines and threads still open");
  sc(2, 611, 1, "unblocked SC");
  step();
  sp_commit = '{valid: 1'b1, line: LineAddrW'(601)};
  step();
  check(block[0].valid, "commit on another line leaves the block");
  sp_commit = '{valid: 1'b1, line: LineAddrW'(600)};
  step();
  check(!block[0].valid, "commit of the killed request clears the block");
  open_window(1, 600, opened);
  check(protected_by(LineAddrW'(600)) == 1, "window opens again");

  step();
  tp_replay = '{valid: 1'b1, thread: 2'd3, wrote: 1'b0, line: LineAddrW'(600)};
  step();
  check(block[1].valid, "replayed write records a block");
  sc(1, 600, 1, "window SC after a replay");
  lr(2, 600);
  check(protected_by(LineAddrW'(600)) == -1, "blocked by the replayed write");
  step();
  tp_write = '{valid: 1'b1, thread: 2'd2, wrote: 1'b1, line: LineAddrW'(600)};
  step();
  check(block[1].valid, "another thread's write leaves the block");
  tp_write = '{valid: 1'b1, thread: 2'd3, wrote: 1'b1, line: LineAddrW'(600)};
  step();
  check(!block[1].valid, "the replayed write performing clears the block");
  step(40);

  // A kill in the cycle an LR of the window's thread enters keeps that LR from reopening it
  cfg.lrsc_window = 16'd20;
  open_window(2, 620, opened);
  step(5);
  present(AU_LR, AMO_SWAP, 2, 3'd3, word_at(620, 0), 8'hff, 64'd0, 64'h42);
  sp_kill = '{valid: 1'b1, line: LineAddrW'(620)};
  length = 4;
  while (protected_by(LineAddrW'(620)) == 2 && length < 100) begin
    step();
    length++;
  end
  check(length == 20, $sformatf("window after the same-cycle kill lasted %0d cycles", length));
  cfg.lrsc_window = 16'd128;
endtask

// Let another agent commit on each blocked line, so that earlier tests leave no block behind
task automatic clear_blocks();
  for (int u = 0; u < Threads; u++) begin
    step();
    if (block[u].valid) sp_commit = '{valid: 1'b1, line: block[u].line};
  end
  step(2);
  for (int u = 0; u < Threads; u++) check(!block[u].valid, $sformatf("block of thread %0d left", u));
endtask

// Present an LR whose reservation a later step takes away, and expect it to set none
task automatic lr_unset(input logic [1:0] thread, input int unsigned line,
                        input logic poison = 1'b0, input logic from_mshr = 1'b0);
  step();
  present(AU_LR, AMO_SWAP, thread, 3'd1, word_at(line, 0), 8'hff, 64'd0, 64'h0123, poison,
          from_mshr);
  expected[$].resv_ok = 1'b0;
endtask

// An LR that sets no reservation still ends the older reservation of its thread
task automatic test_lr_replace();
  int unsigned opened;
  int unsigned count;
  $display("tb_amo: LR without a reservation replaces the older one");
  clear_blocks();
  cfg.lrsc_window = 16'd0;
  count = lr_unset_over_older;

  // Clear the new line at entry, in A1 and in A2
  lr(0, 900);
  lr_unset(0, 901);
  tp_write = '{valid: 1'b1, thread: 2'd1, wrote: 1'b1, line: LineAddrW'(901)};
  step(3);
  lookup(0, 901, 0, "LR cleared at entry");
  sc(0, 900, 0, "SC to the older line after an LR cleared at entry");

  lr(0, 900);
  lr_unset(0, 901);
  step();
  mf_write = '{valid: 1'b1, thread: 2'd2, wrote: 1'b1, line: LineAddrW'(901)};
  step(3);
  sc(0, 900, 0, "SC to the older line after an LR cleared in A1");

  lr(0, 900);
  lr_unset(0, 901);
  step(2);
  tp_evict = '{valid: 1'b1, line: LineAddrW'(901)};
  step(2);
  sc(0, 900, 0, "SC to the older line after an LR evicted in A2");

  lr(1, 900);
  lr_unset(1, 901);
  sp_inval = '{valid: 1'b1, line: LineAddrW'(901)};
  step(3);
  sc(1, 900, 0, "SC to the older line after an LR invalidated at entry");
  sc(1, 901, 0, "SC to the LR's own line");

  // Read a poisoned word
  lr(2, 900);
  lr_unset(2, 901, 1'b1);
  step(3);
  sc(2, 900, 0, "SC to the older line after a poisoned LR");

  // Serve the LR from an MSHR while another thread's store merges
  lr(3, 900);
  lr_unset(3, 901, 1'b0, 1'b1);
  mf_write = '{valid: 1'b1, thread: 2'd0, wrote: 1'b1, line: LineAddrW'(901)};
  step(3);
  sc(3, 900, 0, "SC to the older line after an MSHR LR cleared at entry");

  // Answer the LR with a fill error in its MSHR, outside the atomic stages
  lr(0, 900);
  step();
  mshr_end(TGT_LR, 0, LineAddrW'(901), 1'b1);
  step(2);
  lookup(0, 900, 0, "fill error ends the older reservation");
  sc(0, 900, 0, "SC to the older line after an LR with a fill error");

  // Let a window on the older line close at the new LR
  cfg.lrsc_window = 16'd40;
  open_window(2, 902, opened);
  step();
  cp_req = '{valid: 1'b1, thread: 2'd2, tag: 3'd3, op: OP_LR};
  lr_unset(2, 903);
  tp_write = '{valid: 1'b1, thread: 2'd3, wrote: 1'b1, line: LineAddrW'(903)};
  step(3);
  check(protected_by(LineAddrW'(902)) == -1, "the new LR closes the older window");
  sc(2, 902, 0, "SC to the windowed line after an LR cleared at entry");

  // Close the window when a poisoned LR of its thread on the same line sets no reservation
  open_window(3, 905, opened);
  lr_unset(3, 905, 1'b1);
  step(3);
  check(protected_by(LineAddrW'(905)) == -1, "poisoned LR on the windowed line closes it");
  sc(3, 905, 0, "SC after a poisoned LR on the windowed line");

  // Keep the normal case: the new LR's reservation wins and the older one is gone
  lr(1, 900);
  lr(1, 904);
  lookup(1, 900, 0, "second LR ends the older reservation");
  sc(1, 904, 1, "SC to the line of the last LR");

  count = lr_unset_over_older - count;
  $display("tb_amo: %0d LRs set no reservation while an older one stood", count);
  check(count == 9, $sformatf("%0d LRs without a reservation over an older one, expected 9",
                              count));
  cfg.lrsc_window = 16'd128;
endtask

// A block ends at another agent's commit on its line and at the end of each replayed request
task automatic test_block_end();
  int unsigned opened;
  int unsigned count;
  $display("tb_amo: blocks end with their replayed requests");
  clear_blocks();
  cfg.lrsc_window = 16'd30;
  count = blocks_ended_by_mshr;

  // End a replay block at another agent's commit
  open_window(0, 950, opened);
  step();
  tp_replay = '{valid: 1'b1, thread: 2'd2, wrote: 1'b0, line: LineAddrW'(950)};
  step();
  check(block[0].valid, "replayed request records a block");
  sc(0, 950, 1, "window SC after the replay");
  step();
  sp_commit = '{valid: 1'b1, line: LineAddrW'(950)};
  step();
  check(!block[0].valid, "another agent's commit clears a replay block");
  open_window(0, 951, opened);
  sc(0, 951, 1, "window SC after the commit");

  // End it at a kill and a replay together
  open_window(1, 952, opened);
  step();
  sp_kill = '{valid: 1'b1, line: LineAddrW'(952)};
  tp_replay = '{valid: 1'b1, thread: 2'd0, wrote: 1'b0, line: LineAddrW'(952)};
  step();
  check(block[1].valid, "kill and replay record a block");
  sc(1, 952, 1, "window SC after the kill and replay");
  step();
  sp_commit = '{valid: 1'b1, line: LineAddrW'(952)};
  step();
  check(!block[1].valid, "another agent's commit clears both");

  // End it when the MSHR answers the replayed CBO, drops the replayed store with a fill error
  // or answers the replayed AMO with one. Another thread's end leaves the block.
  for (int kind = 0; kind < 3; kind++) begin
    target_kind_e target;
    string        what;
    target = (kind == 0) ? TGT_CBO : (kind == 1) ? TGT_STORE : TGT_AMO;
    what   = (kind == 0) ? "CBO answer" : (kind == 1) ? "dropped store" : "AMO fill error";
    open_window(2, 960 + kind, opened);
    step();
    tp_replay = '{valid: 1'b1, thread: 2'd3, wrote: 1'b0, line: LineAddrW'(960 + kind)};
    step();
    sc(2, 960 + kind, 1, "window SC after the replayed MSHR target");
    step(5);
    check(block[2].valid, "block stands until the replayed request ends");
    mshr_end(target, 1, LineAddrW'(960 + kind), kind != 0, MREQ_CLEAN);
    step();
    check(block[2].valid, $sformatf("%s of another thread leaves the block", what));
    mshr_end(target, 3, LineAddrW'(960 + kind), kind != 0, MREQ_CLEAN);
    step();
    check(!block[2].valid, $sformatf("%s clears the block", what));
    open_window(2, 970 + kind, opened);
    sc(2, 970 + kind, 1, "window SC after the block cleared");
  end

  // Check that a store merged in an MSHR still ends other threads' reservations
  lr(1, 975);
  step();
  mshr_end(TGT_STORE, 0, LineAddrW'(975), 1'b0);
  sc(1, 975, 0, "SC after another thread's store merged in an MSHR");

  // End it when the replayed AMO answers from A2
  open_window(3, 980, opened);
  step();
  tp_replay = '{valid: 1'b1, thread: 2'd1, wrote: 1'b0, line: LineAddrW'(980)};
  step();
  sc(3, 980, 1, "window SC before the AMO");
  step();
  present(AU_AMO, AMO_ADD, 1, 3'd4, word_at(980, 2), 8'hff, 64'd1, 64'd1);
  step(3);
  check(!block[3].valid, "AMO answer clears the block");

  count = blocks_ended_by_mshr - count;
  $display("tb_amo: %0d blocks cleared by an MSHR target ending without a write (CBO answer, dropped store, AMO fill error)", count);
  check(count == 3, $sformatf("%0d blocks cleared by an MSHR target end, expected 3", count));
  step(40);
  cfg.lrsc_window = 16'd128;
endtask

// Four threads spin on LR and SC while a remote request retries against their windows. The
// remote must get through within the window length, its retry gap and the atomic stages.
task automatic test_spin(input int unsigned window, input int unsigned retry_gap,
                         input int unsigned hold);
  int unsigned first_kill;
  int unsigned kills;
  int unsigned windows_seen;
  int unsigned next_try;
  int unsigned bound;
  int unsigned start;
  int unsigned last_present;
  int unsigned next_op[Threads];
  bit          lr_next[Threads];
  bit          done;
  logic [LineAddrW-1:0] line;
  $display("tb_amo: spin, window %0d, retry gap %0d, LR to SC up to %0d", window, retry_gap,
           hold);
  cfg.lrsc_window = 16'(window);
  line = LineAddrW'(700);
  bound = window + retry_gap + 8;
  first_kill = 0;
  kills = 0;
  windows_seen = 0;
  done = 0;
  start = cycle;
  last_present = 0;
  next_try = cycle + stim_range(StreamTest, 40, 80);
  for (int t = 0; t < Threads; t++) begin
    next_op[t] = cycle + 1 + t;
    lr_next[t] = 1'b1;
  end
  ref_resv_valid = '0;
  while (!done && cycle < start + 4000) begin
    int chosen;
    step();
    // The remote request is broadcast; a protected line kills it
    if (cycle >= next_try) begin
      if (protected_by(line) >= 0) begin
        sp_kill = '{valid: 1'b1, line: line};
        if (kills == 0) first_kill = cycle;
        kills++;
        next_try = cycle + retry_gap;
      end else if (kills == 0) begin
        next_try = cycle + 1;
      end else begin
        sp_commit = '{valid: 1'b1, line: line};
        sp_inval  = '{valid: 1'b1, line: line};
        done = 1;
        $display("tb_amo: remote commits at +%0d after %0d kills (bound %0d)",
                 cycle - first_kill, kills, bound);
        check(cycle - first_kill <= bound,
              $sformatf("remote waited %0d cycles, bound %0d", cycle - first_kill, bound));
      end
    end
    if (done) break;
    if (protected_by(line) >= 0) windows_seen++;
    // One thread's atomic reaches S2 this cycle, three cycles after the last as rule 5 allows
    chosen = -1;
    for (int t = 0; t < Threads; t++) begin
      if (chosen < 0 && next_op[t] <= cycle && cycle >= last_present + 3) chosen = t;
    end
    if (chosen >= 0) begin
      if (lr_next[chosen]) begin
        cp_req = '{valid: 1'b1, thread: 2'(chosen), tag: 3'd1, op: OP_LR};
        present(AU_LR, AMO_SWAP, 2'(chosen), 3'd1, {line, 3'd0}, 8'hff, 64'd0, 64'd9);
      end else begin
        present(AU_SC, AMO_SWAP, 2'(chosen), 3'd2, {line, 3'(chosen + 1)}, 8'hff, 64'd1,
                64'd9, 1'b0, 1'b0, 1'b0, ref_sc_ok(2'(chosen), line));
      end
      last_present = cycle;
      next_op[chosen] = cycle + (lr_next[chosen] ? stim_range(StreamTest, 3, hold) : stim_range(StreamTest, 3, 9));
      lr_next[chosen] = !lr_next[chosen];
    end
    for (int t = 0; t < Threads; t++) begin
      if (!lr_next[t] && next_op[t] <= cycle + 2) tp_sc_pending[t] = 1'b1;
    end
  end
  check(done, "remote request never got through");
  check(windows_seen > 0, "no window opened while spinning");
  step(12);
  expected.delete();
  cfg.lrsc_window = 16'd128;
endtask

// Reset with atomics in A1 and A2, a window open and a block held
task automatic test_reset();
  int unsigned opened;
  $display("tb_amo: reset in mid-operation");
  cfg.lrsc_window = 16'd50;
  open_window(0, 800, opened);
  step();
  sp_kill = '{valid: 1'b1, line: LineAddrW'(800)};
  step();
  tp_claim = 1'b1;
  tp_op = '0;
  tp_op.valid = 1'b1;
  tp_op.kind = AU_AMO;
  tp_op.word = word_at(801, 0);
  tp_op.be = 8'hff;
  step();
  tp_claim = 1'b1;
  tp_op.word = word_at(802, 0);
  #2;
  rst_n = 1'b0;
  #1;
  check(!rsp.valid && !da_wr.valid && !pend_wr[0].valid && !pend_wr[1].valid,
        "no response, write or pending row in reset");
  check(protected_by(LineAddrW'(800)) == -1 && !block[0].valid, "window and block cleared");
  expected.delete();
  ref_resv_valid = '0;
  repeat (2) @(negedge clk);
  idle_inputs();
  rst_n = 1'b1;
  tp_lookup = '{thread: 2'd0, line: LineAddrW'(800)};
  #1;
  check(!lookup_rsp.resv, "reservation cleared");
  // First cycle after reset
  present(AU_AMO, AMO_MAXU, 1, 3'd7, word_at(803, 4), 8'hff, 64'd5, 64'd3);
  step(4);
  open_window(2, 800, opened);
  check(protected_by(LineAddrW'(800)) == 2, "window opens after reset");
  sc(2, 800, 1, "SC after reset");
  cfg.lrsc_window = 16'd128;
endtask

task automatic run_tests(input string test);
  if (test == "all" || test == "alu") begin
    test_alu_fixed();
    test_alu_corners();
    test_alu_random(3000);
  end
  if (test == "all" || test == "resv") test_reservations();
  if (test == "all" || test == "window") test_windows();
  if (test == "all" || test == "rule3") test_rule3();
  if (test == "all" || test == "mshr") test_mshr();
  if (test == "all" || test == "poison") test_poison();
  if (test == "all" || test == "block") test_blocks();
  if (test == "all" || test == "lr_replace") test_lr_replace();
  if (test == "all" || test == "block_end") test_block_end();
  if (test == "all" || test == "spin") begin
    test_spin(32, 7, 9);
    test_spin(32, 7, 60);
    test_spin(128, 5, 200);
    test_spin(16, 23, 40);
  end
  if (test == "all" || test == "reset") test_reset();
endtask
