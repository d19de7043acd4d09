// APB register block

module tsd_apb_regs
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8,
  parameter build_e      Build    = BUILD_BUS_ONLY
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // APB4 slave
  input  logic                             apb_psel_i,
  input  logic                             apb_penable_i,
  input  logic                             apb_pwrite_i,
  input  logic [ApbAddrW-1:0]              apb_paddr_i,
  input  logic [ApbDataW-1:0]              apb_pwdata_i,
  input  logic [ApbDataW/8-1:0]            apb_pstrb_i,
  input  logic [2:0]                       apb_pprot_i,
  output logic [ApbDataW-1:0]              apb_prdata_o,
  output logic                             apb_pready_o,
  output logic                             apb_pslverr_o,

  // Error events
  input  err_event_t [NumCores-1:0]        l1_regs_err_i,
  input  err_event_t                       mem_regs_err_i,
  input  err_event_t [ErrL2Banks-1:0]         l2_regs_err_i,

  // L2 tag sweep after reset, high while any bank sweeps
  input  logic                             l2_regs_sweep_i,

  // Error injection
  output inj_ctrl_t  [NumCores-1:0]        regs_l1_inj_o,
  input  inj_done_t  [NumCores-1:0]        l1_regs_inj_done_i,
  output inj_ctrl_t  [ErrL2Banks-1:0]         regs_l2_inj_o,
  input  inj_done_t  [ErrL2Banks-1:0]         l2_regs_inj_done_i,

  // Maintenance
  output maint_req_t [NumCores-1:0]        regs_l1_maint_o,
  input  logic       [NumCores-1:0]        l1_regs_maint_done_i,
  output maint_req_t [ErrL2Banks-1:0]         regs_l2_maint_o,
  input  logic       [ErrL2Banks-1:0]         l2_regs_maint_done_i,

  // Configuration and interrupt
  output tsd_cfg_t                         regs_l1_cfg_o,
  output logic                             regs_irq_o
);

  localparam int unsigned Sources    = ErrSources;
  localparam int unsigned SrcCountW  = $clog2(Sources + 1);
  localparam int unsigned ErrKinds   = 7;
  localparam int unsigned IrqClasses = 8;
  localparam int unsigned MaintClass = 7;
  localparam int unsigned CountW     = 32;
  localparam int unsigned WindowW    = 16;
  localparam int unsigned StrbW      = ApbDataW / 8;
  localparam int unsigned LogRegs    = 4;
  localparam logic        HasL2      = (Build == BUILD_L2);

  // Register offsets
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
  localparam logic [ApbAddrW-1:0] RegInjCtrl        = 12'h600;
  localparam logic [ApbAddrW-1:0] RegInjStatus      = 12'h604;
  localparam logic [ApbAddrW-1:0] RegMaintCtrl      = 12'h700;
  localparam logic [ApbAddrW-1:0] RegMaintAddrLo    = 12'h704;
  localparam logic [ApbAddrW-1:0] RegMaintAddrHi    = 12'h708;
  localparam logic [ApbAddrW-1:0] RegMaintStatus    = 12'h70C;

  // Log blocks sit at 0x400 + 0x20 * source
  localparam logic [2:0]          LogRegion         = 3'b010;
  localparam int unsigned         LogSrcLsb         = 5;
  localparam int unsigned         LogSrcW           = 4;
  localparam int unsigned         LogRegLsb         = 2;
  localparam int unsigned         LogRegW           = 3;
  localparam int unsigned         LogInfo           = 0;
  localparam int unsigned         LogAddrLo         = 1;
  localparam int unsigned         LogAddrHi         = 2;
  localparam int unsigned         LogCount          = 3;

  // Fixed values and field positions
  localparam logic [ApbDataW-1:0] IdValue           = 32'h5453_444C;
  localparam logic [ApbDataW-1:0] VersionValue      = 32'h0001_0000;
  localparam logic [WindowW-1:0]  WindowReset       = 16'd128;
  localparam int unsigned         FirstValidBit     = 31;
  localparam int unsigned         FirstSrcLsb       = 8;
  localparam int unsigned         OpLsb             = 0;
  localparam int unsigned         ScopeLsb          = 4;
  localparam int unsigned         MaintTargetLsb    = 8;
  localparam int unsigned         StartBit          = 31;
  localparam int unsigned         BusyBit           = 0;
  localparam int unsigned         DoneBit           = 1;
  localparam int unsigned         LineLoW           = ApbDataW - OffsetW;
  localparam int unsigned         LineHiW           = PaddrW - ApbDataW;
  localparam logic [1:0]          OpReserved        = 2'd3;

  logic                      running_q;

  // APB access
  logic                      ready;
  logic                      access;
  logic                      write_access;
  logic                      mapped;
  logic                      refused;
  logic [ApbDataW-1:0]       read_data;
  logic [ApbDataW-1:0]       write_mask;
  logic [ApbDataW-1:0]       write_bits;
  logic                      log_region;
  logic [LogSrcW-1:0]        log_src;
  logic [LogRegW-1:0]        log_reg;
  logic [Sources-1:0]        log_present;

  // Register writes
  logic                      write_window;
  logic                      write_status;
  logic                      write_irq_en;
  logic                      write_count;
  logic                      write_first;
  logic                      write_inj_ctrl;
  logic                      write_inj_status;
  logic                      write_maint_ctrl;
  logic                      write_maint_addr_lo;
  logic                      write_maint_addr_hi;
  logic                      write_maint_status;

  // Configuration and summary
  logic [WindowW-1:0]        window_q;
  logic [IrqClasses-1:0]     status_q;
  logic [IrqClasses-1:0]     status_set;
  logic [IrqClasses-1:0]     status_clear;
  logic [IrqClasses-1:0]     irq_en_q;
  logic [CountW-1:0]         count_q;
  err_event_t                first_q;
  logic                      irq_q;

  // Error intake
  err_event_t [Sources-1:0]  err_q;
  err_event_t [Sources-1:0]  err_in;
  logic [SrcCountW-1:0]      err_num;
  logic [ErrKinds-1:0]       err_kinds;
  err_event_t                err_first;
  logic [CountW:0]           count_sum;
  logic                      first_armed;

  // Per-source logs
  logic [Sources-1:0][LogRegs-1:0][ApbDataW-1:0] log_read;

  // Injection
  logic [ApbDataW-1:0]       inj_ctrl_q;
  logic [ApbDataW-1:0]       inj_status_q;
  logic                      inj_refuse;

  // Maintenance
  logic [ApbDataW-1:0]       maint_ctrl_q;
  logic [ApbDataW-1:0]       maint_ctrl_new;
  logic [LineLoW-1:0]        maint_line_lo_q;
  logic [LineHiW-1:0]        maint_line_hi_q;
  logic                      maint_sets_start;
  logic                      maint_start_ok;
  logic                      maint_start;
  logic                      maint_busy;
  logic                      maint_done;
  maint_op_e                 maint_op_new;
  maint_scope_e              maint_scope_new;
  logic [AgentW-1:0]         maint_target_new;

  // Accept transfers only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB access

  // Gate with the reset level too, so no transfer completes before the reset reaches running_q
  assign ready      = rst_ni && running_q && !(HasL2 && l2_regs_sweep_i);
  assign access     = apb_psel_i && apb_penable_i && ready;
  assign log_region = (apb_paddr_i[ApbAddrW-1-:3] == LogRegion);
  assign log_src    = apb_paddr_i[LogSrcLsb+:LogSrcW];
  assign log_reg    = apb_paddr_i[LogRegLsb+:LogRegW];

  // Find the log blocks the build has
  always_comb begin
    for (int unsigned s = 0; s < Sources; s++) begin
      if (s < MemAgent) begin
        log_present[s] = (s < NumCores);
      end else if (s == ErrSrcAxi) begin
        log_present[s] = 1'b1;
      end else begin
        log_present[s] = HasL2;
      end
    end
  end

  // Decode and read
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (apb_paddr_i)
      RegId:             read_data = IdValue;
      RegVersion:        read_data = VersionValue;
      RegHwcfg: begin
        read_data[3:0] = 4'(NumCores);
        read_data[7:4] = 4'(ThreadsPerCore);
        read_data[8]   = HasL2;
      end
      RegLrscWindow:     read_data[WindowW-1:0] = window_q;
      RegErrStatus:      read_data[IrqClasses-1:0] = status_q;
      RegErrIrqEn:       read_data[IrqClasses-1:0] = irq_en_q;
      RegErrCount:       read_data = count_q;
      RegErrFirstInfo: begin
        read_data[$bits(err_kind_e)-1:0] = first_q.kind;
        read_data[FirstSrcLsb+:AgentW]   = first_q.src;
        read_data[FirstValidBit]         = first_q.valid;
      end
      RegErrFirstAddrLo: read_data = first_q.addr[ApbDataW-1:0];
      RegErrFirstAddrHi: read_data[PaddrW-ApbDataW-1:0] = first_q.addr[PaddrW-1:ApbDataW];
      RegInjCtrl:        read_data = inj_ctrl_q;
      RegInjStatus:      read_data = inj_status_q;
      RegMaintCtrl:      read_data = maint_ctrl_q;
      RegMaintAddrLo:    read_data = {maint_line_lo_q, OffsetW'(0)};
      RegMaintAddrHi:    read_data[LineHiW-1:0] = maint_line_hi_q;
      RegMaintStatus: begin
        read_data[BusyBit] = maint_busy;
        read_data[DoneBit] = status_q[MaintClass];
      end
      default: begin
        mapped = 1'b0;
        if (log_region && (apb_paddr_i[1:0] == 2'b00) && (32'(log_reg) < LogRegs)) begin
          for (int unsigned s = 0; s < Sources; s++) begin
            if (32'(log_src) == s) begin
              mapped    = log_present[s];
              read_data = log_read[s][log_reg[1:0]];
            end
          end
        end
      end
    endcase
  end

  // Refuse writes that would break an armed injection or a running operation
  always_comb begin
    refused = 1'b0;
    if (apb_pwrite_i) begin
      unique case (apb_paddr_i)
        RegInjCtrl: refused = inj_refuse;
        RegMaintCtrl: refused = maint_busy || (maint_sets_start && !maint_start_ok);
        RegMaintAddrLo, RegMaintAddrHi: refused = maint_busy;
        default: refused = 1'b0;
      endcase
    end
  end

  assign write_access  = access && apb_pwrite_i && mapped && !refused;
  assign apb_pready_o  = ready;
  assign apb_prdata_o  = (access && !apb_pwrite_i && mapped) ? read_data : '0;
  assign apb_pslverr_o = access && (!mapped || refused);

  // Expand the strobes to a bit mask
  for (genvar b = 0; b < StrbW; b++) begin : gen_mask
    assign write_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
  end

  assign write_bits          = apb_pwdata_i & write_mask;
  assign write_window        = write_access && (apb_paddr_i == RegLrscWindow);
  assign write_status        = write_access && (apb_paddr_i == RegErrStatus);
  assign write_irq_en        = write_access && (apb_paddr_i == RegErrIrqEn);
  assign write_count         = write_access && (apb_paddr_i == RegErrCount) && (apb_pstrb_i != '0);
  assign write_first         = write_access && (apb_paddr_i == RegErrFirstInfo) &&
                               write_bits[FirstValidBit];
  assign write_inj_ctrl      = write_access && (apb_paddr_i == RegInjCtrl);
  assign write_inj_status    = write_access && (apb_paddr_i == RegInjStatus);
  assign write_maint_ctrl    = write_access && (apb_paddr_i == RegMaintCtrl);
  assign write_maint_addr_lo = write_access && (apb_paddr_i == RegMaintAddrLo);
  assign write_maint_addr_hi = write_access && (apb_paddr_i == RegMaintAddrHi);
  assign write_maint_status  = write_access && (apb_paddr_i == RegMaintStatus);


  // LR/SC window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= WindowReset;
    end else if (write_window) begin
      window_q <= (apb_pwdata_i[WindowW-1:0] & write_mask[WindowW-1:0]) |
                  (window_q & ~write_mask[WindowW-1:0]);
    end
  end

  // Interrupt enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q <= '0;
    end else if (write_irq_en) begin
      irq_en_q <= (apb_pwdata_i[IrqClasses-1:0] & write_mask[IrqClasses-1:0]) |
                  (irq_en_q & ~write_mask[IrqClasses-1:0]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error summary

  // Gather the sources in source-number order; absent sources stay quiet
  always_comb begin
    err_in = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      err_in[c] = l1_regs_err_i[c];
    end
    err_in[ErrSrcAxi] = mem_regs_err_i;
    if (HasL2) begin
      for (int unsigned b = 0; b < ErrL2Banks; b++) begin
        err_in[ErrSrcL2Base+b] = l2_regs_err_i[b];
      end
    end
  end

  // Register the events as they arrive from across the cluster
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_in;
    end
  end

  // Count, collect kinds and find the lowest source
  always_comb begin
    err_num   = '0;
    err_kinds = '0;
    err_first = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (err_q[s].valid) begin
        err_num                  = err_num + 1'b1;
        err_kinds[err_q[s].kind] = 1'b1;
        err_first                = err_q[s];
      end
    end
  end

  // Status bits: a new event wins over a clear in the same cycle
  always_comb begin
    status_set               = '0;
    status_set[ErrKinds-1:0] = err_kinds;
    status_set[MaintClass]   = maint_done;
    status_clear             = write_status ? write_bits[IrqClasses-1:0] : '0;
    if (write_maint_status && write_bits[DoneBit]) begin
      status_clear[MaintClass] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if ((status_clear != '0) || (status_set != '0)) begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  // Saturating count: a clear keeps the errors of its own cycle
  assign count_sum = {1'b0, (write_count ? '0 : count_q)} + (CountW + 1)'(err_num);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (write_count || (err_num != '0)) begin
      count_q <= count_sum[CountW] ? '1 : count_sum[CountW-1:0];
    end
  end

  // First-error capture, cleared and rearmed by writing one to its valid bit
  assign first_armed = !first_q.valid || write_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else if (first_armed) begin
      first_q <= err_first;
    end
  end

  // Raise the interrupt for every enabled class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (status_q & irq_en_q) != '0;
    end
  end

  assign regs_irq_o                = rst_ni && irq_q;
  assign regs_l1_cfg_o.lrsc_window = window_q;

  // ---------------------------------------------------------------------------------------------
  // Per-source logs

  for (genvar s = 0; s < Sources; s++) begin : gen_log
    if ((s < NumCores) || (s == ErrSrcAxi) || ((s >= ErrSrcL2Base) && HasL2)) begin : gen_present
      logic write_log;
      logic write_info;
      logic write_counts;

      assign write_log    = write_access && log_region && (32'(log_src) == s);
      assign write_info   = write_log && (log_reg == LogRegW'(LogInfo));
      assign write_counts = write_log && (log_reg == LogRegW'(LogCount));

      tsd_err_log u_log (
        .clk_i                         (clk_i),
        .rst_ni                        (rst_ni),
        .err_log_event_i               (err_q[s]),
        .regs_log_clear_valid_i        (write_info && write_bits[31]),
        .regs_log_clear_overflow_i     (write_info && write_bits[30]),
        .regs_log_clear_corrected_i    (write_counts && (apb_pstrb_i[1:0] != '0)),
        .regs_log_clear_uncorrectable_i(write_counts && (apb_pstrb_i[3:2] != '0)),
        .log_regs_info_o               (log_read[s][LogInfo]),
        .log_regs_addr_lo_o            (log_read[s][LogAddrLo]),
        .log_regs_addr_hi_o            (log_read[s][LogAddrHi]),
        .log_regs_count_o              (log_read[s][LogCount])
      );
    end else begin : gen_absent
      assign log_read[s] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error injection

  tsd_apb_inj #(
    .NumCores(NumCores),
    .Build   (Build)
  ) u_inj (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .apb_pwdata_i           (apb_pwdata_i),
    .apb_pstrb_i            (apb_pstrb_i),
    .regs_inj_write_mask_i  (write_mask),
    .regs_inj_write_ctrl_i  (write_inj_ctrl),
    .regs_inj_write_status_i(write_inj_status),
    .inj_regs_refuse_o      (inj_refuse),
    .inj_regs_ctrl_o        (inj_ctrl_q),
    .inj_regs_status_o      (inj_status_q),
    .regs_l1_inj_o          (regs_l1_inj_o),
    .l1_regs_inj_done_i     (l1_regs_inj_done_i),
    .regs_l2_inj_o          (regs_l2_inj_o),
    .l2_regs_inj_done_i     (l2_regs_inj_done_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Maintenance

  assign maint_ctrl_new   = (apb_pwdata_i & write_mask) | (maint_ctrl_q & ~write_mask);
  assign maint_sets_start = apb_pstrb_i[StartBit/8] && apb_pwdata_i[StartBit];
  assign maint_op_new     = maint_op_e'(maint_ctrl_new[OpLsb+:2]);
  assign maint_scope_new  = maint_scope_e'(maint_ctrl_new[ScopeLsb+:2]);
  assign maint_target_new = maint_ctrl_new[MaintTargetLsb+:AgentW];

  // Check that the operation names a cache of the build
  always_comb begin
    unique case (maint_scope_new)
      MAINT_SCOPE_L1, MAINT_SCOPE_LINE: maint_start_ok = (32'(maint_target_new) < NumCores);
      MAINT_SCOPE_L2:                   maint_start_ok = HasL2;
      default:                          maint_start_ok = 1'b1;
    endcase
    if (maint_ctrl_new[OpLsb+:2] == OpReserved) begin
      maint_start_ok = 1'b0;
    end
  end

  assign maint_start = write_maint_ctrl && maint_sets_start;

  // Operation fields and address; START itself is not stored
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_ctrl_q <= '0;
    end else if (write_maint_ctrl) begin
      maint_ctrl_q <= maint_ctrl_new & 32'h0000_0F33;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_line_lo_q <= '0;
    end else if (write_maint_addr_lo) begin
      maint_line_lo_q <= (apb_pwdata_i[ApbDataW-1:OffsetW] & write_mask[ApbDataW-1:OffsetW]) |
                         (maint_line_lo_q & ~write_mask[ApbDataW-1:OffsetW]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_line_hi_q <= '0;
    end else if (write_maint_addr_hi) begin
      maint_line_hi_q <= (apb_pwdata_i[LineHiW-1:0] & write_mask[LineHiW-1:0]) |
                         (maint_line_hi_q & ~write_mask[LineHiW-1:0]);
    end
  end

  tsd_maint #(
    .NumCores(NumCores),
    .Build   (Build)
  ) u_maint (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .regs_maint_start_i (maint_start),
    .regs_maint_op_i    (maint_op_new),
    .regs_maint_scope_i (maint_scope_new),
    .regs_maint_target_i(maint_target_new),
    .regs_maint_line_i  ({maint_line_hi_q, maint_line_lo_q}),
    .maint_regs_busy_o  (maint_busy),
    .maint_regs_done_o  (maint_done),
    .maint_l1_req_o     (regs_l1_maint_o),
    .l1_maint_done_i    (l1_regs_maint_done_i),
    .maint_l2_req_o     (regs_l2_maint_o),
    .l2_maint_done_i    (l2_regs_maint_done_i)
  );

  // Every access is allowed whatever its protection
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, first_q.origin, first_q.syndrome, first_q.lost,
                           maint_ctrl_q[31:12], maint_ctrl_q[7:6],
                           maint_ctrl_q[3:2]};

endmodule
