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

  // Configuration and interrupt
  output tsd_cfg_t                         regs_l1_cfg_o,
  output logic                             regs_irq_o
);

  localparam int unsigned Sources   = NumCores + 1;
  localparam int unsigned SrcCountW = $clog2(Sources + 1);
  localparam int unsigned ErrKinds  = 7;
  localparam int unsigned CountW    = 32;
  localparam int unsigned WindowW   = 16;
  localparam int unsigned StrbW     = ApbDataW / 8;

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

  // Fixed values
  localparam logic [ApbDataW-1:0] IdValue       = 32'h5453_444C;
  localparam logic [ApbDataW-1:0] VersionValue  = 32'h0001_0000;
  localparam logic [WindowW-1:0]  WindowReset   = 16'd128;
  localparam int unsigned         FirstValidBit = 31;
  localparam int unsigned         FirstSrcLsb   = 8;

  logic                      running_q;

  // APB access
  logic                      access;
  logic                      write_access;
  logic                      mapped;
  logic [ApbDataW-1:0]       read_data;
  logic [ApbDataW-1:0]       write_mask;
  logic [ApbDataW-1:0]       write_bits;
  logic                      write_window;
  logic                      write_status;
  logic                      write_irq_en;
  logic                      write_count;
  logic                      write_first;

  // Registers
  logic [WindowW-1:0]        window_q;
  logic [ErrKinds-1:0]       status_q;
  logic [ErrKinds-1:0]       irq_en_q;
  logic [CountW-1:0]         count_q;
  err_event_t                first_q;
  logic                      irq_q;

  // Error intake
  err_event_t [Sources-1:0]  err_q;
  logic [SrcCountW-1:0]      err_num;
  logic [ErrKinds-1:0]       err_kinds;
  err_event_t                err_first;
  logic [CountW:0]           count_sum;
  logic                      first_armed;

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

  assign access       = apb_psel_i && apb_penable_i && running_q;
  assign write_access = access && apb_pwrite_i && mapped;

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
        read_data[8]   = (Build == BUILD_L2);
      end
      RegLrscWindow:     read_data[WindowW-1:0] = window_q;
      RegErrStatus:      read_data[ErrKinds-1:0] = status_q;
      RegErrIrqEn:       read_data[ErrKinds-1:0] = irq_en_q;
      RegErrCount:       read_data = count_q;
      RegErrFirstInfo: begin
        read_data[$bits(err_kind_e)-1:0]         = first_q.kind;
        read_data[FirstSrcLsb+:AgentW]          = first_q.src;
        read_data[FirstValidBit]                = first_q.valid;
      end
      RegErrFirstAddrLo: read_data = first_q.addr[ApbDataW-1:0];
      RegErrFirstAddrHi: read_data[PaddrW-ApbDataW-1:0] = first_q.addr[PaddrW-1:ApbDataW];
      default:           mapped = 1'b0;
    endcase
  end

  assign apb_pready_o  = running_q;
  assign apb_prdata_o  = (access && !apb_pwrite_i && mapped) ? read_data : '0;
  assign apb_pslverr_o = access && !mapped;

  // Expand the strobes to a bit mask
  for (genvar b = 0; b < StrbW; b++) begin : gen_mask
    assign write_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
  end

  assign write_bits   = apb_pwdata_i & write_mask;
  assign write_window = write_access && (apb_paddr_i == RegLrscWindow);
  assign write_status = write_access && (apb_paddr_i == RegErrStatus);
  assign write_irq_en = write_access && (apb_paddr_i == RegErrIrqEn);
  assign write_count  = write_access && (apb_paddr_i == RegErrCount);
  assign write_first  = write_access && (apb_paddr_i == RegErrFirstInfo) &&
                        write_bits[FirstValidBit];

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
      irq_en_q <= (apb_pwdata_i[ErrKinds-1:0] & write_mask[ErrKinds-1:0]) |
                  (irq_en_q & ~write_mask[ErrKinds-1:0]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error log

  // Register the events as they arrive from across the cluster
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= {mem_regs_err_i, l1_regs_err_i};
    end
  end

  // Count, collect kinds and find the lowest source
  always_comb begin
    err_num   = '0;
    err_kinds = '0;
    err_first = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (err_q[s].valid) begin
        err_num                       = err_num + 1'b1;
        err_kinds[err_q[s].kind]      = 1'b1;
        err_first                     = err_q[s];
      end
    end
  end

  // Status bits: a new error wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (write_status || (err_kinds != '0)) begin
      status_q <= (status_q & ~(write_status ? write_bits[ErrKinds-1:0] : '0)) | err_kinds;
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

  // Raise the interrupt for every enabled status bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (status_q & irq_en_q) != '0;
    end
  end

  assign regs_irq_o                = irq_q;
  assign regs_l1_cfg_o.lrsc_window = window_q;

  // Every access is allowed whatever its protection
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, first_q.origin, first_q.syndrome};

endmodule
