// MSHR target answers

module tsd_mshr_respond
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Target in service
    input logic                         srv_valid_i,
    input logic         [    MshrW-1:0] srv_idx_i,
    input logic         [LineAddrW-1:0] srv_line_i,
    // The AMO function of a target is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_target_t                 srv_target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [    WordW-1:0] srv_word_i,
    input logic                         srv_poison_i,
    input logic                         srv_err_i,
    input logic                         srv_store_i,
    input logic                         srv_atomic_i,
    input logic                         srv_maint_i,
    input logic                         srv_zero_i,
    input logic                         srv_step_i,
    input logic                         srv_merge_i,

    // Core response port, store buffer, perform record and error log
    input  logic              cp_mf_rsp_ready_i,
    output logic              mf_cp_rsp_valid_o,
    output core_rsp_t         mf_cp_rsp_o,
    output l1_sb_done_t       mf_sb_done_o,
    output perf_event_t [1:0] mf_perf_o,
    output err_event_t        mf_regs_err_o,
    output logic              mf_tp_rsp_urgent_o
);

  logic [WaitW-1:0] rsp_wait_q;
  logic             rsp_urgent_q;

  // Answer loads and the kinds not run here, and report stores. Fields stay zero while idle so
  // that no unwritten target or line buffer reaches the outputs.
  always_comb begin
    mf_cp_rsp_valid_o = srv_valid_i && !srv_store_i && !srv_atomic_i && !srv_maint_i
                        && cp_mf_rsp_ready_i;
    mf_cp_rsp_o       = '0;
    if (mf_cp_rsp_valid_o) begin
      mf_cp_rsp_o.thread = srv_target_i.thread;
      mf_cp_rsp_o.tag    = srv_target_i.tag;
      mf_cp_rsp_o.data   = (srv_target_i.kind == TGT_LOAD) ? srv_word_i : '0;
      if (srv_err_i || ((srv_target_i.kind != TGT_LOAD) && (srv_target_i.kind != TGT_CBO))) begin
        mf_cp_rsp_o.status = RSP_ERROR;
      end else if (srv_poison_i && (srv_target_i.kind == TGT_LOAD)) begin
        mf_cp_rsp_o.status = RSP_POISON;
      end else begin
        mf_cp_rsp_o.status = RSP_OKAY;
      end
    end

    mf_sb_done_o = '0;
    if (srv_step_i && srv_store_i) begin
      mf_sb_done_o.valid  = 1'b1;
      mf_sb_done_o.idx    = srv_target_i.sb_idx;
      mf_sb_done_o.thread = srv_target_i.thread;
      mf_sb_done_o.err    = srv_err_i;
    end
  end

  always_comb begin
    mf_perf_o = '0;
    if ((mf_cp_rsp_valid_o && (mf_cp_rsp_o.status != RSP_ERROR)
         && ((srv_target_i.kind == TGT_LOAD) || srv_zero_i)) || srv_merge_i) begin
      mf_perf_o[0].valid  = 1'b1;
      mf_perf_o[0].kind   = srv_merge_i ? PERF_STORE : srv_zero_i ? PERF_ZERO : PERF_LOAD;
      mf_perf_o[0].src    = PERF_SRC_LBUF;
      mf_perf_o[0].mshr   = srv_idx_i;
      mf_perf_o[0].thread = srv_target_i.thread;
      mf_perf_o[0].tag    = srv_target_i.tag;
      mf_perf_o[0].addr   = {srv_line_i, srv_target_i.word};
      mf_perf_o[0].be     = srv_target_i.be;
      mf_perf_o[0].rdata  = srv_word_i;
      mf_perf_o[0].wdata  = srv_merge_i ? srv_target_i.data : '0;
    end
  end

  always_comb begin
    mf_regs_err_o     = '0;
    mf_regs_err_o.src = AgentId;
    if (srv_step_i && srv_store_i && srv_err_i) begin
      mf_regs_err_o.valid = 1'b1;
      mf_regs_err_o.kind  = ERR_STORE_DROP;
      mf_regs_err_o.addr  = {srv_line_i, srv_target_i.word, 3'b000};
    end
  end

  // Count the cycles a line-buffer response waits for the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q   <= '0;
      rsp_urgent_q <= 1'b0;
    end else begin
      if (!srv_valid_i || srv_store_i || srv_atomic_i || srv_maint_i || cp_mf_rsp_ready_i) begin
        rsp_wait_q   <= '0;
        rsp_urgent_q <= 1'b0;
      end else begin
        if (rsp_wait_q != WaitW'(WaitLimit)) begin
          rsp_wait_q <= rsp_wait_q + 1'b1;
        end
        rsp_urgent_q <= rsp_wait_q >= WaitW'(WaitLimit - 1);
      end
    end
  end

  assign mf_tp_rsp_urgent_o = rsp_urgent_q;

endmodule
