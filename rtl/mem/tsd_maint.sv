// Maintenance engine sequencer

module tsd_maint
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8,
  parameter build_e      Build    = BUILD_BUS_ONLY
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Start from the register block, checked there
  input  logic                             regs_maint_start_i,
  input  maint_op_e                        regs_maint_op_i,
  input  maint_scope_e                     regs_maint_scope_i,
  input  logic [AgentW-1:0]                regs_maint_target_i,
  input  logic [LineAddrW-1:0]             regs_maint_line_i,
  output logic                             maint_regs_busy_o,
  output logic                             maint_regs_done_o,

  // L1 shares
  output maint_req_t [NumCores-1:0]        maint_l1_req_o,
  input  logic       [NumCores-1:0]        l1_maint_done_i,

  // L2 bank shares
  output maint_req_t [ErrL2Banks-1:0]         maint_l2_req_o,
  input  logic       [ErrL2Banks-1:0]         l2_maint_done_i
);

  typedef enum logic [1:0] {
    PHASE_IDLE = 2'd0,
    PHASE_L1   = 2'd1,
    PHASE_L2   = 2'd2
  } phase_e;

  localparam logic HasL2 = (Build == BUILD_L2);

  phase_e                   phase_q;
  phase_e                   phase_d;
  maint_op_e                op_q;
  logic                     then_l2_q;
  logic [NumCores-1:0]      l1_pending_q;
  logic [NumCores-1:0]      l1_pending_d;
  logic [ErrL2Banks-1:0]       l2_pending_q;
  logic [ErrL2Banks-1:0]       l2_pending_d;
  logic [NumCores-1:0]      l1_start_d;
  logic [ErrL2Banks-1:0]       l2_start_d;
  logic                     one_line_d;
  logic [NumCores-1:0]      l1_start_q;
  logic [ErrL2Banks-1:0]       l2_start_q;
  logic                     one_line_q;
  logic [LineAddrW-1:0]     line_q;
  logic                     finish;

  // Choose the shares to start and retire the ones that answer
  always_comb begin
    phase_d      = phase_q;
    l1_pending_d = l1_pending_q & ~l1_maint_done_i;
    l2_pending_d = l2_pending_q & ~l2_maint_done_i;
    l1_start_d   = '0;
    l2_start_d   = '0;
    one_line_d   = 1'b0;
    finish       = 1'b0;

    unique case (phase_q)
      PHASE_IDLE: begin
        if (regs_maint_start_i) begin
          unique case (regs_maint_scope_i)
            MAINT_SCOPE_L1, MAINT_SCOPE_LINE: begin
              l1_start_d = NumCores'(1) << regs_maint_target_i;
              one_line_d = (regs_maint_scope_i == MAINT_SCOPE_LINE);
              phase_d    = PHASE_L1;
            end
            MAINT_SCOPE_L2: begin
              l2_start_d = '1;
              phase_d    = PHASE_L2;
            end
            default: begin
              l1_start_d = '1;
              phase_d    = PHASE_L1;
            end
          endcase
          l1_pending_d = l1_start_d;
          l2_pending_d = l2_start_d;
        end
      end

      PHASE_L1: begin
        if (l1_pending_d == '0) begin
          if (then_l2_q) begin
            l2_start_d   = '1;
            l2_pending_d = '1;
            phase_d      = PHASE_L2;
          end else begin
            finish  = 1'b1;
            phase_d = PHASE_IDLE;
          end
        end
      end

      default: begin
        if (l2_pending_d == '0) begin
          finish  = 1'b1;
          phase_d = PHASE_IDLE;
        end
      end
    endcase
  end

  // Phase and pending shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PHASE_IDLE;
      l1_pending_q <= '0;
      l2_pending_q <= '0;
      l1_start_q   <= '0;
      l2_start_q   <= '0;
    end else begin
      phase_q      <= phase_d;
      l1_pending_q <= l1_pending_d;
      l2_pending_q <= l2_pending_d;
      l1_start_q   <= l1_start_d;
      l2_start_q   <= l2_start_d;
    end
  end

  // Operation held for the whole run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q       <= MAINT_INVALIDATE;
      then_l2_q  <= 1'b0;
      one_line_q <= 1'b0;
      line_q     <= '0;
    end else if ((phase_q == PHASE_IDLE) && regs_maint_start_i) begin
      op_q       <= regs_maint_op_i;
      then_l2_q  <= HasL2 && (regs_maint_scope_i == MAINT_SCOPE_ALL);
      one_line_q <= one_line_d;
      line_q     <= regs_maint_line_i;
    end
  end

  // Start pulses to the shares
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      maint_l1_req_o[c].start    = l1_start_q[c];
      maint_l1_req_o[c].op       = op_q;
      maint_l1_req_o[c].one_line = one_line_q;
      maint_l1_req_o[c].line     = line_q;
    end
    for (int unsigned b = 0; b < ErrL2Banks; b++) begin
      maint_l2_req_o[b].start    = l2_start_q[b];
      maint_l2_req_o[b].op       = op_q;
      maint_l2_req_o[b].one_line = 1'b0;
      maint_l2_req_o[b].line     = '0;
    end
  end

  assign maint_regs_busy_o = (phase_q != PHASE_IDLE);
  assign maint_regs_done_o = finish;

endmodule
