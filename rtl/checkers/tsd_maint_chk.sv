// Maintenance sequencer checker

module tsd_maint_chk
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        regs_maint_start_i,
  input logic                        maint_regs_busy_o,
  input logic                        maint_regs_done_o,
  input maint_req_t [NumCores-1:0]   maint_l1_req_o,
  input logic       [NumCores-1:0]   l1_maint_done_i,
  input maint_req_t [ErrL2Banks-1:0] maint_l2_req_o,
  input logic       [ErrL2Banks-1:0] l2_maint_done_i,
  input logic       [NumCores-1:0]   l1_pending_q,
  input logic       [ErrL2Banks-1:0] l2_pending_q
);

  logic [NumCores-1:0]   l1_start;
  logic [ErrL2Banks-1:0] l2_start;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      l1_start[c] = maint_l1_req_o[c].start;
    end
    for (int unsigned b = 0; b < ErrL2Banks; b++) begin
      l2_start[b] = maint_l2_req_o[b].start;
    end
  end

  // The register block starts an operation only when the engine is idle
  a_start_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_maint_start_i |-> !maint_regs_busy_o)
  else $error("tsd_maint_chk: start while busy");

  // Busy from the cycle after the start until the done pulse
  a_busy_after_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_maint_start_i |=> maint_regs_busy_o)
  else $error("tsd_maint_chk: not busy after a start");

  a_done_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    maint_regs_done_o |-> maint_regs_busy_o ##1 !maint_regs_busy_o)
  else $error("tsd_maint_chk: done pulse outside an operation");

  // Starts go only to shares that are pending, and shares answer only while pending
  a_l1_start_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_start & ~l1_pending_q) == '0)
  else $error("tsd_maint_chk: L1 start %0h, pending %0h", l1_start, l1_pending_q);

  a_l2_start_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l2_start & ~l2_pending_q) == '0)
  else $error("tsd_maint_chk: L2 start %0h, pending %0h", l2_start, l2_pending_q);

  a_l1_done_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_maint_done_i & ~l1_pending_q) == '0)
  else $error("tsd_maint_chk: L1 done %0h, pending %0h", l1_maint_done_i, l1_pending_q);

  a_l2_done_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l2_maint_done_i & ~l2_pending_q) == '0)
  else $error("tsd_maint_chk: L2 done %0h, pending %0h", l2_maint_done_i, l2_pending_q);

  // A share answers after its start pulse, never in the same cycle
  a_l1_done_after_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_maint_done_i & l1_start) == '0)
  else $error("tsd_maint_chk: L1 done in its start cycle");

endmodule
