// L1 maintenance walker

module tsd_l1_maint
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Maintenance sequencer
    input  maint_req_t regs_mt_req_i,
    output logic       mt_regs_done_o,

    // Pass source in S0 of the tag pipeline
    output tp_pass_t mt_tp_pass_o,
    output logic     mt_tp_urgent_o,
    input  logic     tp_mt_issue_i,

    // S2 outcome of each maintenance pass
    input logic                   tp_mt_result_valid_i,
    input logic                   tp_mt_result_replay_i,
    input logic                   tp_mt_result_mshr_i,
    input logic                   tp_mt_result_target_i,
    input logic [IndexW+WayW-1:0] tp_mt_result_pos_i,

    // End of a CBO that a maintenance pass handed to the MSHR file
    input logic mf_mt_done_i,

    // Results that count in the MSHR waiter order
    output logic mt_wt_result_valid_o,
    output logic mt_wt_result_refused_o,
    output logic mt_wt_result_finished_o
);

  localparam int unsigned PosW = IndexW + WayW;
  localparam int unsigned Positions = Sets * Ways;
  localparam int unsigned WaitLimit = 8;
  localparam int unsigned WaitW = 4;
  localparam int unsigned FlightW = 2;
  localparam int unsigned OpenW = MshrW + 1;

  logic                     busy_q;
  core_op_e                 op_q;
  logic                     one_line_q;
  logic     [LineAddrW-1:0] line_q;
  logic     [       PosW:0] pos_q;
  logic     [       PosW:0] pos_d;
  logic     [  FlightW-1:0] flight_q;
  logic     [  FlightW-1:0] stale_q;
  logic                     current;
  logic     [    OpenW-1:0] open_q;
  logic     [    WaitW-1:0] wait_q;
  logic                     issued_all;
  logic                     rewind;
  logic                     finish;
  core_op_e                 start_op;

  // Map the operation onto the CBO the pipeline knows
  always_comb begin
    unique case (regs_mt_req_i.op)
      MAINT_CLEAN: start_op = OP_CBO_CLEAN;
      MAINT_FLUSH: start_op = OP_CBO_FLUSH;
      default:     start_op = OP_CBO_INVAL;
    endcase
  end

  assign issued_all = one_line_q ? (pos_q != '0) : (32'(pos_q) == Positions);

  // Go back to a replayed position. Later passes in flight are issued again from there, so
  // their own results are stale and ignored.
  assign current = tp_mt_result_valid_i && (stale_q == '0);
  assign rewind  = busy_q && current && tp_mt_result_replay_i
                && (one_line_q || ({1'b0, tp_mt_result_pos_i} < pos_q));

  always_comb begin
    pos_d = pos_q;
    if (rewind) begin
      pos_d = one_line_q ? '0 : {1'b0, tp_mt_result_pos_i};
    end else if (tp_mt_issue_i) begin
      pos_d = pos_q + 1'b1;
    end
  end

  // End once every position has passed S2 and every CBO handed on has finished
  assign finish = busy_q && issued_all && !tp_mt_issue_i && (flight_q == '0) && (open_q == '0);

  // Operation state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      op_q       <= OP_CBO_INVAL;
      one_line_q <= 1'b0;
      line_q     <= '0;
      pos_q      <= '0;
    end else if (regs_mt_req_i.start) begin
      busy_q     <= 1'b1;
      op_q       <= start_op;
      one_line_q <= regs_mt_req_i.one_line;
      line_q     <= regs_mt_req_i.line;
      pos_q      <= '0;
    end else if (busy_q) begin
      busy_q <= !finish;
      pos_q  <= pos_d;
    end
  end

  // Count passes between S0 and S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else if (tp_mt_issue_i || tp_mt_result_valid_i) begin
      flight_q <= flight_q + FlightW'(tp_mt_issue_i) - FlightW'(tp_mt_result_valid_i);
    end
  end

  // Count passes that were in flight behind a rewind. The pass issued in the rewind cycle is one
  // of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (rewind) begin
      stale_q <= flight_q - FlightW'(1) + FlightW'(tp_mt_issue_i);
    end else if (tp_mt_result_valid_i && (stale_q != '0)) begin
      stale_q <= stale_q - FlightW'(1);
    end
  end

  // Count CBOs in the MSHR file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if ((tp_mt_result_valid_i && tp_mt_result_target_i) || mf_mt_done_i) begin
      open_q <= open_q + OpenW'(tp_mt_result_valid_i && tp_mt_result_target_i)
              - OpenW'(mf_mt_done_i);
    end
  end

  // Raise the priority of a pass that keeps losing S0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!mt_tp_pass_o.valid || tp_mt_issue_i) begin
      wait_q <= '0;
    end else if (wait_q != WaitW'(WaitLimit)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Build the pass of the current position, or of the one line
  always_comb begin
    mt_tp_pass_o       = '0;
    mt_tp_pass_o.valid = busy_q && !issued_all;
    mt_tp_pass_o.kind  = PASS_MAINT;
    mt_tp_pass_o.op    = op_q;
    mt_tp_pass_o.walk  = !one_line_q;
    mt_tp_pass_o.way   = pos_q[WayW-1:0];
    mt_tp_pass_o.be    = '1;
    if (one_line_q) begin
      mt_tp_pass_o.word = {line_q, {WordSelW{1'b0}}};
    end else begin
      mt_tp_pass_o.word = {{TagW{1'b0}}, pos_q[WayW+:IndexW], {WordSelW{1'b0}}};
    end
  end

  assign mt_tp_urgent_o = wait_q == WaitW'(WaitLimit);
  assign mt_regs_done_o = finish;

  // Report current results to the MSHR waiter order
  assign mt_wt_result_valid_o    = busy_q && current;
  assign mt_wt_result_refused_o  = tp_mt_result_replay_i && tp_mt_result_mshr_i;
  assign mt_wt_result_finished_o = !tp_mt_result_replay_i;

endmodule
