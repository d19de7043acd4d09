// Register tests, included in the test runner

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegHwcfg = 12'h008;
  localparam logic [ApbAddrW-1:0] RegLrscWindow = 12'h010;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrIrqEn = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrFirstInfo = 12'h030;
  localparam logic [ApbAddrW-1:0] RegErrFirstAddrLo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrFirstAddrHi = 12'h038;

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
    logic slverr;
    u_apb.write_reg(addr, value, slverr, strobe);
    expect_true(slverr == error, $sformatf("write to register 0x%03x ends with slverr %0d",
                                           addr, slverr));
  endtask

  task automatic clear_error_log();
    write_expect(RegErrStatus, '1);
    write_expect(RegErrFirstInfo, 32'h8000_0000);
    write_expect(RegErrCount, '0);
  endtask

  // Check the first-error capture against one error kind and address, then clear the log
  task automatic expect_logged(int unsigned kind, longint unsigned addr);
    logic [ApbDataW-1:0] info;
    logic [ApbDataW-1:0] low;
    logic [ApbDataW-1:0] high;
    logic slverr;
    read_expect(RegErrStatus, 32'(1) << kind, 32'(1) << kind);
    u_apb.read_reg(RegErrCount, info, slverr);
    expect_true(info > 0, $sformatf("error count is 0 after an error of kind %0d", kind));
    u_apb.read_reg(RegErrFirstInfo, info, slverr);
    u_apb.read_reg(RegErrFirstAddrLo, low, slverr);
    u_apb.read_reg(RegErrFirstAddrHi, high, slverr);
    expect_true(info[31] && (info[2:0] == kind) && (info[11:8] <= MemAgent),
                $sformatf("first error info 0x%08x, expected kind %0d", info, kind));
    expect_true(({high[7:0], low} >> OffsetW) == (addr >> OffsetW),
                $sformatf("first error address 0x%0x, expected line of 0x%0x", {high[7:0], low},
                          addr));
    expect_true(irq_i == 1'b1, "interrupt not raised for an enabled error kind");
    write_expect(RegErrStatus, '1);
    write_expect(RegErrFirstInfo, 32'h8000_0000);
    write_expect(RegErrCount, '0);
    wait_cycles(2);
    read_expect(RegErrStatus, '0);
    read_expect(RegErrFirstInfo, '0, 32'h8000_0000);
    read_expect(RegErrCount, '0);
    expect_true(irq_i == 1'b0, "interrupt still raised after the status was cleared");
  endtask

  task automatic test_registers();
    longint unsigned line;

    // Identification and configuration
    read_expect(RegId, 32'h5453_444c);
    read_expect(RegVersion, 32'h0001_0000);
    read_expect(RegHwcfg, {23'd0, 1'b0, 4'(ThreadsPerCore), 4'(NumCores)});
    read_expect(RegLrscWindow, 32'h80);
    write_expect(RegLrscWindow, 32'h1234);
    read_expect(RegLrscWindow, 32'h1234);
    write_expect(RegLrscWindow, 32'h0000_5600, 1'b0, 4'b0010);
    read_expect(RegLrscWindow, 32'h5634);
    write_expect(RegLrscWindow, 32'h80);
    write_expect(RegId, '0);
    read_expect(RegId, 32'h5453_444c);

    // Unlisted and unaligned offsets
    read_expect(12'h00c, '0, '1, 1'b1);
    read_expect(12'h011, '0, '1, 1'b1);
    write_expect(12'h040, '1, 1'b1);
    read_expect(RegErrStatus, '0);
    read_expect(RegErrCount, '0);
    read_expect(RegErrFirstInfo, '0);
    expect_true(irq_i == 1'b0, "interrupt raised out of reset");
    write_expect(RegErrIrqEn, 32'h7f);
    read_expect(RegErrIrqEn, 32'h7f);

    // Read errors on a fill
    line = (SlvErrBase >> OffsetW) + 3;
    push_script(0, 1, make_req(OP_LOAD, line_addr(line, 2), 8'hff, '0));
    wait_idle("load from a SLVERR region");
    expect_logged(0, line_addr(line, 2));
    line = (DecErrBase >> OffsetW) + 5;
    push_script(1, 2, make_req(OP_LOAD, line_addr(line, 1), 8'hff, '0));
    wait_idle("load from a DECERR region");
    expect_logged(1, line_addr(line, 1));

    // A store dropped on a failing fill
    line = (SlvErrBase >> OffsetW) + 9;
    push_script(0, 3, make_req(OP_STORE, line_addr(line), 8'hff, 64'h1));
    push_script(0, 3, make_fence(4'b0011, 4'b0011));
    wait_idle("store to a SLVERR region");
    read_expect(RegErrStatus, 32'(1) << 6, 32'(1) << 6);
    write_expect(RegErrStatus, '1);
    write_expect(RegErrFirstInfo, 32'h8000_0000);
    write_expect(RegErrCount, '0);

    // A write error on a victim's WriteBack
    line = set_line(WrErrBase, 21, 0);
    push_script(0, 0, make_req(OP_STORE, line_addr(line), 8'hff, 64'h2));
    push_script(0, 0, make_fence(4'b0011, 4'b0011));
    wait_idle("dirty a line in a write-error region");
    for (int way = 1; way <= Ways; way++) begin
      push_script(0, 0, make_req(OP_LOAD, line_addr(set_line(SetBase, 21, way)), 8'hff, '0));
    end
    wait_idle("evict it");
    wait_cycles(200);
    expect_logged(2, line_addr(line));
    write_expect(RegErrIrqEn, '0);
  endtask
