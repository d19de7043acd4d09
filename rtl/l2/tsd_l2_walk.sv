// L2 bank maintenance walk

module tsd_l2_walk
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Maintenance engine
    input  maint_req_t regs_walk_maint_i,
    output logic       walk_regs_done_o,

    // Lookup pipeline
    input  logic          lookup_walk_slot_busy_i,
    input  logic          tags_walk_sweep_i,
    output l2_walk_pass_t walk_lookup_pass_o,
    output maint_op_e     walk_lookup_op_o,
    input  l2_walk_pass_t lookup_walk_retry_i,
    input  logic          lookup_walk_busy_i,

    // MSHR file
    input l2_hold_t [L2Mshrs-1:0] mshr_walk_hold_i
);

  localparam logic [L2WalkPosW-1:0] LastPos = '1;

  logic                       active_q;
  logic                       issued_q;
  maint_op_e                  op_q;
  logic      [L2WalkPosW-1:0] next_q;
  logic                       done_q;

  logic                       start;
  logic                       issue;
  logic                       mshrs_busy;
  logic                       finish;

  assign start = regs_walk_maint_i.start && !regs_walk_maint_i.one_line;

  // Find MSHRs the walk still owns
  always_comb begin
    mshrs_busy = 1'b0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (mshr_walk_hold_i[m].valid && mshr_walk_hold_i[m].walk) begin
        mshrs_busy = 1'b1;
      end
    end
  end

  // Issue one way into each free tag-read slot
  assign issue = active_q && !issued_q && !lookup_walk_slot_busy_i && !tags_walk_sweep_i &&
                 !lookup_walk_retry_i.valid;

  always_comb begin
    walk_lookup_pass_o       = '0;
    walk_lookup_pass_o.valid = issue;
    walk_lookup_pass_o.set   = next_q[L2WayW+:L2SetW];
    walk_lookup_pass_o.way   = next_q[L2WayW-1:0];
  end

  assign walk_lookup_op_o = op_q;

  // Finish once every position has acted and every MSHR the walk took is free
  assign finish = active_q && issued_q && !lookup_walk_busy_i && !mshrs_busy;

  // Step the position, going back to a pass that must retry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      issued_q <= 1'b0;
      op_q     <= MAINT_INVALIDATE;
      next_q   <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= finish;
      if (start) begin
        active_q <= 1'b1;
        issued_q <= 1'b0;
        op_q     <= regs_walk_maint_i.op;
        next_q   <= '0;
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (lookup_walk_retry_i.valid) begin
        issued_q <= 1'b0;
        next_q   <= {lookup_walk_retry_i.set, lookup_walk_retry_i.way};
      end else if (issue) begin
        next_q <= next_q + 1'b1;
        if (next_q == LastPos) begin
          issued_q <= 1'b1;
        end
      end
    end
  end

  assign walk_regs_done_o = done_q;

  logic unused_maint;
  assign unused_maint = ^regs_walk_maint_i.line;

endmodule
