// Error log of one source

module tsd_err_log
  import tsd_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Registered event of this source
  input  err_event_t           err_log_event_i,

  // Register writes, already qualified by the strobes
  input  logic                 regs_log_clear_valid_i,
  input  logic                 regs_log_clear_overflow_i,
  input  logic                 regs_log_clear_corrected_i,
  input  logic                 regs_log_clear_uncorrectable_i,

  // Register read values
  output logic [ApbDataW-1:0]  log_regs_info_o,
  output logic [ApbDataW-1:0]  log_regs_addr_lo_o,
  output logic [ApbDataW-1:0]  log_regs_addr_hi_o,
  output logic [ApbDataW-1:0]  log_regs_count_o
);

  localparam int unsigned CountW      = 16;
  localparam int unsigned KindLsb     = 0;
  localparam int unsigned OriginLsb   = 4;
  localparam int unsigned SyndromeLsb = 8;
  localparam int unsigned OverflowBit = 30;
  localparam int unsigned ValidBit    = 31;

  logic                 valid_q;
  logic                 overflow_q;
  err_kind_e            kind_q;
  err_origin_e          origin_q;
  logic [SyndromeW-1:0] syndrome_q;
  logic [PaddrW-1:0]    addr_q;
  logic [CountW-1:0]    corrected_q;
  logic [CountW-1:0]    uncorrectable_q;

  logic                 event_valid;
  logic                 event_corrected;
  logic                 capture_armed;
  logic                 capture;
  logic                 valid_d;
  logic                 overflow_d;
  logic                 count_corrected;
  logic                 count_uncorrectable;

  assign event_valid         = err_log_event_i.valid;
  assign event_corrected     = (err_log_event_i.kind == ERR_ECC_CORR);
  assign count_corrected     = event_valid && event_corrected;
  assign count_uncorrectable = event_valid && !event_corrected;

  // Capture while empty, or in the cycle that software rearms it
  assign capture_armed = !valid_q || regs_log_clear_valid_i;
  assign capture       = event_valid && capture_armed;

  always_comb begin
    valid_d    = valid_q && !regs_log_clear_valid_i;
    overflow_d = overflow_q && !regs_log_clear_valid_i && !regs_log_clear_overflow_i;
    if (event_valid) begin
      if (capture_armed) begin
        valid_d = 1'b1;
      end else begin
        overflow_d = 1'b1;
      end
      if (err_log_event_i.lost) begin
        overflow_d = 1'b1;
      end
    end
  end

  // Capture state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      overflow_q <= overflow_d;
    end
  end

  // Captured fields, cleared with the valid bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q     <= ERR_AXI_RD_SLVERR;
      origin_q   <= ERR_ORIGIN_PIPE;
      syndrome_q <= '0;
      addr_q     <= '0;
    end else if (capture) begin
      kind_q     <= err_log_event_i.kind;
      origin_q   <= err_log_event_i.origin;
      syndrome_q <= err_log_event_i.syndrome;
      addr_q     <= err_log_event_i.addr;
    end else if (regs_log_clear_valid_i) begin
      kind_q     <= ERR_AXI_RD_SLVERR;
      origin_q   <= ERR_ORIGIN_PIPE;
      syndrome_q <= '0;
      addr_q     <= '0;
    end
  end

  // Saturating counts; a clear keeps the error of its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
    end else if (regs_log_clear_corrected_i || count_corrected) begin
      if (regs_log_clear_corrected_i) begin
        corrected_q <= CountW'(count_corrected);
      end else if (corrected_q != '1) begin
        corrected_q <= corrected_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorrectable_q <= '0;
    end else if (regs_log_clear_uncorrectable_i || count_uncorrectable) begin
      if (regs_log_clear_uncorrectable_i) begin
        uncorrectable_q <= CountW'(count_uncorrectable);
      end else if (uncorrectable_q != '1) begin
        uncorrectable_q <= uncorrectable_q + 1'b1;
      end
    end
  end

  // Read values
  always_comb begin
    log_regs_info_o                                  = '0;
    log_regs_info_o[KindLsb+:$bits(err_kind_e)]      = kind_q;
    log_regs_info_o[OriginLsb+:$bits(err_origin_e)]  = origin_q;
    log_regs_info_o[SyndromeLsb+:SyndromeW]          = syndrome_q;
    log_regs_info_o[OverflowBit]                     = overflow_q;
    log_regs_info_o[ValidBit]                        = valid_q;
  end

  assign log_regs_addr_lo_o = addr_q[ApbDataW-1:0];
  assign log_regs_addr_hi_o = ApbDataW'(addr_q[PaddrW-1:ApbDataW]);
  assign log_regs_count_o   = {uncorrectable_q, corrected_q};

  // The source number is implied by the log's position
  logic unused_event;
  assign unused_event = ^err_log_event_i.src;

endmodule
