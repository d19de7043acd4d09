// Tests of tb_pipe

  // Present one request until its thread is ready
  task automatic issue(input core_op_e op, input int thread, input int tag, input logic [PaddrW-1:0] addr,
                       input logic [7:0] be, input logic [63:0] data);
    req_valid  <= 1'b1;
    req        <= '0;
    req.op     <= op;
    req.thread <= ThreadW'(thread);
    req.tag    <= ReqTagW'(tag);
    req.addr   <= addr;
    req.be     <= be;
    req.data   <= data;
    @(posedge clk);
    #1;
    while (!accept_seen) begin
      @(posedge clk);
      #1;
    end
    tag_busy[thread][tag] = 1'b1;
    req_valid <= 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check("ready stays low in reset", ready == '0);
    end
    forget_after_reset();
    rst_n <= 1'b1;
  endtask

  // Read every word of the pool back through its owning thread
  task automatic read_back();
    $display("[%0d] read back", cycle);
    for (int i = 0; i < LinePool; i++) begin
      for (int w = 0; w < 8; w++) begin
        issue(OP_LOAD, w % 4, 7, {pool[i], OffsetW'(8 * w)}, 8'hff, '0);
        drain(400);
      end
    end
  endtask

  // Count store-buffer entries of a thread
  function automatic int sb_count(input int thread);
    int count;
    count = 0;
    for (int i = 0; i < SbEntries; i++) begin
      if (u_store_buffer.entry_q[i].valid && (u_store_buffer.entry_q[i].thread == ThreadW'(thread))) count++;
    end
    return count;
  endfunction

  task automatic test_directed();
    logic [PaddrW-1:0] addr;
    $display("[%0d] directed: reset and first access", cycle);
    repeat (3) @(posedge clk);
    #1;
    check("ready low before reset ends", ready == '0);
    req_valid  <= 1'b1;
    req        <= '0;
    req.op     <= OP_LOAD;
    req.tag    <= 3'd0;
    req.addr   <= {pool[0], OffsetW'(0)};
    req.be     <= 8'hff;
    tag_busy[0][0] = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    check("ready high from the first edge after reset", ready == '1);
    @(posedge clk);
    #1;
    req_valid <= 1'b0;
    drain(200);

    $display("[%0d] directed: coalescing and forwarding", cycle);
    latency = 60;
    addr = {pool[5], OffsetW'(16)};
    issue(OP_STORE, 2, 1, addr, 8'h01, 64'h11);
    issue(OP_STORE, 2, 2, addr, 8'h02, 64'h2200);
    repeat (2) @(posedge clk);
    check($sformatf("two stores to one word share an entry (%0d)", sb_count(2)), sb_count(2) == 1);
    issue(OP_LOAD, 2, 3, addr, 8'hff, '0);
    drain(400);

    $display("[%0d] directed: forwarding only from older stores", cycle);
    addr = {pool[7], OffsetW'(8)};
    issue(OP_LOAD, 1, 0, addr, 8'hff, '0);
    issue(OP_STORE, 1, 1, addr, 8'hff, 64'h0123_4567_89ab_cdef);
    issue(OP_LOAD, 1, 2, addr, 8'hff, '0);
    issue(OP_STORE, 1, 3, addr, 8'h0f, 64'h5555_5555);
    issue(OP_LOAD, 1, 4, addr, 8'hff, '0);
    drain(600);

    $display("[%0d] directed: allocation keeps an entry for every thread", cycle);
    latency = 300;
    for (int i = 0; i < 8; i++) begin
      fork
        issue(OP_STORE, 0, i, {pool[8 + i], OffsetW'(0)}, 8'hff, 64'(i));
      join_any
      disable fork;
      req_valid <= 1'b0;
      @(posedge clk);
      #1;
      check($sformatf("thread 0 holds %0d entries with three threads empty", sb_count(0)), sb_count(0) <= 5);
      check("other threads stay ready", ready[3:1] == '1);
    end
    issue(OP_STORE, 3, 0, {pool[20], OffsetW'(24)}, 8'hff, 64'h33);
    check("thread 3 gets an entry", sb_count(3) == 1);
    latency = 12;
    for (int i = 0; i < 8; i++) tag_busy[0][i] = 1'b0;
    drain(5000);
    for (int t = 0; t < ThreadsPerCore; t++) tag_busy[t] = '0;
    // Requests that never got in leave no record, so drop the busy tags of thread 0
    read_back();
  endtask

  // A correctable error is answered corrected, logged once and written back
  task automatic test_scrub();
    logic [LineAddrW-1:0] line;
    logic [PaddrW-1:0]    addr;
    int                   events;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    snoop_pct  = 0;
    shared_pct = 0;
    line = {LineAddrW'(7) << IndexW} | LineAddrW'(100);
    for (int word = 0; word < 8; word += 5) begin
      addr = {line, OffsetW'(8 * word)};
      $display("[%0d] scrub: word %0d, the line in way 0 of a set of its own", cycle, word);
      issue(OP_LOAD, 1, 0, addr, 8'hff, '0);
      drain(400);
      repeat (40) @(posedge clk);

      $display("[%0d] scrub: flip one bit of the word's codeword and load it", cycle);
      events = ecc_corrected_events;
      flip_row_bit(word / 4, 0, 100, (word % 4) * CodeW + 5 + word);
      issue(OP_LOAD, 1, 1, addr, 8'hff, '0);
      drain(400);
      repeat (4) @(posedge clk);
      check($sformatf("one corrected error logged (%0d)", ecc_corrected_events - events),
            ecc_corrected_events == events + 1);

      $display("[%0d] scrub: load again, the row was written back", cycle);
      issue(OP_LOAD, 2, 0, addr, 8'hff, '0);
      drain(400);
      repeat (4) @(posedge clk);
      check($sformatf("no error after the write-back (%0d)", ecc_corrected_events - events),
            ecc_corrected_events == events + 1);

      $display("[%0d] scrub: an error in another word of the row survives a store", cycle);
      flip_row_bit(word / 4, 0, 100, ((word + 1) % 4) * CodeW + 9);
      issue(OP_STORE, 1, 2, addr, 8'h0f, 64'h1234_5678);
      drain(400);
      repeat (20) @(posedge clk);
      issue(OP_LOAD, 1, 3, {line, OffsetW'(8 * (word + 1))}, 8'hff, '0);
      issue(OP_LOAD, 1, 4, addr, 8'hff, '0);
      drain(400);
      repeat (4) @(posedge clk);
      check($sformatf("the other word is corrected once (%0d)", ecc_corrected_events - events),
            ecc_corrected_events == events + 2);
    end
    check("no uncorrectable error", ecc_uncorrectable_events == 0);
  endtask

  task automatic run_test(input string test);
    case (test)
      "directed": test_directed();
      "scrub": test_scrub();
      "random", "hot": begin
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        $display("[%0d] %s traffic, %0d requests", cycle, test, requests);
        drive(requests, (test == "hot") ? 1 : 0);
        drain(20000);
        read_back();
      end
      "reset": begin
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        for (int round = 0; round < 3; round++) begin
          $display("[%0d] reset round %0d: traffic", cycle, round);
          drive(requests / 3, round % 2);
          $display("[%0d] reset round %0d: reset under traffic", cycle, round);
          do_reset(4);
          @(posedge clk);
        end
        $display("[%0d] reset: traffic after the last reset", cycle);
        drive(requests / 3, 0);
        drain(20000);
        read_back();
      end
      default: begin
        $error("unknown test %s", test);
        failed++;
      end
    endcase
  endtask
