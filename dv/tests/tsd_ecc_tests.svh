// ECC injection, error log and interrupt tests, included in the test runner

  localparam longint unsigned EccBase = PrivateBase + 64'h0200_0000;

  // Offset of one register of a source's error log
  function automatic logic [ApbAddrW-1:0] log_reg(int unsigned source, string name);
    return ApbAddrW'(header("TSD_LOG_BASE") + source * header("TSD_LOG_STRIDE") + header(name));
  endfunction

  function automatic int unsigned field(logic [ApbDataW-1:0] value, string name);
    return (value & header({name, "_MASK"})) >> header({name, "_SHIFT"});
  endfunction

  task automatic read_reg(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    logic slverr;
    u_apb.read_reg(addr, data, slverr);
    expect_true(!slverr, $sformatf("read of register 0x%03x ended with a slave error", addr));
  endtask

  // Clear one log and the summary
  task automatic clear_log(int unsigned source);
    write_expect(log_reg(source, "TSD_LOG_INFO"), header("TSD_LOG_INFO_VALID_MASK"));
    write_expect(log_reg(source, "TSD_LOG_COUNT"), '0);
    clear_error_log();
  endtask

  // Arm a flip of one or two codeword bits of a word in the next write of a target
  task automatic arm_flip(int unsigned target, int unsigned word, int unsigned bit0,
                          int unsigned bit1);
    logic [ApbDataW-1:0] value;
    value = ((target << header("TSD_INJ_CTRL_TARGET_SHIFT")) & header("TSD_INJ_CTRL_TARGET_MASK")) |
        ((word << header("TSD_INJ_CTRL_WORD_SHIFT")) & header("TSD_INJ_CTRL_WORD_MASK")) |
        ((bit0 << header("TSD_INJ_CTRL_BIT0_SHIFT")) & header("TSD_INJ_CTRL_BIT0_MASK")) |
        ((bit1 << header("TSD_INJ_CTRL_BIT1_SHIFT")) & header("TSD_INJ_CTRL_BIT1_MASK")) |
        header("TSD_INJ_CTRL_ARM_MASK");
    if (bit0 != bit1) value |= header("TSD_INJ_CTRL_DOUBLE_MASK");
    write_expect(RegInjStatus, header("TSD_INJ_STATUS_FIRED_MASK"));
    write_expect(RegInjCtrl, value);
  endtask

  // Wait for the flip to be written and check where it landed
  task automatic expect_fired(int unsigned target, int unsigned set);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] control;
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(RegInjStatus, status);
      polls++;
    end while (((status & header("TSD_INJ_STATUS_FIRED_MASK")) == 0) && (polls < 100));
    read_reg(RegInjCtrl, control);
    expect_true(((status & header("TSD_INJ_STATUS_FIRED_MASK")) != 0) &&
                    (field(status, "TSD_INJ_STATUS_TARGET") == target) &&
                    (field(status, "TSD_INJ_STATUS_SET") == set) &&
                    ((control & header("TSD_INJ_CTRL_ARM_MASK")) == 0), $sformatf(
                "INJ_STATUS 0x%08x and INJ_CTRL 0x%08x after an injection into target %0d set %0d",
                status, control, target, set));
  endtask

  // One error in a source's log, with the summary and the count
  task automatic expect_log(int unsigned source, int unsigned kind, int unsigned origin,
                            longint unsigned word, int unsigned corrected,
                            int unsigned uncorrectable, bit overflow = 1'b0,
                            int syndrome = -1);
    logic [ApbDataW-1:0] info;
    logic [ApbDataW-1:0] low;
    logic [ApbDataW-1:0] high;
    logic [ApbDataW-1:0] count;
    longint unsigned addr;
    read_reg(log_reg(source, "TSD_LOG_INFO"), info);
    read_reg(log_reg(source, "TSD_LOG_ADDR_LO"), low);
    read_reg(log_reg(source, "TSD_LOG_ADDR_HI"), high);
    read_reg(log_reg(source, "TSD_LOG_COUNT"), count);
    addr = {high[7:0], low};
    expect_true(((info & header("TSD_LOG_INFO_VALID_MASK")) != 0) &&
                    (field(info, "TSD_LOG_INFO_KIND") == kind) &&
                    (field(info, "TSD_LOG_INFO_ORIGIN") == origin) &&
                    (((info & header("TSD_LOG_INFO_OVERFLOW_MASK")) != 0) == overflow) &&
                    ((syndrome >= 0) ? (field(info, "TSD_LOG_INFO_SYNDROME") == syndrome) :
                     (field(info, "TSD_LOG_INFO_SYNDROME") != 0)), $sformatf(
                "log %0d info 0x%08x, expected kind %0d origin %0d overflow %0d syndrome %s",
                source, info, kind, origin, overflow,
                (syndrome >= 0) ? $sformatf("0x%02x", syndrome) : "not zero"));
    expect_true(addr == word * 8, $sformatf("log %0d address 0x%0x, expected word address 0x%0x",
                                           source, addr, word * 8));
    expect_true((field(count, "TSD_LOG_COUNT_CORR") == corrected) &&
                    (field(count, "TSD_LOG_COUNT_UNCORR") == uncorrectable), $sformatf(
                "log %0d counts 0x%08x, expected %0d corrected and %0d uncorrectable", source,
                count, corrected, uncorrectable));
    read_expect(RegErrStatus, 32'(1) << kind, 32'(1) << kind);
  endtask

  // Loads with nothing else in flight
  task automatic load_word(int unsigned core, int unsigned thread, longint unsigned word);
    push_script(core, thread, make_req(OP_LOAD, word * 8, 8'hff, '0), 0, 1'b1);
    wait_idle("load");
  endtask

  // Push a line out of the L2 with sixteen lines of its L2 set, from the other core
  task automatic evict_from_l2(longint unsigned line);
    // The victim pointer may need a full turn after the set fills, so take two ways' worth
    for (int way = 1; way <= 2 * L2Ways; way++) begin
      push_script(1, 3, make_req(OP_LOAD, line_addr(l2_line_with_tag(line, (line >> 10) + way)),
                                 8'hff, '0));
    end
    wait_idle("evict a line from the L2");
  endtask

  // Push a line out of the L2 with lines of its L2 set taken from another region, for a line
  // whose own region fails reads
  task automatic evict_from_l2_outside(longint unsigned line, longint unsigned base);
    for (int way = 1; way <= 2 * L2Ways; way++) begin
      push_script(1, 3, make_req(OP_LOAD, line_addr(l2_line_with_tag(
                                 line, (base >> 10) + way)), 8'hff, '0));
    end
    wait_idle("evict a line from the L2");
  endtask

  // Push a dirty line out to AXI memory in either build
  task automatic write_back_line(int unsigned core, longint unsigned line);
    evict_from_l1(core, 0, line);
    if (build_l2) evict_from_l2(line);
    wait_cycles(200);
  endtask

  // Single-bit error in an L1 array: corrected, logged, row written back, line leaves clean
  task automatic l1_single_round(int unsigned core, int unsigned word, int unsigned flip,
                                 longint unsigned line);
    longint unsigned index;
    logic [ApbDataW-1:0] count;
    index = line * WordsPerLine + word;
    clear_log(core);
    arm_flip(core, word, flip, flip);
    load_word(core, 0, index);
    expect_fired(core, line % Sets);

    // The next load corrects the word in line and logs it
    load_word(core, 1, index);
    expect_log(core, header("TSD_ERR_ECC_CORR"), header("TSD_ORIGIN_PIPE"), index, 1, 0);
    read_expect(RegErrCount, 1);
    read_expect(RegErrFirstInfo, header("TSD_ERR_FIRST_VALID_MASK") |
                (core << header("TSD_ERR_FIRST_SRC_SHIFT")) | header("TSD_ERR_ECC_CORR"));

    // The corrected row was written back, so later loads find no error
    load_word(core, 2, index);
    load_word(core, 3, index ^ 1);
    read_reg(log_reg(core, "TSD_LOG_COUNT"), count);
    expect_true(count == 1, $sformatf(
                "log %0d counts 0x%08x after two more loads of a corrected row, expected 1", core,
                count));

    // The line leaves the cache clean
    push_script(core, 0, make_req(OP_STORE, line_addr(line, (word + 4) % 8), 8'hff,
                                  stim_dword(StreamTest)));
    push_script(core, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the line");
    write_back_line(core, line);
    check_memory_line(line, "line with a corrected word written back");
    expect_true(!axi_poison.exists(index) || !axi_poison[index], $sformatf(
                "word 0x%0x went out poisoned after a single-bit error", index));
    load_word(1 - core, 0, index);
  endtask

  // Double-bit error in an L1 array: poisoned load, logged, poison to WUSER and back by RUSER
  task automatic l1_double_round(int unsigned core, int unsigned word, int unsigned flip0,
                                 int unsigned flip1, longint unsigned line);
    longint unsigned index;
    index = line * WordsPerLine + word;
    clear_log(core);
    arm_flip(core, word, flip0, flip1);
    load_word(core, 0, index);
    expect_fired(core, line % Sets);

    // From here the cached word is poisoned
    shadow_poison[index] = 1'b1;
    load_word(core, 1, index);
    expect_log(core, header("TSD_ERR_ECC_UNCORR"), header("TSD_ORIGIN_PIPE"), index, 0, 1);
    load_word(core, 2, index);
    load_word(core, 2, index ^ 2);

    // Written back, the word carries WUSER, and a reload from memory answers poison again
    push_script(core, 0, make_req(OP_STORE, line_addr(line, (word + 4) % 8), 8'hff,
                                  stim_dword(StreamTest)));
    push_script(core, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the line");
    write_back_line(core, line);
    expect_true(axi_poison.exists(index) && axi_poison[index], $sformatf(
                "word 0x%0x was written back without WUSER poison", index));
    check_memory_line(line, "line with a poisoned word written back");
    load_word(1 - core, 1, index);
    load_word(1 - core, 1, index ^ 4);

    // A store of the whole word clears the poison
    push_script(1 - core, 2, make_req(OP_STORE, index * 8, 8'hff, stim_dword(StreamTest)));
    push_script(1 - core, 2, make_fence(4'b0011, 4'b0011));
    wait_idle("overwrite the poisoned word");
    load_word(core, 3, index);
  endtask

  // Single-bit errors in an L2 bank, on a fill read by a request and on a dirty victim
  task automatic l2_single_round(int unsigned word, int unsigned flip, longint unsigned line);
    int unsigned source;
    int unsigned set;
    longint unsigned index;
    logic [ApbDataW-1:0] count;
    index = line * WordsPerLine + word;
    source = header("TSD_SRC_L2_BANK(0)") + l2_slice_of(line) % 4;
    set = l2_slice_of(line) >> 2;

    // Flip in the fill; a later L2 hit corrects the word it sends
    clear_log(source);
    arm_flip(source, word, flip, flip);
    load_word(0, 0, index);
    expect_fired(source, set);
    evict_from_l1(0, 0, line);
    load_word(1, 0, index);
    expect_log(source, header("TSD_ERR_ECC_CORR"), header("TSD_ORIGIN_PIPE"), index, 1, 0);
    evict_from_l1(1, 0, line);
    load_word(0, 1, index);
    read_reg(log_reg(source, "TSD_LOG_COUNT"), count);
    expect_true(count == 1, $sformatf(
                "L2 log %0d counts 0x%08x after a second hit on a corrected word, expected 1",
                source, count));

    // Flip in the write of a WriteBack; the eviction to memory corrects it
    clear_log(source);
    push_script(0, 0, make_req(OP_STORE, line_addr(line, (word + 1) % 8), 8'hff,
                               stim_dword(StreamTest)));
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the line");
    arm_flip(source, word, flip, flip);
    evict_from_l1(0, 0, line);
    expect_fired(source, set);
    evict_from_l2(line);
    wait_cycles(200);
    expect_log(source, header("TSD_ERR_ECC_CORR"), header("TSD_ORIGIN_COPY"), index, 1, 0);
    check_memory_line(line, "L2 victim with a corrected word");
    expect_true(!axi_poison.exists(index) || !axi_poison[index], $sformatf(
                "word 0x%0x left the L2 poisoned after a single-bit error", index));
  endtask

  // Double-bit error in an L2 bank: poison to the core, logged, WUSER on the way out
  task automatic l2_double_round(int unsigned word, longint unsigned line);
    int unsigned source;
    longint unsigned index;
    index = line * WordsPerLine + word;
    source = header("TSD_SRC_L2_BANK(0)") + l2_slice_of(line) % 4;
    clear_log(source);
    arm_flip(source, word, 5, 40);
    load_word(0, 0, index);
    expect_fired(source, l2_slice_of(line) >> 2);
    evict_from_l1(0, 0, line);
    shadow_poison[index] = 1'b1;
    load_word(1, 0, index);
    expect_log(source, header("TSD_ERR_ECC_UNCORR"), header("TSD_ORIGIN_PIPE"), index, 0, 1);
    push_script(1, 0, make_req(OP_STORE, line_addr(line, (word + 1) % 8), 8'hff,
                               stim_dword(StreamTest)));
    push_script(1, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty the line");
    write_back_line(1, line);
    expect_true(axi_poison.exists(index) && axi_poison[index], $sformatf(
                "word 0x%0x left the L2 without WUSER poison", index));
    load_word(0, 2, index);
  endtask

  // Interrupt of one class: raised with its enable, cleared by the status write. A write
  // returns at the falling edge after the edge that took it, and irq_o follows one cycle later.
  task automatic check_irq_class(int unsigned class_bit);
    write_expect(RegErrIrqEn, '0);
    wait_cycles(2);
    expect_true(irq_i == 1'b0, $sformatf("interrupt raised with class %0d pending and disabled",
                                         class_bit));
    write_expect(RegErrIrqEn, 32'(1) << class_bit);
    expect_true(irq_i == 1'b0, $sformatf(
                "interrupt raised in the cycle that took the enable of class %0d", class_bit));
    @(negedge clk_i);
    expect_true(irq_i == 1'b1, $sformatf(
                "no interrupt one cycle after the enable of pending class %0d", class_bit));
    write_expect(RegErrStatus, 32'(1) << class_bit);
    expect_true(irq_i == 1'b1, $sformatf(
                "interrupt fell in the cycle that took the clear of class %0d", class_bit));
    @(negedge clk_i);
    expect_true(irq_i == 1'b0, $sformatf(
                "interrupt still raised one cycle after class %0d was cleared", class_bit));
    write_expect(RegErrIrqEn, '0);
  endtask

  task automatic test_ecc();
    int unsigned flips[4];
    int unsigned seconds[4];
    flips = '{0, 37, 63, 68};
    seconds = '{1, 50, 64, 71};

    // Read every present log at its reset value before any clear
    for (int source = 0; source < header("TSD_SOURCES"); source++) begin
      if ((source < header("TSD_SRC_L1_MAX") && source >= NumCores) ||
          (source > header("TSD_SRC_AXI") && !build_l2)) begin
        continue;
      end
      read_expect(log_reg(source, "TSD_LOG_INFO"), header("TSD_LOG_INFO_RESET"));
      read_expect(log_reg(source, "TSD_LOG_COUNT"), '0);
    end
    $display("[%0d] ecc: every present log reads its reset value", cycle);

    // A fixed memory latency keeps L2 fills behind the WriteBack that an injection aims at
    axi_fixed = build_l2;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (EccBase >> OffsetW) + 64'h40 * round + round;
      l1_single_round(round % 2, (round * 3) % 8, flips[round], line);
      $display("[%0d] ecc: single-bit round %0d in L1 %0d done", cycle, round, round % 2);
    end
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = (EccBase >> OffsetW) + 64'h400 + 64'h40 * round + round;
      l1_double_round(round % 2, (round * 5) % 8, flips[round], seconds[round], line);
      $display("[%0d] ecc: double-bit round %0d in L1 %0d done", cycle, round, round % 2);
    end
    if (build_l2) begin
      for (int round = 0; round < 4; round++) begin
        longint unsigned line;
        line = (EccBase >> OffsetW) + 64'h800 + 64'h40 * round + round;
        l2_single_round((round * 3 + 1) % 8, flips[round], line);
        l2_double_round((round * 3 + 2) % 8, line + 64'h10);
        $display("[%0d] ecc: L2 bank %0d rounds done", cycle, l2_slice_of(line) % 4);
      end
    end

    // Interrupt of the corrected class, then of a fresh uncorrectable error
    l1_single_round(0, 1, 9, (EccBase >> OffsetW) + 64'hc00);
    check_irq_class(header("TSD_ERR_ECC_CORR"));
    l1_double_round(1, 2, 3, 4, (EccBase >> OffsetW) + 64'hc40);
    check_irq_class(header("TSD_ERR_ECC_UNCORR"));
  endtask

  // A poisoned word read over and over: the count saturates, the capture overflows
  task automatic test_err_saturate();
    longint unsigned index;
    int unsigned loads;
    int unsigned source;
    logic [ApbDataW-1:0] count;
    logic [ApbDataW-1:0] total;
    index = ((PoisonBase >> OffsetW) + 64'h100) * WordsPerLine + 2;
    source = 0;
    loads = (header("TSD_LOG_COUNT_MAX") / ThreadsPerCore + 16) * ThreadsPerCore;
    load_word(0, 0, index);
    wait_cycles(20);
    clear_log(source);
    for (int thread = 0; thread < ThreadsPerCore; thread++) begin
      for (int load = 0; load < loads / ThreadsPerCore; load++) begin
        push_script(0, thread, make_req(OP_LOAD, index * 8, 8'hff, '0));
      end
    end
    wait_idle("loads of a poisoned word");
    wait_cycles(4);
    read_reg(log_reg(source, "TSD_LOG_COUNT"), count);
    read_reg(RegErrCount, total);
    $display("[%0d] saturate: %0d loads, log count 0x%08x, summary count %0d", cycle, loads, count,
             total);
    expect_log(source, header("TSD_ERR_ECC_UNCORR"), header("TSD_ORIGIN_PIPE"), index, 0,
               header("TSD_LOG_COUNT_MAX"), 1'b1, header("TSD_SYNDROME_POISON"));
    expect_true(total >= loads, $sformatf(
                "ERR_COUNT is %0d after %0d loads of a poisoned word", total, loads));

    // OVERFLOW clears alone, then the uncorrectable count alone, then the capture
    write_expect(log_reg(source, "TSD_LOG_INFO"), header("TSD_LOG_INFO_OVERFLOW_MASK"));
    expect_log(source, header("TSD_ERR_ECC_UNCORR"), header("TSD_ORIGIN_PIPE"), index, 0,
               header("TSD_LOG_COUNT_MAX"), 1'b0, header("TSD_SYNDROME_POISON"));
    write_expect(log_reg(source, "TSD_LOG_COUNT"), '1, 1'b0, 4'b1100);
    read_expect(log_reg(source, "TSD_LOG_COUNT"), '0);
    write_expect(log_reg(source, "TSD_LOG_INFO"), header("TSD_LOG_INFO_VALID_MASK"));
    read_expect(log_reg(source, "TSD_LOG_INFO"), '0);
    read_expect(log_reg(source, "TSD_LOG_ADDR_LO"), '0);

    // One more error is captured again without overflow
    load_word(0, 1, index);
    expect_log(source, header("TSD_ERR_ECC_UNCORR"), header("TSD_ORIGIN_PIPE"), index, 0, 1,
               1'b0, header("TSD_SYNDROME_POISON"));
    check_irq_class(header("TSD_ERR_ECC_UNCORR"));
  endtask

  // CBOs answered by an MSHR whose line buffer holds poison
  task automatic test_cbo_poison();
    core_op_e ops[3] = '{OP_CBO_CLEAN, OP_CBO_FLUSH, OP_CBO_INVAL};
    int unsigned stale_rounds[3];
    int unsigned dirty_rounds[2];
    atomics_built = 1'b1;
    steady_memory();
    log_events = 1'b1;
    stale_rounds = '{default: 0};
    dirty_rounds = '{default: 0};

    // Load a poisoned line, then send a CBO of a line no cache holds, which reads nothing into
    // the line buffer that the load left behind
    for (int round = 0; round < 12; round++) begin
      longint unsigned poisoned;
      longint unsigned line;
      longint load_at;
      longint cbo_at;
      int load_mshr;
      int cbo_mshr;
      int unsigned word;
      core_op_e op;
      op = ops[round % 3];
      word = (round * 3) % WordsPerLine;
      poisoned = (PoisonBase >> OffsetW) + 512 + round;
      line = cover_line();
      event_log.delete();
      push_op(0, round % ThreadsPerCore, OP_LOAD, poisoned, word);
      wait_idle("load of a poisoned line");
      push_op(0, (round + 1) % ThreadsPerCore, op, line, word);
      wait_idle("CBO of an uncached line");

      load_mshr = committed_mshr(poisoned, 0, int'(CMD_READ_SHARED), load_at);
      cbo_mshr = committed_mshr(line, 0, int'(command_of(op, 1'b0)), cbo_at);
      expect_response((round + 1) % ThreadsPerCore, op, line, '0, RSP_OKAY, $sformatf(
                      "round %0d %s of an uncached line after a poisoned fill", round, op.name()));
      if ((load_mshr >= 0) && (load_mshr == cbo_mshr)) stale_rounds[round % 3]++;
    end

    // Dirty a line whose word is poisoned in the array, then clean or flush it, which reads
    // the poisoned word into the line buffer and writes it back with WUSER
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      longint unsigned index;
      longint commit_at;
      int unsigned word;
      core_op_e op;
      op = ops[round % 2];
      word = (round * 5 + 1) % WordsPerLine;
      line = set_line(PrivateBase + 64'h0200_0000, 40 + round, 0);
      index = line * WordsPerLine + word;
      poison_word(index);
      push_op(0, 0, OP_LOAD, line, word);
      push_op(0, 0, OP_STORE, line, (word + 4) % WordsPerLine, stim_dword(StreamTest));
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty a line with a poisoned word");
      event_log.delete();
      push_op(0, 1, op, line, word);
      wait_idle("CBO of the dirty line");

      commit_at = find_event(LogCommit, line, 0, int'(command_of(op, 1'b1)), 0, -1);
      expect_response(1, op, line, '0, RSP_OKAY, $sformatf(
                      "round %0d %s of a dirty line with a poisoned word", round, op.name()));
      if (!build_l2) begin
        expect_true(axi_poison.exists(index) && axi_poison[index], $sformatf(
                    "round %0d: word 0x%0x was cleaned without WUSER poison", round, index));
      end
      if ((commit_at >= 0) && (last_beat_of(line, commit_at) >= 0)) dirty_rounds[round % 2]++;
    end

    for (int kind = 0; kind < 3; kind++) begin
      $display("cover: %s in the MSHR of a poisoned fill in %0d of 4 rounds", ops[kind].name(),
               stale_rounds[kind]);
      expect_true(stale_rounds[kind] > 0, $sformatf(
                  "no %s took the MSHR of a poisoned fill", ops[kind].name()));
    end
    for (int kind = 0; kind < 2; kind++) begin
      $display("cover: %s of a dirty line with a poisoned word, data moved in %0d of 2 rounds",
               ops[kind].name(), dirty_rounds[kind]);
      expect_true(dirty_rounds[kind] > 0, $sformatf(
                  "no %s moved a dirty line with a poisoned word", ops[kind].name()));
    end
  endtask
