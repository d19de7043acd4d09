// Register tests, included in the test runner

  import tsd_regs_dpi_pkg::*;

  // Offsets of the software header, read through DPI-C at time zero
  logic [ApbAddrW-1:0] RegId = ApbAddrW'(header("TSD_REG_ID"));
  logic [ApbAddrW-1:0] RegVersion = ApbAddrW'(header("TSD_REG_VERSION"));
  logic [ApbAddrW-1:0] RegHwcfg = ApbAddrW'(header("TSD_REG_HWCFG"));
  logic [ApbAddrW-1:0] RegLrscWindow = ApbAddrW'(header("TSD_REG_LRSC_WINDOW"));
  logic [ApbAddrW-1:0] RegErrStatus = ApbAddrW'(header("TSD_REG_ERR_STATUS"));
  logic [ApbAddrW-1:0] RegErrIrqEn = ApbAddrW'(header("TSD_REG_ERR_IRQ_EN"));
  logic [ApbAddrW-1:0] RegErrCount = ApbAddrW'(header("TSD_REG_ERR_COUNT"));
  logic [ApbAddrW-1:0] RegErrFirstInfo = ApbAddrW'(header("TSD_REG_ERR_FIRST_INFO"));
  logic [ApbAddrW-1:0] RegErrFirstAddrLo = ApbAddrW'(header("TSD_REG_ERR_FIRST_ADDR_LO"));
  logic [ApbAddrW-1:0] RegErrFirstAddrHi = ApbAddrW'(header("TSD_REG_ERR_FIRST_ADDR_HI"));
  logic [ApbAddrW-1:0] RegInjCtrl = ApbAddrW'(header("TSD_REG_INJ_CTRL"));
  logic [ApbAddrW-1:0] RegInjStatus = ApbAddrW'(header("TSD_REG_INJ_STATUS"));
  logic [ApbAddrW-1:0] RegMaintCtrl = ApbAddrW'(header("TSD_REG_MAINT_CTRL"));
  logic [ApbAddrW-1:0] RegMaintAddrLo = ApbAddrW'(header("TSD_REG_MAINT_ADDR_LO"));
  logic [ApbAddrW-1:0] RegMaintAddrHi = ApbAddrW'(header("TSD_REG_MAINT_ADDR_HI"));
  logic [ApbAddrW-1:0] RegMaintStatus = ApbAddrW'(header("TSD_REG_MAINT_STATUS"));

  task automatic read_expect(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value,
                             logic [ApbDataW-1:0] mask = '1, bit error = 1'b0);
    logic [ApbDataW-1:0] data;
    logic slverr;
    u_apb.read_reg(addr, data, slverr);
    expect_true((slverr == error) && ((data & mask) == (value & mask)),
                $sformatf("register 0x%03x reads 0x%08x slverr %0d, expected 0x%08x slverr %0d",
                          addr, data & mask, slverr, value & mask, error));
  endtask

  task automatic write_expect(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value,
                              bit error = 1'b0, logic [ApbDataW/8-1:0] strobe = '1);
    logic [ApbDataW-1:0] rdata;
    logic slverr;
    u_apb.transfer(1'b1, addr, value, rdata, slverr, strobe);
    expect_true((slverr == error) && (rdata == '0), $sformatf(
                "write to register 0x%03x ends with slverr %0d and read data 0x%08x", addr,
                slverr, rdata));
  endtask

  task automatic clear_error_log();
    write_expect(RegErrStatus, '1);
    write_expect(RegErrFirstInfo, header("TSD_ERR_FIRST_VALID_MASK"));
    write_expect(RegErrCount, '0);
  endtask

  // Check the first-error capture against one error kind and address, then clear the log
  task automatic expect_logged(int unsigned kind, longint unsigned addr);
    logic [ApbDataW-1:0] info;
    logic [ApbDataW-1:0] low;
    logic [ApbDataW-1:0] high;
    logic slverr;
    int unsigned logged_kind;
    int unsigned logged_source;
    read_expect(RegErrStatus, 32'(1) << kind, 32'(1) << kind);
    u_apb.read_reg(RegErrCount, info, slverr);
    expect_true(info > 0, $sformatf("error count is 0 after an error of kind %0d", kind));
    u_apb.read_reg(RegErrFirstInfo, info, slverr);
    u_apb.read_reg(RegErrFirstAddrLo, low, slverr);
    u_apb.read_reg(RegErrFirstAddrHi, high, slverr);
    logged_kind = (info & header("TSD_ERR_FIRST_KIND_MASK")) >> header("TSD_ERR_FIRST_KIND_SHIFT");
    logged_source = (info & header("TSD_ERR_FIRST_SRC_MASK")) >> header("TSD_ERR_FIRST_SRC_SHIFT");
    expect_true(((info & header("TSD_ERR_FIRST_VALID_MASK")) != 0) && (logged_kind == kind) &&
                    (logged_source < header("TSD_SOURCES")),
                $sformatf("first error info 0x%08x, expected kind %0d", info, kind));
    expect_true(({high[7:0], low} >> OffsetW) == (addr >> OffsetW),
                $sformatf("first error address 0x%0x, expected line of 0x%0x", {high[7:0], low},
                          addr));
    expect_true(irq_i == 1'b1, "interrupt not raised for an enabled error kind");
    clear_error_log();
    wait_cycles(2);
    read_expect(RegErrStatus, '0);
    read_expect(RegErrFirstInfo, '0, header("TSD_ERR_FIRST_VALID_MASK"));
    read_expect(RegErrCount, '0);
    expect_true(irq_i == 1'b0, "interrupt still raised after the status was cleared");
  endtask

  // Reset value of a register row, with the build's fields filled in
  function automatic logic [ApbDataW-1:0] reset_of(reg_row_t row);
    logic [ApbDataW-1:0] value;
    value = row.reset;
    if (row.name == "HWCFG") begin
      value = (NumCores << header("TSD_HWCFG_CORES_SHIFT")) & header("TSD_HWCFG_CORES_MASK");
      value |= (ThreadsPerCore << header("TSD_HWCFG_THREADS_SHIFT")) &
          header("TSD_HWCFG_THREADS_MASK");
      value |= (32'(build_l2) << header("TSD_HWCFG_L2_SHIFT")) & header("TSD_HWCFG_L2_MASK");
    end else if ((row.flags & RegBuild) != 0) begin
      fail($sformatf("register %s has a build-set reset value the test does not know", row.name));
    end
    return value;
  endfunction

  // Bits a walk must not write as one: W1S starts and the injection arm
  function automatic logic [ApbDataW-1:0] action_bits(reg_row_t row);
    if (row.name == "INJ_CTRL") return row.w1s_mask | header("TSD_INJ_CTRL_ARM_MASK");
    return row.w1s_mask;
  endfunction

  // Fields cleared together by a write to a WC register
  function automatic void wc_fields(reg_row_t row, ref logic [ApbDataW-1:0] fields[$]);
    fields.delete();
    if (row.wc_mask == 0) return;
    if ((row.flags & RegLog) != 0) begin
      fields.push_back(header("TSD_LOG_COUNT_CORR_MASK"));
      fields.push_back(header("TSD_LOG_COUNT_UNCORR_MASK"));
    end else begin
      fields.push_back(row.wc_mask);
    end
  endfunction

  // Value after a write, by the row's access types
  function automatic logic [ApbDataW-1:0] after_write(reg_row_t row, logic [ApbDataW-1:0] old,
                                                      logic [ApbDataW-1:0] data,
                                                      logic [ApbDataW/8-1:0] strobe);
    logic [ApbDataW-1:0] lanes;
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] fields[$];
    for (int lane = 0; lane < ApbDataW / 8; lane++) lanes[lane*8+:8] = {8{strobe[lane]}};
    value = (old & ~(row.rw_mask & lanes)) | (data & row.rw_mask & lanes);
    value &= ~(data & row.w1c_mask & lanes);
    wc_fields(row, fields);
    foreach (fields[index]) begin
      if ((fields[index] & lanes) != 0) value &= ~fields[index];
    end
    return value & row.defined & ~row.w1s_mask;
  endfunction

  task automatic check_row(reg_row_t row, logic [ApbDataW-1:0] value, string when);
    logic [ApbDataW-1:0] data;
    logic slverr;
    u_apb.read_reg(ApbAddrW'(row.offset), data, slverr);
    expect_true(!slverr && (data == value), $sformatf(
                "%s: register %s at 0x%03x reads 0x%08x slverr %0d, expected 0x%08x", when,
                row.name, row.offset, data, slverr, value));
  endtask

  // Every register of the header: reset value, access type and slave errors
  task automatic check_register_map();
    int count;
    int unsigned unmapped_reads;
    int unsigned unmapped_writes;
    logic [ApbDataW-1:0] patterns[4];
    logic [ApbDataW/8-1:0] strobes[6];
    count = tsd_regs_build(NumCores, build_l2);
    patterns = '{32'hffff_ffff, 32'h0000_0000, 32'ha5a5_a5a5, 32'h5a5a_5a5a};
    strobes = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0110, 4'b1111};
    expect_true(tsd_regs_table_mismatches() == 0,
                "the header's register tables disagree with its offset macros");
    $display("[%0d] registers: %0d registers in the header for this build", cycle, count);

    // Reset values
    for (int index = 0; index < count; index++) begin
      reg_row_t row;
      row = reg_row(index);
      check_row(row, reset_of(row) & row.defined, "reset value");
    end
    expect_true(irq_i == 1'b0, "interrupt raised out of reset");

    // Every other byte offset of the window answers a slave error and zero
    unmapped_reads = 0;
    unmapped_writes = 0;
    for (int offset = 0; offset < (1 << ApbAddrW); offset++) begin
      if ((offset % 4 == 0) && (reg_index(offset) >= 0)) continue;
      read_expect(ApbAddrW'(offset), '0, '1, 1'b1);
      unmapped_reads++;
      if ((offset % 4 == 0) || (reg_index(offset & ~3) >= 0)) begin
        write_expect(ApbAddrW'(offset), '1, 1'b1);
        unmapped_writes++;
      end
    end
    $display("[%0d] registers: %0d unmapped reads and %0d unmapped writes answered PSLVERR", cycle,
             unmapped_reads, unmapped_writes);
    for (int index = 0; index < count; index++) begin
      reg_row_t row;
      row = reg_row(index);
      check_row(row, reset_of(row) & row.defined, "after unmapped writes");
    end

    // Access types, with every byte strobe
    for (int index = 0; index < count; index++) begin
      reg_row_t row;
      logic [ApbDataW-1:0] value;
      logic [ApbDataW-1:0] allowed;
      row = reg_row(index);
      allowed = ~action_bits(row);
      value = reset_of(row) & row.defined;
      foreach (patterns[pattern]) begin
        foreach (strobes[choice]) begin
          write_expect(ApbAddrW'(row.offset), patterns[pattern] & allowed, 1'b0, strobes[choice]);
          value = after_write(row, value, patterns[pattern] & allowed, strobes[choice]);
          check_row(row, value, $sformatf("after writing 0x%08x with strobes %b",
                                          patterns[pattern] & allowed, strobes[choice]));
        end
      end

      // Restore the reset value
      write_expect(ApbAddrW'(row.offset), reset_of(row) & row.rw_mask & allowed);
      check_row(row, after_write(row, value, reset_of(row) & row.rw_mask & allowed, '1),
                "restored");
    end
    expect_true(irq_i == 1'b0, "interrupt raised by the register access checks");
    $display("[%0d] registers: reset values, access types and unmapped offsets checked", cycle);
  endtask

  // Operation fields of MAINT_CTRL, START clear
  function automatic logic [ApbDataW-1:0] maint_fields(int unsigned op, int unsigned scope,
                                                       int unsigned target);
    return ((op << header("TSD_MAINT_CTRL_OP_SHIFT")) & header("TSD_MAINT_CTRL_OP_MASK")) |
        ((scope << header("TSD_MAINT_CTRL_SCOPE_SHIFT")) & header("TSD_MAINT_CTRL_SCOPE_MASK")) |
        ((target << header("TSD_MAINT_CTRL_TARGET_SHIFT")) & header("TSD_MAINT_CTRL_TARGET_MASK"));
  endfunction

  // Slave errors of the injection and maintenance registers, and one idle operation
  task automatic check_action_errors();
    logic [ApbDataW-1:0] arm;
    logic [ApbDataW-1:0] start;
    logic [ApbDataW-1:0] data;
    logic slverr;
    int unsigned waited;
    arm = header("TSD_INJ_CTRL_ARM_MASK");
    start = header("TSD_MAINT_CTRL_START_MASK");

    // Arming a target the build lacks
    for (int target = 0; target < 16; target++) begin
      bit present;
      present = (target < NumCores) || (build_l2 && (target >= header("TSD_SRC_L2_BANK(0)")) &&
                                        (target < header("TSD_SOURCES")));
      if (present) continue;
      write_expect(RegInjCtrl, arm | (target << header("TSD_INJ_CTRL_TARGET_SHIFT")), 1'b1);
      read_expect(RegInjCtrl, '0);
    end

    // Arming twice, then disarming
    write_expect(RegInjCtrl, arm | (1 << header("TSD_INJ_CTRL_BIT0_SHIFT")));
    read_expect(RegInjCtrl, arm | (1 << header("TSD_INJ_CTRL_BIT0_SHIFT")));
    write_expect(RegInjCtrl, arm | (2 << header("TSD_INJ_CTRL_BIT0_SHIFT")), 1'b1);
    read_expect(RegInjCtrl, arm | (1 << header("TSD_INJ_CTRL_BIT0_SHIFT")));
    write_expect(RegInjCtrl, '0);
    read_expect(RegInjCtrl, '0);
    read_expect(RegInjStatus, '0);

    // Starts that name no operation or no cache of the build
    write_expect(RegMaintCtrl, start | 3, 1'b1);
    for (int target = NumCores; target < 16; target++) begin
      write_expect(RegMaintCtrl, start | maint_fields(0, header("TSD_MAINT_SCOPE_L1"), target), 1'b1);
      write_expect(RegMaintCtrl, start | maint_fields(0, header("TSD_MAINT_SCOPE_LINE"), target),
                   1'b1);
    end
    if (!build_l2) begin
      write_expect(RegMaintCtrl, start | maint_fields(0, header("TSD_MAINT_SCOPE_L2"), 0), 1'b1);
    end
    read_expect(RegMaintCtrl, '0);
    read_expect(RegMaintStatus, '0);

    // One idle invalidate of L1 0: writes while busy are refused, then DONE
    write_expect(RegErrIrqEn, 32'(1) << header("TSD_IRQ_MAINT_DONE"));
    write_expect(RegMaintCtrl, start | maint_fields(header("TSD_MAINT_OP_INVALIDATE"),
                                                    header("TSD_MAINT_SCOPE_L1"), 0));
    read_expect(RegMaintStatus, header("TSD_MAINT_STATUS_BUSY_MASK"));
    write_expect(RegMaintAddrLo, 32'h0000_1000, 1'b1);
    write_expect(RegMaintAddrHi, 32'h0000_0001, 1'b1);
    write_expect(RegMaintCtrl, maint_fields(header("TSD_MAINT_OP_FLUSH"), 0, 0), 1'b1);
    read_expect(RegMaintAddrLo, '0);
    read_expect(RegMaintAddrHi, '0);
    waited = 0;
    do begin
      u_apb.read_reg(RegMaintStatus, data, slverr);
      waited++;
    end while (((data & header("TSD_MAINT_STATUS_BUSY_MASK")) != 0) && (waited < 2000));
    expect_true(data == header("TSD_MAINT_STATUS_DONE_MASK"), $sformatf(
                "MAINT_STATUS reads 0x%08x after an idle invalidate of one L1, expected DONE",
                data));
    read_expect(RegErrStatus, 32'(1) << header("TSD_IRQ_MAINT_DONE"));
    wait_cycles(2);
    expect_true(irq_i == 1'b1, "no interrupt at the end of a maintenance operation");
    write_expect(RegMaintStatus, header("TSD_MAINT_STATUS_DONE_MASK"));
    read_expect(RegMaintStatus, '0);
    read_expect(RegErrStatus, '0);
    wait_cycles(2);
    expect_true(irq_i == 1'b0, "interrupt still raised after DONE was cleared");
    write_expect(RegErrIrqEn, '0);
    $display("[%0d] registers: injection and maintenance slave errors checked", cycle);
  endtask

  task automatic test_register_map();
    check_register_map();
    check_action_errors();
  endtask

  task automatic test_registers();
    longint unsigned line;
    bit atomics_were_built;

    write_expect(RegErrIrqEn, header("TSD_ERR_KIND_ALL"));
    read_expect(RegErrIrqEn, header("TSD_ERR_KIND_ALL"));

    // Read errors on a fill
    line = (SlvErrBase >> OffsetW) + 3;
    push_script(0, 1, make_req(OP_LOAD, line_addr(line, 2), 8'hff, '0));
    wait_idle("load from a SLVERR region");
    expect_logged(header("TSD_ERR_AXI_RD_SLVERR"), line_addr(line, 2));
    line = (DecErrBase >> OffsetW) + 5;
    push_script(1, 2, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
    wait_idle("load from a DECERR region");
    expect_logged(header("TSD_ERR_AXI_RD_DECERR"), line_addr(line, 1));

    // A store dropped on a failing fill
    line = (SlvErrBase >> OffsetW) + 9;
    push_script(0, 3, make_req(OP_STORE, line_addr(line), 8'hff, 64'h1));
    push_script(0, 3, make_fence(4'b0011, 4'b0011));
    wait_idle("store to a SLVERR region");
    read_expect(RegErrStatus, 32'(1) << header("TSD_ERR_STORE_DROP"),
                32'(1) << header("TSD_ERR_STORE_DROP"));
    expect_true(irq_i == 1'b1, "interrupt not raised for a dropped store");
    clear_error_log();
    wait_cycles(2);
    expect_true(irq_i == 1'b0, "interrupt still raised after the dropped store was cleared");

    // A write error on a victim's WriteBack
    line = set_line(WrErrBase, 21, 0);
    push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, 64'h2));
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty a line in a write-error region");
    for (int way = 1; way <= Ways; way++) begin
      push_script(0, 0, make_req(OP_LOAD, line_addr(set_line(SetBase, 21, way)), 8'hff, '0));
    end
    wait_idle("evict it");
    if (build_l2) evict_from_l2(line);
    wait_cycles(200);
    expect_logged(header("TSD_ERR_AXI_WR_SLVERR"), line_addr(line));

    // A DECERR on a write. The region also fails reads, so cbo.zero takes the line without
    // reading it and the eviction writes it.
    atomics_were_built = atomics_built;
    atomics_built = 1'b1;
    line = set_line(DecErrBase, 22, 0);
    push_script(0, 2, make_req(OP_CBO_ZERO, line_addr(line), 8'hff, '0));
    push_script(0, 2, make_fence(4'b0011, 4'b0011));
    wait_idle("zero a line in a DECERR region");
    for (int way = 1; way <= Ways; way++) begin
      push_script(0, 2, make_req(OP_LOAD, line_addr(set_line(SetBase, 22, way)), 8'hff, '0));
    end
    wait_idle("evict it");

    if (build_l2) evict_from_l2_outside(line, (PrivateBase >> OffsetW) + 64'h10_0000);
    wait_cycles(200);
    expect_logged(header("TSD_ERR_AXI_WR_DECERR"), line_addr(line));
    atomics_built = atomics_were_built;
    write_expect(RegErrIrqEn, '0);
  endtask
