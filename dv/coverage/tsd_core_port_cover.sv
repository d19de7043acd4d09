// Core port cover points

// One collector for every instance, since the coverage writer keeps the bins of a covergroup
// of one module instance only
package tsd_core_port_cover_pkg;
  import tsd_pkg::*;

  typedef enum logic [1:0] {
    SIZE_OTHER = 2'd0,
    SIZE_WORD  = 2'd1,
    SIZE_DOUBLE = 2'd2
  } size_e;

  class collector;
    // Accepted requests by kind, AMO function and size
    covergroup cg_request with function sample(core_op_e op, amo_fn_e amo_fn, size_e size,
                                               logic well_formed);
      operation: coverpoint op iff (well_formed) {
        bins load = {OP_LOAD};
        bins store = {OP_STORE};
        bins lr = {OP_LR};
        bins sc = {OP_SC};
        bins amo = {OP_AMO};
        bins cbo_clean = {OP_CBO_CLEAN};
        bins cbo_flush = {OP_CBO_FLUSH};
        bins cbo_inval = {OP_CBO_INVAL};
        bins cbo_zero = {OP_CBO_ZERO};
        bins fence = {OP_FENCE};
      }
      amo_function: coverpoint amo_fn iff (well_formed && (op == OP_AMO)) {
        bins swap = {AMO_SWAP};
        bins add = {AMO_ADD};
        bins bit_xor = {AMO_XOR};
        bins bit_and = {AMO_AND};
        bins bit_or = {AMO_OR};
        bins min = {AMO_MIN};
        bins max = {AMO_MAX};
        bins minu = {AMO_MINU};
        bins maxu = {AMO_MAXU};
      }
      amo_size: coverpoint size iff (well_formed && (op == OP_AMO)) {
        bins word = {SIZE_WORD};
        bins double = {SIZE_DOUBLE};
      }
      amo_function_x_size: cross amo_function, amo_size;
      malformed: coverpoint op iff (!well_formed) {
        bins load = {OP_LOAD};
        bins store = {OP_STORE};
        bins lr = {OP_LR};
        bins sc = {OP_SC};
        bins amo = {OP_AMO};
      }
    endgroup

    function new();
      cg_request = new;
    endfunction
  endclass

  collector collect = new;

endpackage

module tsd_core_port_cover
  import tsd_pkg::*;
  import tsd_core_port_cover_pkg::*;
(
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      accept_i,
  input core_req_t                 core_l1_req_i,
  input logic                      req_well_formed_i,
  input logic [ThreadsPerCore-1:0] sb_cp_empty_i,
  input logic [ThreadsPerCore-1:0] sb_cp_sync_pending_i,
  input logic                      store_held_i,
  input logic                      fence_sticky_error_i,
  input logic                      release_sticky_error_i,
  input logic                      bypass_held_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  size_e                     size;
  logic                      accepted;
  logic                      first_cycle_q;
  logic                      rst_q;
  logic [ThreadsPerCore-1:0] last_release_q;

  assign size = (core_l1_req_i.be == 8'hff) ? SIZE_DOUBLE
              : ((core_l1_req_i.be == 8'h0f) || (core_l1_req_i.be == 8'hf0)) ? SIZE_WORD
              : SIZE_OTHER;
  assign accepted = rst_ni && accept_i;

  // Mark the first cycle out of reset
  always_ff @(posedge clk_i) begin
    rst_q         <= rst_ni;
    first_cycle_q <= rst_ni && !rst_q;
  end

  // Remember whether each thread's last accepted request was a release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_release_q <= '0;
    end else if (accepted) begin
      last_release_q[core_l1_req_i.thread] <= core_l1_req_i.rl;
    end
  end

  // Sample the covergroup of the shared collector
  always @(posedge clk_i) begin
    if (accepted) begin
      collect.cg_request.sample(core_l1_req_i.op, core_l1_req_i.amo_fn, size, req_well_formed_i);
    end
  end

  // Ordering
  order_aq: cover property (@(posedge clk_i) accepted && req_well_formed_i && core_l1_req_i.aq
                           && !core_l1_req_i.rl);
  order_rl: cover property (@(posedge clk_i) accepted && req_well_formed_i && core_l1_req_i.rl
                           && !core_l1_req_i.aq);
  order_aq_after_rl: cover property (@(posedge clk_i) accepted && req_well_formed_i
                                    && core_l1_req_i.aq
                                    && sb_cp_sync_pending_i[core_l1_req_i.thread]);
  order_aq_behind_rl: cover property (@(posedge clk_i) accepted && req_well_formed_i
                                     && core_l1_req_i.aq
                                     && last_release_q[core_l1_req_i.thread]);
  order_store_held_by_older: cover property (@(posedge clk_i) accepted && store_held_i);
  bypass_held_by_same_line: cover property (@(posedge clk_i) rst_ni && bypass_held_i);
  order_amo_after_buffered_store: cover property (@(posedge clk_i) accepted && req_well_formed_i
                                                 && (core_l1_req_i.op == OP_AMO)
                                                 && !sb_cp_empty_i[core_l1_req_i.thread]);

  // Sticky store errors and the first request after reset
  sticky_error_on_fence_or_sync: cover property (@(posedge clk_i) rst_ni && fence_sticky_error_i);
  sticky_error_on_release: cover property (@(posedge clk_i) rst_ni && release_sticky_error_i);
  request_in_first_cycle: cover property (@(posedge clk_i) accepted && first_cycle_q);

endmodule
