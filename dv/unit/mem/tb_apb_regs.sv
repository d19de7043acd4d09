// Register block unit testbench

module tb_apb_regs;

  import tsd_pkg::*;
  import tsd_dv_pkg::*;

  localparam int unsigned Cores   = 8;
  localparam int unsigned Sources = Cores + 1;

  // Offsets and values of the software header
  localparam logic [ApbAddrW-1:0] RegId             = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion        = 12'h004;
  localparam logic [ApbAddrW-1:0] RegHwcfg          = 12'h008;
  localparam logic [ApbAddrW-1:0] RegLrscWindow     = 12'h010;
  localparam logic [ApbAddrW-1:0] RegErrStatus      = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrIrqEn       = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrCount       = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrFirstInfo   = 12'h030;
  localparam logic [ApbAddrW-1:0] RegErrFirstAddrLo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrFirstAddrHi = 12'h038;

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [ApbAddrW-1:0]   paddr;
  logic [ApbDataW-1:0]   pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0]            pprot;
  logic [ApbDataW-1:0]   prdata;
  logic                  pready;
  logic                  pslverr;
  err_event_t [Cores-1:0] l1_err;
  err_event_t            mem_err;
  tsd_cfg_t              cfg;
  logic                  irq;

  int unsigned           passed;
  int unsigned           failed;

  // Clock, with the cycle count advanced just before each rising edge
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = 1'b0;
      #1 cycle++;
      clk = 1'b1;
    end
  end

  tsd_apb_regs #(
    .NumCores(Cores),
    .Build   (BUILD_BUS_ONLY)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .apb_psel_i    (psel),
    .apb_penable_i (penable),
    .apb_pwrite_i  (pwrite),
    .apb_paddr_i   (paddr),
    .apb_pwdata_i  (pwdata),
    .apb_pstrb_i   (pstrb),
    .apb_pprot_i   (pprot),
    .apb_prdata_o  (prdata),
    .apb_pready_o  (pready),
    .apb_pslverr_o (pslverr),
    .l1_regs_err_i (l1_err),
    .mem_regs_err_i(mem_err),
    .l2_regs_err_i ('0),
    .l2_regs_sweep_i(1'b0),
    .regs_l1_inj_o (),
    .l1_regs_inj_done_i('0),
    .regs_l2_inj_o (),
    .l2_regs_inj_done_i('0),
    .regs_l1_maint_o(),
    .l1_regs_maint_done_i('0),
    .regs_l2_maint_o(),
    .l2_regs_maint_done_i('0),
    .regs_l1_cfg_o (cfg),
    .regs_irq_o    (irq)
  );

  tsd_apb_master u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  // ---------------------------------------------------------------------------------------------
  // Helpers

  task automatic expect_read(input logic [ApbAddrW-1:0] addr, input logic [31:0] value,
                             input string name);
    logic [31:0] data;
    logic slverr;
    u_apb.read_reg(addr, data, slverr);
    if (slverr) fail($sformatf("%s: slave error", name));
    if (data !== value) fail($sformatf("%s: read 0x%08x, expected 0x%08x", name, data, value));
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [31:0] value);
    logic slverr;
    u_apb.write_reg(addr, value, slverr);
    if (slverr) fail($sformatf("write to 0x%03x: slave error", addr));
  endtask

  // Reset values of every register of the header's tables, through DPI-C
  task automatic check_header_resets(input string when);
    int count;
    count = tsd_regs_dpi_pkg::tsd_regs_build(Cores, 0);
    for (int index = 0; index < count; index++) begin
      tsd_regs_dpi_pkg::reg_row_t row;
      logic [31:0] value;
      logic [31:0] data;
      logic slverr;
      row = tsd_regs_dpi_pkg::reg_row(index);
      value = row.reset;
      if (row.name == "HWCFG") value = 32'(Cores) | (32'(ThreadsPerCore) << 4);
      u_apb.read_reg(ApbAddrW'(row.offset), data, slverr);
      if (slverr || (data !== (value & row.defined))) begin
        fail($sformatf("%s: %s at 0x%03x reads 0x%08x slverr %0d, expected 0x%08x", when,
                       row.name, row.offset, data, slverr, value & row.defined));
      end
    end
  endtask

  // Drive one cycle of error events, sources as given
  task automatic pulse(input logic [Sources-1:0] sources, input err_kind_e kind,
                       input logic [PaddrW-1:0] addr);
    @(negedge clk);
    for (int s = 0; s < Cores; s++) begin
      l1_err[s]       = '0;
      l1_err[s].valid = sources[s];
      l1_err[s].kind  = kind;
      l1_err[s].src   = AgentW'(s);
      l1_err[s].addr  = addr + PaddrW'(s * 64);
    end
    mem_err       = '0;
    mem_err.valid = sources[Cores];
    mem_err.kind  = kind;
    mem_err.src   = AgentW'(MemAgent);
    mem_err.addr  = addr + PaddrW'(Cores * 64);
    @(negedge clk);
    l1_err  = '0;
    mem_err = '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic finish_phase(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  initial begin
    int unsigned errors_before;
    logic [31:0] data;
    logic slverr;
    logic [ApbAddrW-1:0] unmapped[6];
    unmapped = '{12'h00C, 12'h100, 12'h200, 12'h300, 12'hFFC, 12'h011};
    passed  = 0;
    failed  = 0;
    l1_err  = '0;
    mem_err = '0;

    // Start high and fall before the first clock edge, so the asynchronous resets see an edge
    // from a random start
    rst_n   = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    if (pready) fail("PREADY high in reset");
    #0.5 rst_n = 1'b1;

    // Reset values, read in the first cycles after reset
    errors_before = errors;
    expect_read(RegId, 32'h5453_444C, "ID");
    expect_read(RegVersion, 32'h0001_0000, "VERSION");
    expect_read(RegHwcfg, 32'h0000_0048, "HWCFG");
    expect_read(RegLrscWindow, 32'd128, "LRSC_WINDOW");
    expect_read(RegErrStatus, '0, "ERR_STATUS");
    expect_read(RegErrIrqEn, '0, "ERR_IRQ_EN");
    expect_read(RegErrCount, '0, "ERR_COUNT");
    expect_read(RegErrFirstInfo, '0, "ERR_FIRST_INFO");
    expect_read(RegErrFirstAddrLo, '0, "ERR_FIRST_ADDR_LO");
    expect_read(RegErrFirstAddrHi, '0, "ERR_FIRST_ADDR_HI");
    if (cfg.lrsc_window != 16'd128) fail("configuration window not 128 after reset");
    if (irq) fail("interrupt after reset");
    finish_phase("reset_values", errors_before);

    // Every register of the header's tables for this build, at its reset value
    errors_before = errors;
    check_header_resets("after reset");
    finish_phase("header_reset_values", errors_before);

    // Configuration write, strobes and read-only registers
    errors_before = errors;
    write(RegLrscWindow, 32'h0000_0200);
    expect_read(RegLrscWindow, 32'h0000_0200, "LRSC_WINDOW written");
    if (cfg.lrsc_window != 16'h0200) fail("configuration output not updated");
    write(RegId, 32'h0);
    expect_read(RegId, 32'h5453_444C, "ID after write");
    @(negedge clk);
    finish_phase("config", errors_before);

    // Unmapped and unaligned addresses
    errors_before = errors;
    foreach (unmapped[i]) begin
      logic [ApbAddrW-1:0] addr;
      addr = unmapped[i];
      u_apb.read_reg(addr, data, slverr);
      if (!slverr) fail($sformatf("no slave error at 0x%03x", addr));
      if (data != '0) fail($sformatf("data returned at 0x%03x", addr));
    end
    finish_phase("unmapped", errors_before);

    // First-error capture takes the lowest source of a cycle, and counts all
    errors_before = errors;
    pulse(9'b1_0010_0100, ERR_ECC_CORR, 40'h12_3456_7800);
    expect_read(RegErrCount, 32'd3, "count of three events");
    expect_read(RegErrStatus, 32'h10, "status after ECC_CORR");
    expect_read(RegErrFirstInfo, 32'h8000_0204, "first error info");
    expect_read(RegErrFirstAddrLo, 32'h3456_7880, "first error address low");
    expect_read(RegErrFirstAddrHi, 32'h0000_0012, "first error address high");
    pulse(9'b1_0000_0000, ERR_AXI_RD_DECERR, 40'hAB_0000_0040);
    expect_read(RegErrFirstInfo, 32'h8000_0204, "capture held");
    expect_read(RegErrStatus, 32'h12, "status after DECERR");
    expect_read(RegErrCount, 32'd4, "count of four events");
    finish_phase("first_error", errors_before);

    // W1C status, rearm of the capture and count clear
    errors_before = errors;
    write(RegErrStatus, 32'h10);
    expect_read(RegErrStatus, 32'h02, "status after W1C");
    write(RegErrFirstInfo, 32'h8000_0000);
    expect_read(RegErrFirstInfo, 32'h0, "capture rearmed");
    pulse(9'b0_0000_0001, ERR_STORE_DROP, 40'h00_0000_1000);
    expect_read(RegErrFirstInfo, 32'h8000_0006, "second capture");
    expect_read(RegErrFirstAddrLo, 32'h0000_1000, "second capture address");
    write(RegErrCount, 32'h0);
    expect_read(RegErrCount, 32'h0, "count cleared");
    finish_phase("w1c", errors_before);

    // Interrupt follows status and enable
    errors_before = errors;
    write(RegErrStatus, 32'h7F);
    write(RegErrIrqEn, 32'h08);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt without status");
    pulse(9'b1_0000_0000, ERR_AXI_WR_SLVERR, 40'h00_0000_2000);
    if (irq) fail("interrupt for a disabled kind");
    pulse(9'b1_0000_0000, ERR_AXI_WR_DECERR, 40'h00_0000_2000);
    if (!irq) fail("no interrupt for an enabled kind");
    write(RegErrIrqEn, 32'h04);
    repeat (2) @(posedge clk);
    if (!irq) fail("interrupt lost after enable change");
    write(RegErrStatus, 32'h04);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt held after W1C");
    finish_phase("interrupt", errors_before);

    // Every source at once, many times, counts every event
    errors_before = errors;
    write(RegErrCount, 32'h0);
    for (int i = 0; i < 20; i++) begin
      pulse('1, ERR_ECC_UNCORR, 40'h0);
    end
    expect_read(RegErrCount, 32'(20 * Sources), "count of every source");
    finish_phase("all_sources", errors_before);

    // Reset returns every register to its reset value
    errors_before = errors;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    check_header_resets("after the second reset");
    expect_read(RegLrscWindow, 32'd128, "LRSC_WINDOW after reset");
    expect_read(RegErrStatus, '0, "ERR_STATUS after reset");
    expect_read(RegErrCount, '0, "ERR_COUNT after reset");
    if (irq) fail("interrupt after reset");
    finish_phase("reset_again", errors_before);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("register block tests failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #200000;
    $fatal(1, "watchdog expired");
  end

endmodule
