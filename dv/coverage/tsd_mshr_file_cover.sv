// MSHR file cover points

// One collector for every instance, since the coverage writer keeps the bins of a covergroup
// of one module instance only
package tsd_mshr_file_cover_pkg;
  import tsd_l1_pkg::*;

  typedef enum logic [2:0] {
    TARGETS_NONE  = 3'd0,
    TARGETS_ONE   = 3'd1,
    TARGETS_TWO   = 3'd2,
    TARGETS_THREE = 3'd3,
    TARGETS_FOUR  = 3'd4
  } targets_e;

  localparam int unsigned MshrPhases = 7;

  class collector;
    // Phases, and a reset in each
    covergroup cg_mshr_phase with function sample(logic [MshrPhases-1:0] phases,
                                                  logic [MshrPhases-1:0] phases_before,
                                                  logic active, logic reset_now);
      phase_wait: coverpoint phases[MPH_WAIT] iff (active) {bins seen = {1'b1};}
      phase_bcast: coverpoint phases[MPH_BCAST] iff (active) {bins seen = {1'b1};}
      phase_ordered: coverpoint phases[MPH_ORDERED] iff (active) {bins seen = {1'b1};}
      phase_snarf: coverpoint phases[MPH_SNARF] iff (active) {bins seen = {1'b1};}
      phase_serve: coverpoint phases[MPH_SERVE] iff (active) {bins seen = {1'b1};}
      phase_install: coverpoint phases[MPH_INSTALL] iff (active) {bins seen = {1'b1};}
      reset_in_wait: coverpoint phases_before[MPH_WAIT] iff (reset_now) {bins seen = {1'b1};}
      reset_in_bcast: coverpoint phases_before[MPH_BCAST] iff (reset_now) {bins seen = {1'b1};}
      reset_in_ordered: coverpoint phases_before[MPH_ORDERED] iff (reset_now) {
        bins seen = {1'b1};
      }
      reset_in_snarf: coverpoint phases_before[MPH_SNARF] iff (reset_now) {bins seen = {1'b1};}
      reset_in_serve: coverpoint phases_before[MPH_SERVE] iff (reset_now) {bins seen = {1'b1};}
      reset_in_install: coverpoint phases_before[MPH_INSTALL] iff (reset_now) {
        bins seen = {1'b1};
      }
    endgroup

    // Target kinds at allocation and at merge
    covergroup cg_mshr_target with function sample(target_kind_e kind, logic fresh,
                                                   logic merged_into);
      allocated: coverpoint kind iff (fresh) {
        bins load = {TGT_LOAD};
        bins store = {TGT_STORE};
        bins amo = {TGT_AMO};
        bins lr = {TGT_LR};
        bins sc = {TGT_SC};
        bins cbo = {TGT_CBO};
        bins maint = {TGT_MAINT};
      }
      merged: coverpoint kind iff (merged_into) {
        bins load = {TGT_LOAD};
        bins store = {TGT_STORE};
      }
    endgroup

    // Fill errors by the number of targets waiting
    covergroup cg_mshr_error with function sample(targets_e error_targets);
      targets: coverpoint error_targets iff (error_targets != TARGETS_NONE) {
        bins one = {TARGETS_ONE};
        bins two = {TARGETS_TWO};
        bins three = {TARGETS_THREE};
        bins four = {TARGETS_FOUR};
      }
    endgroup

    function new();
      cg_mshr_phase = new;
      cg_mshr_target = new;
      cg_mshr_error = new;
    endfunction
  endclass

  collector collect = new;

endpackage

module tsd_mshr_file_cover
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_mshr_file_cover_pkg::*;
#(
  parameter int unsigned CountW = 3
) (
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                              clk_i,
  input logic                                              rst_ni,
  input mshr_entry_t  [Mshrs-1:0]                          entry_i,
  input logic         [Mshrs-1:0][CountW-1:0]              count_i,
  input mshr_target_t [Mshrs-1:0][MshrTargets-1:0]         target_i,
  input logic         [Mshrs-1:0]                          merge_i,
  input l1_alloc_t                                         alloc_i,
  input logic         [Mshrs-1:0]                          notice_clear_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic        [MshrPhases-1:0] phase_seen;
  logic        [MshrPhases-1:0] phase_seen_q;
  logic                         rst_q;
  logic                         reset_now;
  logic                         all_busy;
  logic                         four_threads;
  logic                         request_upgraded;
  logic                         upgrade_after_fill;
  logic                         snarf_store;
  logic                         snarf_loads_only;
  logic                         snarf_error;
  logic                         notice_sent;
  logic                         notice_cleared;
  logic        [Mshrs-1:0]      snarfed_q;
  logic        [Mshrs-1:0]      stored_q;
  mshr_entry_t [Mshrs-1:0]      entry_q;
  targets_e                     error_targets;

  // Gather the phases, full file and target mixes of this cycle
  always_comb begin
    phase_seen         = '0;
    all_busy           = 1'b1;
    four_threads       = 1'b0;
    request_upgraded   = 1'b0;
    upgrade_after_fill = 1'b0;
    snarf_store        = 1'b0;
    snarf_loads_only   = 1'b0;
    snarf_error        = 1'b0;
    notice_sent        = 1'b0;
    notice_cleared     = 1'b0;
    error_targets      = TARGETS_NONE;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      logic [ThreadsPerCore-1:0] threads;
      if (entry_i[i].valid) begin
        phase_seen[entry_i[i].phase] = 1'b1;
      end else begin
        all_busy = 1'b0;
      end

      threads = '0;
      for (int unsigned t = 0; t < MshrTargets; t++) begin
        if (CountW'(t) < count_i[i]) begin
          threads[target_i[i][t].thread] = 1'b1;
        end
      end
      if (entry_i[i].valid && (threads == '1)) begin
        four_threads = 1'b1;
      end

      if (entry_i[i].valid && entry_q[i].valid && (entry_q[i].line == entry_i[i].line)) begin
        if ((entry_q[i].req == MREQ_SHARED) && (entry_i[i].req == MREQ_UNIQUE)
            && (entry_i[i].phase == MPH_WAIT)) begin
          request_upgraded = 1'b1;
        end
        if ((entry_q[i].req == MREQ_SHARED) && (entry_i[i].req == MREQ_UPGRADE)) begin
          upgrade_after_fill = 1'b1;
        end
      end

      if (entry_i[i].valid && (entry_i[i].phase == MPH_SERVE) && snarfed_q[i]) begin
        if (stored_q[i]) begin
          snarf_store = 1'b1;
        end else begin
          snarf_loads_only = 1'b1;
        end
        if (entry_i[i].err) begin
          snarf_error = 1'b1;
        end
      end

      if (entry_i[i].valid && (entry_i[i].phase == MPH_SERVE) && entry_i[i].err) begin
        error_targets = targets_e'(count_i[i]);
      end

      if (entry_i[i].valid && entry_i[i].notice_valid && (entry_i[i].phase == MPH_BCAST)) begin
        notice_sent = 1'b1;
      end
      if (notice_clear_i[i] && entry_i[i].valid && entry_i[i].notice_valid) begin
        notice_cleared = 1'b1;
      end
    end
  end

  // Remember snarfs and stores of each entry, and the phases before a reset
  always_ff @(posedge clk_i) begin
    entry_q      <= entry_i;
    phase_seen_q <= phase_seen;
    rst_q        <= rst_ni;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (!entry_i[i].valid) begin
        snarfed_q[i] <= 1'b0;
        stored_q[i]  <= 1'b0;
      end else begin
        if (entry_i[i].phase == MPH_SNARF) begin
          snarfed_q[i] <= 1'b1;
        end
        if (merge_i[i] && (alloc_i.target.kind == TGT_STORE) && snarfed_q[i]) begin
          stored_q[i] <= 1'b1;
        end
      end
    end
  end

  assign reset_now = !rst_ni && rst_q;

  // Sample the covergroups of the shared collector
  always @(posedge clk_i) begin
    if (rst_ni || reset_now) begin
      collect.cg_mshr_phase.sample(phase_seen, phase_seen_q, rst_ni, reset_now);
    end
    if (rst_ni && alloc_i.valid) begin
      collect.cg_mshr_target.sample(alloc_i.target.kind, !alloc_i.merge, alloc_i.merge);
    end
    if (rst_ni && (error_targets != TARGETS_NONE)) begin
      collect.cg_mshr_error.sample(error_targets);
    end
  end

  all_mshrs_busy: cover property (@(posedge clk_i) rst_ni && all_busy);
  four_targets_four_threads: cover property (@(posedge clk_i) rst_ni && four_threads);
  request_change_before_grant: cover property (@(posedge clk_i) rst_ni && request_upgraded);
  upgrade_after_shared_fill: cover property (@(posedge clk_i) rst_ni && upgrade_after_fill);
  snarf_with_later_store: cover property (@(posedge clk_i) rst_ni && snarf_store);
  snarf_without_store: cover property (@(posedge clk_i) rst_ni && snarf_loads_only);
  snarf_with_error: cover property (@(posedge clk_i) rst_ni && snarf_error);

  // Clean-eviction notices on the bus, and cleared by a miss to their line before the grant
  notice_on_bus: cover property (@(posedge clk_i) rst_ni && notice_sent);
  notice_cleared_before_grant: cover property (@(posedge clk_i) rst_ni && notice_cleared);

endmodule
