// Install claims harness with an idle install

module tsd_mshr_claims_idle_formal
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned ClaimLimit = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Inputs shared by both copies
    input tp_pass_t                       s2_pass_i,
    input logic          [ LineAddrW-1:0] s2_line_i,
    input logic          [     MshrW-1:0] s2_mshr_idx_i,
    input tp_cp_result_t                  cp_result_i,
    input tp_sb_result_t                  sb_result_i,
    input logic                           alloc_new_i,
    input logic          [QueueSlots-1:0] blocked_i,
    input l1_install_t                    install_i,

    // Install fields of the second copy while no install is valid
    input logic [    MshrW-1:0] idle_idx_i,
    input logic [LineAddrW-1:0] idle_line_i
);

  logic                         first_q = 1'b1;
  l1_install_t                  install_idle;
  logic                         block_first;
  logic                         block_idle;
  logic        [QueueSlots-1:0] cp_wake_first;
  logic        [QueueSlots-1:0] cp_wake_idle;
  logic        [ SbEntries-1:0] sb_wake_first;
  logic        [ SbEntries-1:0] sb_wake_idle;

  // Start both copies from reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Give the second copy other install fields while the install is not valid
  always_comb begin
    install_idle = install_i;
    if (!install_i.valid) begin
      install_idle.idx  = idle_idx_i;
      install_idle.line = idle_line_i;
    end
  end

  tsd_mshr_claims #(
      .ClaimLimit(ClaimLimit)
  ) u_first (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s2_pass_i        (s2_pass_i),
      .s2_line_i        (s2_line_i),
      .s2_mshr_idx_i    (s2_mshr_idx_i),
      .tp_cp_result_s2_i(cp_result_i),
      .tp_sb_result_s2_i(sb_result_i),
      .s2_alloc_new_i   (alloc_new_i),
      .cp_cl_blocked_i  (blocked_i),
      .mf_cl_install_i  (install_i),
      .cl_tp_block_s2_o (block_first),
      .cl_cp_wake_o     (cp_wake_first),
      .cl_sb_wake_o     (sb_wake_first)
  );

  tsd_mshr_claims #(
      .ClaimLimit(ClaimLimit)
  ) u_idle (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s2_pass_i        (s2_pass_i),
      .s2_line_i        (s2_line_i),
      .s2_mshr_idx_i    (s2_mshr_idx_i),
      .tp_cp_result_s2_i(cp_result_i),
      .tp_sb_result_s2_i(sb_result_i),
      .s2_alloc_new_i   (alloc_new_i),
      .cp_cl_blocked_i  (blocked_i),
      .mf_cl_install_i  (install_idle),
      .cl_tp_block_s2_o (block_idle),
      .cl_cp_wake_o     (cp_wake_idle),
      .cl_sb_wake_o     (sb_wake_idle)
  );

  // Check that both copies hold the same state and drive the same outputs
  always_comb begin
    if (rst_ni) begin
      assert (u_first.holder_q == u_idle.holder_q);
      assert (u_first.timer_q == u_idle.timer_q);
      assert (u_first.line_q == u_idle.line_q);
      assert (u_first.member_q == u_idle.member_q);
      assert (u_first.older_q == u_idle.older_q);
      assert (u_first.kept_q == u_idle.kept_q);
      assert (u_first.kept_line_q == u_idle.kept_line_q);
      assert (u_first.wake_q == u_idle.wake_q);
      assert (block_first == block_idle);
      assert (cp_wake_first == cp_wake_idle);
      assert (sb_wake_first == sb_wake_idle);
    end
  end

endmodule
