// MSHR atomic hand-off and zero fill

module tsd_mshr_atomic
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_atomics_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries and the target in service. Only the fields that name the line, its way and its
    // fill progress are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_entry_t  [Mshrs-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     srv_valid_i,
    input logic                     srv_atomic_i,
    input logic                     srv_step_i,
    input logic                     srv_merge_i,
    // The store-buffer index of a target is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_target_t             srv_target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [MshrW-1:0] srv_idx_i,
    input logic         [WordW-1:0] srv_word_i,
    input logic                     srv_poison_i,

    // Atomics unit
    input  logic       au_mf_ready_i,
    output logic       srv_au_sent_o,
    output au_op_t     mf_au_op_o,
    output au_write_t  mf_au_write_o,
    output au_lr_end_t mf_au_lr_end_o,

    // Zero fill
    output logic             srv_zero_o,
    output logic [Mshrs-1:0] zero_fill_o
);

  logic                 sent_q;
  logic [LineAddrW-1:0] line;
  logic                 target_ends;

  assign line          = entry_i[srv_idx_i].line;
  assign srv_au_sent_o = sent_q;

  // Hand an atomic target to the atomics unit once, then wait for its result in A2 before the
  // next target reads the line buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else if (srv_step_i) begin
      sent_q <= 1'b0;
    end else if (mf_au_op_o.valid && au_mf_ready_i) begin
      sent_q <= 1'b1;
    end
  end

  always_comb begin
    mf_au_op_o = '0;
    if (srv_valid_i && srv_atomic_i && !sent_q) begin
      mf_au_op_o.valid = 1'b1;
      mf_au_op_o.kind       = (srv_target_i.kind == TGT_AMO) ? AU_AMO
                            : (srv_target_i.kind == TGT_LR) ? AU_LR : AU_SC;
      mf_au_op_o.amo_fn = srv_target_i.amo_fn;
      mf_au_op_o.mshr = srv_idx_i;
      mf_au_op_o.thread = srv_target_i.thread;
      mf_au_op_o.tag = srv_target_i.tag;
      mf_au_op_o.word = {line, srv_target_i.word};
      mf_au_op_o.way = entry_i[srv_idx_i].way;
      mf_au_op_o.be = srv_target_i.be;
      mf_au_op_o.operand = srv_target_i.data;
      mf_au_op_o.old_word = srv_word_i;
      mf_au_op_o.old_poison = srv_poison_i;
    end
  end

  // Report each store, CBO, AMO or SC target that ends here, also one dropped or answered with a
  // fill error, because its end clears a window block of its thread on the line. Only merged
  // stores and served cbo.zero targets write, and those also end other threads' reservations.
  assign target_ends = srv_step_i && !srv_atomic_i
                    && (srv_target_i.kind inside {TGT_STORE, TGT_CBO, TGT_AMO, TGT_SC});

  always_comb begin
    mf_au_write_o        = '0;
    mf_au_write_o.valid  = target_ends;
    mf_au_write_o.thread = srv_target_i.thread;
    mf_au_write_o.wrote  = srv_merge_i || srv_zero_o;
    mf_au_write_o.line   = line;
  end

  // Report an LR answered with a fill error, which ends its thread's older reservation
  always_comb begin
    mf_au_lr_end_o        = '0;
    mf_au_lr_end_o.valid  = srv_step_i && (srv_target_i.kind == TGT_LR) && !srv_atomic_i;
    mf_au_lr_end_o.thread = srv_target_i.thread;
    mf_au_lr_end_o.line   = line;
  end

  // Zero the line buffer of a committed MakeUnique, which takes no data, and record the zeroed
  // line when its cbo.zero is served
  for (genvar i = 0; i < Mshrs; i++) begin : gen_zero_fill
    assign zero_fill_o[i] = entry_i[i].valid && (entry_i[i].phase == MPH_ORDERED)
                       && (entry_i[i].req == MREQ_ZERO) && (entry_i[i].half != '1);
  end

  assign srv_zero_o = (srv_target_i.kind == TGT_CBO) && (entry_i[srv_idx_i].req == MREQ_ZERO);

endmodule
