// APB injection registers

module tsd_apb_inj
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8,
  parameter build_e      Build    = BUILD_BUS_ONLY
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Register writes
  input  logic [ApbDataW-1:0]              apb_pwdata_i,
  input  logic [ApbDataW/8-1:0]            apb_pstrb_i,
  input  logic [ApbDataW-1:0]              regs_inj_write_mask_i,
  input  logic                             regs_inj_write_ctrl_i,
  input  logic                             regs_inj_write_status_i,
  output logic                             inj_regs_refuse_o,
  output logic [ApbDataW-1:0]              inj_regs_ctrl_o,
  output logic [ApbDataW-1:0]              inj_regs_status_o,

  // Injection requests and their done pulses
  output inj_ctrl_t  [NumCores-1:0]        regs_l1_inj_o,
  input  inj_done_t  [NumCores-1:0]        l1_regs_inj_done_i,
  output inj_ctrl_t  [ErrL2Banks-1:0]      regs_l2_inj_o,
  input  inj_done_t  [ErrL2Banks-1:0]      l2_regs_inj_done_i
);

  localparam int unsigned Sources      = ErrSources;
  localparam int unsigned BitPosW      = 7;
  localparam logic        HasL2        = (Build == BUILD_L2);
  localparam int unsigned ArmBit       = 31;
  localparam int unsigned TargetLsb    = 0;
  localparam int unsigned WordLsb      = 4;
  localparam int unsigned DoubleBit    = 7;
  localparam int unsigned Bit0Lsb      = 8;
  localparam int unsigned Bit1Lsb      = 16;
  localparam int unsigned InjSetLsb    = 0;
  localparam int unsigned InjWayLsb    = 8;
  localparam int unsigned InjTargetLsb = 16;
  localparam int unsigned FiredBit     = 31;

  logic [ApbDataW-1:0]       write_mask;
  logic [ApbDataW-1:0]       write_bits;
  logic                      write_inj_ctrl;
  logic                      write_inj_status;
  logic [ApbDataW-1:0]       inj_ctrl_q;
  logic [ApbDataW-1:0]       inj_ctrl_new;
  logic [ApbDataW-1:0]       inj_status_q;
  logic                      inj_sets_arm;
  logic                      inj_target_ok;
  logic [AgentW-1:0]         inj_target;
  logic [BitPosW-1:0]        inj_bit0;
  logic [BitPosW-1:0]        inj_bit1;
  logic [CodeW-1:0]          inj_flip;
  inj_done_t [Sources-1:0]   inj_done;
  inj_done_t                 inj_done_hit;

  assign write_mask       = regs_inj_write_mask_i;
  assign write_bits       = apb_pwdata_i & write_mask;
  assign write_inj_ctrl   = regs_inj_write_ctrl_i;
  assign write_inj_status = regs_inj_write_status_i;

  assign inj_ctrl_new = (apb_pwdata_i & write_mask) | (inj_ctrl_q & ~write_mask);
  assign inj_sets_arm = apb_pstrb_i[ArmBit/8] && apb_pwdata_i[ArmBit];
  assign inj_target   = inj_ctrl_new[TargetLsb+:AgentW];

  always_comb begin
    if (32'(inj_target) < MemAgent) begin
      inj_target_ok = (32'(inj_target) < NumCores);
    end else begin
      inj_target_ok = HasL2 && (32'(inj_target) >= ErrSrcL2Base) && (32'(inj_target) < Sources);
    end
  end

  // Collect the done pulses by source number
  always_comb begin
    inj_done = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      inj_done[c] = l1_regs_inj_done_i[c];
    end
    if (HasL2) begin
      for (int unsigned b = 0; b < ErrL2Banks; b++) begin
        inj_done[ErrSrcL2Base+b] = l2_regs_inj_done_i[b];
      end
    end
    inj_done_hit = '0;
    for (int unsigned s = 0; s < Sources; s++) begin
      if (32'(inj_ctrl_q[TargetLsb+:AgentW]) == s) begin
        inj_done_hit = inj_done[s];
      end
    end
    inj_done_hit.valid = inj_done_hit.valid && inj_ctrl_q[ArmBit];
  end

  // Control register; the done pulse clears the arm and wins over a write in its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_ctrl_q <= '0;
    end else if (write_inj_ctrl || inj_done_hit.valid) begin
      if (write_inj_ctrl) begin
        inj_ctrl_q <= inj_ctrl_new & 32'h807F_7FFF;
      end
      if (inj_done_hit.valid) begin
        inj_ctrl_q[ArmBit] <= 1'b0;
      end
    end
  end

  // Status of the last flip
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_status_q <= '0;
    end else if (inj_done_hit.valid) begin
      inj_status_q                             <= '0;
      inj_status_q[InjSetLsb+:InjSetW]         <= inj_done_hit.set;
      inj_status_q[InjWayLsb+:InjWayW]         <= inj_done_hit.way;
      inj_status_q[InjTargetLsb+:AgentW]       <= inj_ctrl_q[TargetLsb+:AgentW];
      inj_status_q[FiredBit]                   <= 1'b1;
    end else if (write_inj_status && write_bits[FiredBit]) begin
      inj_status_q[FiredBit] <= 1'b0;
    end
  end

  // Build the flip mask and arm only the chosen target
  assign inj_bit0 = inj_ctrl_q[Bit0Lsb+:BitPosW];
  assign inj_bit1 = inj_ctrl_q[Bit1Lsb+:BitPosW];

  always_comb begin
    for (int unsigned i = 0; i < CodeW; i++) begin
      inj_flip[i] = (32'(inj_bit0) == i) || (inj_ctrl_q[DoubleBit] && (32'(inj_bit1) == i));
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      regs_l1_inj_o[c].arm  = inj_ctrl_q[ArmBit] && (32'(inj_ctrl_q[TargetLsb+:AgentW]) == c);
      regs_l1_inj_o[c].word = inj_ctrl_q[WordLsb+:WordSelW];
      regs_l1_inj_o[c].flip = inj_flip;
    end
    for (int unsigned b = 0; b < ErrL2Banks; b++) begin
      regs_l2_inj_o[b].arm  = HasL2 && inj_ctrl_q[ArmBit] &&
                              (32'(inj_ctrl_q[TargetLsb+:AgentW]) == ErrSrcL2Base + b);
      regs_l2_inj_o[b].word = inj_ctrl_q[WordLsb+:WordSelW];
      regs_l2_inj_o[b].flip = inj_flip;
    end
  end

  // Refuse an arm while one is pending or for a cache the build lacks
  assign inj_regs_refuse_o = inj_sets_arm && (inj_ctrl_q[ArmBit] || !inj_target_ok);
  assign inj_regs_ctrl_o   = inj_ctrl_q;
  assign inj_regs_status_o = inj_status_q;

  logic unused_ctrl;
  assign unused_ctrl = ^{inj_ctrl_q[30:23], inj_ctrl_q[15]};

endmodule
