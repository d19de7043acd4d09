// Data array checker

module tsd_data_array_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
(
  // The checker reads only the fields its properties name
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                     clk_i,
  input logic                     rst_ni,
  input da_rd_t                   tp_da_rd_s0_i,
  input da_sel_t                  tp_da_sel_s1_i,
  input da_out_t                  da_tp_out_s2_o,
  input da_wr_t                   tp_da_wr_s3_i,
  input da_side_req_t [Banks-1:0] h4_da_side_req_i,
  input logic [Banks-1:0]         da_h4_side_gnt_o,
  input da_side_rsp_t [Banks-1:0] da_h4_side_rsp_o,
  input err_event_t               da_l1_err_o,
  input logic                     l1_da_err_ready_i,
  input inj_ctrl_t                regs_da_inj_i,
  input inj_done_t                da_regs_inj_done_o
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic after_reset_q;

  // Mark the cycles after the first edge out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset_q <= 1'b0;
    end else begin
      after_reset_q <= 1'b1;
    end
  end

  // S0 never reads the bank that S3 writes
  a_no_bank_conflict : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tp_da_rd_s0_i.valid && tp_da_wr_s3_i.valid |-> (tp_da_rd_s0_i.bank != tp_da_wr_s3_i.bank)
  ) else $error("tsd_data_array_chk: S0 read and S3 write both use bank %0d",
                tp_da_rd_s0_i.bank);

  // S1 selects only after an S0 read
  a_sel_after_read : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tp_da_sel_s1_i.valid |-> $past(tp_da_rd_s0_i.valid)
  ) else $error("tsd_data_array_chk: S1 select without an S0 read");

  // S2 output follows the S1 select
  a_out_after_sel : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    da_tp_out_s2_o.valid == $past(tp_da_sel_s1_i.valid)
  ) else $error("tsd_data_array_chk: S2 valid does not follow the S1 select");

  // S2 output is known
  a_out_known : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    da_tp_out_s2_o.valid |-> !$isunknown({da_tp_out_s2_o.corrected, da_tp_out_s2_o.uncorrectable})
  ) else $error("tsd_data_array_chk: S2 flags unknown");

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic bank_busy;

    assign bank_busy = (tp_da_rd_s0_i.valid && (tp_da_rd_s0_i.bank == b[0]))
                    || (tp_da_wr_s3_i.valid && (tp_da_wr_s3_i.bank == b[0]));

    // Grant only a request to a free bank
    a_side_gnt_free : assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      da_h4_side_gnt_o[b] |-> h4_da_side_req_i[b].valid && !bank_busy
    ) else $error("tsd_data_array_chk: bank %0d side grant while the bank is busy", b);

    // Grant every request to a free bank, except in the first cycle after reset
    a_side_gnt_taken : assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      after_reset_q && h4_da_side_req_i[b].valid && !bank_busy |-> da_h4_side_gnt_o[b]
    ) else $error("tsd_data_array_chk: bank %0d side request refused on a free bank", b);

    // Ungranted side requests are held by the requester
    a_side_held : assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      h4_da_side_req_i[b].valid && !da_h4_side_gnt_o[b]
      |=> h4_da_side_req_i[b].valid && $stable(h4_da_side_req_i[b])
    ) else $error("tsd_data_array_chk: bank %0d side request dropped before its grant", b);

    // A granted read answers in the next cycle
    a_side_rsp : assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      da_h4_side_rsp_o[b].valid
      == $past(da_h4_side_gnt_o[b] && !h4_da_side_req_i[b].write)
    ) else $error("tsd_data_array_chk: bank %0d side response out of step", b);

    // Side response flags are known
    a_side_rsp_known : assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      da_h4_side_rsp_o[b].valid
      |-> !$isunknown({da_h4_side_rsp_o[b].poison, da_h4_side_rsp_o[b].corrected})
    ) else $error("tsd_data_array_chk: bank %0d side response flags unknown", b);
  end

  // One flip per arm: a done pulse follows an armed write, and no second one until the arm falls
  logic inj_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else begin
      inj_fired_q <= regs_da_inj_i.arm && (inj_fired_q || da_regs_inj_done_o.valid);
    end
  end

  a_inj_once : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    da_regs_inj_done_o.valid |-> !inj_fired_q
  ) else $error("tsd_data_array_chk: second flip for one arm");

  a_inj_armed : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    da_regs_inj_done_o.valid |-> $past(regs_da_inj_i.arm)
  ) else $error("tsd_data_array_chk: flip without an arm");

  // A side-read event is held until the L1 takes it
  a_err_held : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    da_l1_err_o.valid && !l1_da_err_ready_i |=> da_l1_err_o.valid && $stable(da_l1_err_o)
  ) else $error("tsd_data_array_chk: side-read error event withdrawn or changed");

endmodule
