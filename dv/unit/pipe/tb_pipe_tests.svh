// Tests of tb_pipe

  // Present one request until its thread is ready. The port is written with blocking
  // assignments one step after the edge. Back-to-back calls used to leave a nonblocking
  // deassert and the next assert in one time step, which Verilator applied out of order.
  task automatic issue(input core_op_e op, input int thread, input int tag, input logic [PaddrW-1:0] addr,
                       input logic [7:0] be, input logic [63:0] data);
    #1;
    req_valid  = 1'b1;
    req        = '0;
    req.op     = op;
    req.thread = ThreadW'(thread);
    req.tag    = ReqTagW'(tag);
    req.addr   = addr;
    req.be     = be;
    req.data   = data;
    @(posedge clk);
    #1;
    while (!accept_seen) begin
      @(posedge clk);
      #1;
    end
    tag_busy[thread][tag] = 1'b1;
    req_valid = 1'b0;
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
    req_valid  = 1'b1;
    req        = '0;
    req.op     = OP_LOAD;
    req.tag    = 3'd0;
    req.addr   = {pool[0], OffsetW'(0)};
    req.be     = 8'hff;
    tag_busy[0][0] = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    check("ready high from the first edge after reset", ready == '1);
    @(posedge clk);
    #1;
    req_valid = 1'b0;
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

    // Wait for the stores of the last phase to leave the store buffer. An answered store can
    // still hold its entry, and a thread with entries of its own need not stay ready.
    for (int waited = 0; (waited < 2000) && (sb_count(1) + sb_count(2) + sb_count(3) != 0);
         waited++) begin
      @(posedge clk);
      #1;
    end
    check("threads 1 to 3 start with an empty store buffer",
          sb_count(1) + sb_count(2) + sb_count(3) == 0);
    latency = 300;
    for (int i = 0; i < 8; i++) begin
      fork
        issue(OP_STORE, 0, i, {pool[8 + i], OffsetW'(0)}, 8'hff, 64'(i));
      join_any
      disable fork;
      req_valid = 1'b0;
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

  // Issue a load and count the cycles from its acceptance to its response
  task automatic timed_load(input int thread, input int tag, input logic [PaddrW-1:0] addr,
                            output int latency);
    issue(OP_LOAD, thread, tag, addr, 8'hff, '0);
    req_valid = 1'b0;
    latency = 0;
    while (latency < 200) begin
      @(posedge clk);
      latency++;
      if (rsp_valid && (rsp.thread == ThreadW'(thread)) && (rsp.tag == ReqTagW'(tag))) break;
    end
    #1;
  endtask

  // Index of a busy MSHR model entry with an Upgrade for a line, or -1
  function automatic int upgrade_entry(input logic [LineAddrW-1:0] line);
    for (int i = 0; i < Mshrs; i++) begin
      if (u_mshr.busy[i] && (u_mshr.entry[i].line == line) &&
          (u_mshr.entry[i].req == MREQ_UPGRADE)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A load to a line waiting for its Upgrade hits in three cycles. A load to a dirty victim
  // being copied out misses and waits for the victim entry to be freed.
  task automatic test_transit();
    // Copy-out starvation bound, 8 cycles plus an S3 row write in flight, with the side read
    localparam int CopyOutBound = 8 + 3 + 2;
    // Writeback model: entry freed 7 cycles after both halves are read
    localparam int WbModelDone = 7;
    // Replay wakeup after the free, before the load re-enters S0
    localparam int MissWake = 4;
    logic [LineAddrW-1:0] line;
    logic [LineAddrW-1:0] victim;
    logic [LineAddrW-1:0] set_lines[5];
    int took;
    int miss_took;
    int entry;
    int release_cycle;
    int freed_cycle;
    int answer_cycle;
    int wb_hits;
    bit copy_seen_pending;
    // Keep the MSHR model's allocation ready steady, so the reference miss and the victim
    // load see the same latency and the bounds below are exact
    mshr_ready_stall = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    snoop_pct  = 0;
    shared_pct = 100;
    latency    = 12;

    $display("[%0d] transit: a plain miss and a plain load hit for reference", cycle);
    line = {LineAddrW'(9) << IndexW} | LineAddrW'(90);
    timed_load(0, 0, {line, OffsetW'(0)}, miss_took);
    $display("[%0d] transit: a miss took %0d cycles", cycle, miss_took);
    drain(400);
    repeat (20) @(posedge clk);
    #1;
    timed_load(1, 0, {line, OffsetW'(8)}, took);
    check($sformatf("a load hit on an S line took %0d cycles, not 3", took), took == 3);
    drain(400);

    $display("[%0d] transit: a load while the line waits for its Upgrade", cycle);
    latency = 80;
    issue(OP_STORE, 0, 1, {line, OffsetW'(16)}, 8'hff, 64'h0bad_cafe_1234_5678);
    req_valid = 1'b0;
    entry = -1;
    for (int wait_cycles = 0; (wait_cycles < 60) && (entry < 0); wait_cycles++) begin
      @(posedge clk);
      #1;
      entry = upgrade_entry(line);
    end
    check("the store allocated an Upgrade", entry >= 0);
    repeat (4) @(posedge clk);
    #1;
    timed_load(2, 0, {line, OffsetW'(24)}, took);
    check($sformatf("a load to a line waiting for its Upgrade took %0d cycles, not 3", took),
          took == 3);
    check("the Upgrade was still waiting when the load answered",
          (entry >= 0) && (upgrade_entry(line) == entry) && (u_mshr.age[entry] < 80));
    latency = 12;
    drain(2000);

    $display("[%0d] transit: a load while a dirty victim is copied out", cycle);
    for (int way = 0; way < 5; way++) begin
      set_lines[way] = {LineAddrW'(20 + way) << IndexW} | LineAddrW'(91);
    end
    for (int way = 0; way < 4; way++) begin
      issue(OP_STORE, way, 2, {set_lines[way], OffsetW'(8 * way)}, 8'hff, stim_dword(StreamTest));
      req_valid = 1'b0;
    end
    drain(2000);
    for (int t = 0; t < ThreadsPerCore; t++) issue(OP_FENCE, t, 3, '0, '0, '0);
    req_valid = 1'b0;
    drain(2000);
    repeat (40) @(posedge clk);
    #1;
    wb_copy_hold = 1'b1;
    issue(OP_LOAD, 3, 4, {set_lines[4], OffsetW'(0)}, 8'hff, '0);
    req_valid = 1'b0;
    for (int wait_cycles = 0; (wait_cycles < 60) && !u_wb.busy; wait_cycles++) begin
      @(posedge clk);
      #1;
    end
    check("the miss chose a dirty victim", u_wb.busy);
    victim = u_wb.victim.line;

    // Release the copy-out after six cycles, short of the starvation limit, and load the
    // victim meanwhile. The victim's tag was replaced at the miss allocation, so the load is a
    // miss to a line in the writeback buffer and waits until the entry is freed.
    release_cycle = -1;
    freed_cycle   = -1;
    wb_hits       = 0;
    fork
      begin
        repeat (6) @(posedge clk);
        #1;
        copy_seen_pending = (u_wb.got == '0);
        wb_copy_hold      = 1'b0;
        release_cycle     = cycle;
      end
      begin
        while (u_wb.busy) begin
          @(posedge clk);
          if (tp_h4_lookup_valid_s1 && wb_tp_lookup_hit_s1 && (tp_h4_lookup_line_s1 == victim)) begin
            wb_hits++;
          end
        end
        freed_cycle = cycle;
      end
    join_none
    @(posedge clk);
    #1;
    timed_load(1, 5, {victim, OffsetW'(40)}, took);
    answer_cycle = cycle;
    check("the victim load answered within 200 cycles", took < 200);
    $display("[%0d] transit: victim load answered after %0d cycles, copy-out released at %0d, entry freed at %0d, %0d lookups found the line in the writeback buffer",
             cycle, took, release_cycle, freed_cycle, wb_hits);
    check("the copy-out was still held when the victim was looked up", copy_seen_pending);
    check("the load found the victim line in the writeback buffer", wb_hits > 0);
    check($sformatf("a load to a victim being copied out answered at %0d, before its entry was freed at %0d",
                    answer_cycle, freed_cycle), (freed_cycle >= 0) && (answer_cycle > freed_cycle));
    check($sformatf("the victim entry was freed %0d cycles after its copy-out was released, over %0d",
                    freed_cycle - release_cycle, CopyOutBound + WbModelDone),
          (release_cycle >= 0) && (freed_cycle >= 0)
            && (freed_cycle - release_cycle <= CopyOutBound + WbModelDone));
    check($sformatf("the victim load answered %0d cycles after the entry was freed, over a miss of %0d",
                    answer_cycle - freed_cycle, miss_took + MissWake),
          (freed_cycle >= 0) && (answer_cycle - freed_cycle <= miss_took + MissWake));
    wb_copy_hold = 1'b0;
    drain(2000);
    read_back();
  endtask

  task automatic run_test(input string test);
    case (test)
      "transit": test_transit();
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
