// Snoop pipeline cover points

`include "tsd_cover_bins.svh"

// One collector for every instance, since the coverage writer keeps the bins of a covergroup
// of one module instance only
package tsd_snoop_pipe_cover_pkg;
  import tsd_pkg::*;

  class collector;
    // Line state x snoop command, answered for another agent
    covergroup cg_snoop_answer with function sample(line_state_e state_s1, bus_cmd_e cmd,
                                                    logic other_s1);
      state: coverpoint state_s1 iff (other_s1) {
        `TSD_LINE_STATE_BINS
      }
      command: coverpoint cmd iff (other_s1) {
        `TSD_SNOOP_COMMAND_BINS
      }
      state_x_command: cross state, command;
    endgroup

    // Line state x committed command of another agent
    covergroup cg_snoop_commit with function sample(line_state_e state_s4, bus_cmd_e cmd,
                                                    logic other_commit_s4);
      state: coverpoint state_s4 iff (other_commit_s4) {
        bins ls_s = {LS_S};
        bins ls_e = {LS_E};
        bins ls_o = {LS_O};
        bins ls_m = {LS_M};
        bins ls_upg_s = {LS_UPG_S};
        bins ls_upg_o = {LS_UPG_O};
      }
      command: coverpoint cmd iff (other_commit_s4) {
        `TSD_SNOOP_COMMAND_BINS
      }
      state_x_command: cross state, command;
    endgroup

    // Window kill of every command of another agent
    covergroup cg_window_kill with function sample(bus_cmd_e cmd, logic window_kill);
      command: coverpoint cmd iff (window_kill) {
        `TSD_SNOOP_COMMAND_BINS
      }
    endgroup

    function new();
      cg_snoop_answer = new;
      cg_snoop_commit = new;
      cg_window_kill = new;
    endfunction
  endclass

  collector collect = new;

endpackage

module tsd_snoop_pipe_cover
  import tsd_pkg::*;
  import tsd_snoop_pipe_cover_pkg::*;
(
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic        clk_i,
  input logic        rst_ni,
  input bus_snoop_t  snoop_s1_i,
  input logic        own_s1_i,
  input logic        hit_s1_i,
  input line_state_e hit_state_s1_i,
  input logic        mshr_kill_s1_i,
  input logic        wb_kill_s1_i,
  input logic        window_kill_s1_i,
  input logic        s2_valid_i,
  input logic        s2_kill_i,
  input logic        s2_supply_i,
  input logic        supply_busy_s2_i,
  input bus_commit_t bus_l1_commit_i,
  input logic        commit_hit_s4_i,
  input bus_sresp_t  l1_bus_sresp_o
  /* verilator lint_on UNUSEDSIGNAL */
);

  line_state_e state_s1;
  logic        other_s1;
  logic        copy_kill_s1;
  logic        own_upgrade_kill_s1;
  logic [2:0]  latched_reasons_s1;
  line_state_e state_s2_q;
  line_state_e state_s3_q;
  line_state_e state_s4_q;
  logic [2:0]  reasons_s2_q;
  logic [2:0]  other_q;
  logic        other_commit_s4;

  assign state_s1  = hit_s1_i ? hit_state_s1_i : LS_I;
  assign other_s1  = rst_ni && snoop_s1_i.valid && !own_s1_i;

  // Split the stage 1 kill into its conditions
  assign copy_kill_s1        = hit_s1_i && ((hit_state_s1_i == LS_COPY_O)
                                            || (hit_state_s1_i == LS_COPY_I));
  assign own_upgrade_kill_s1 = own_s1_i && (snoop_s1_i.cmd == CMD_UPGRADE)
                            && !(hit_s1_i && ((hit_state_s1_i == LS_UPG_S)
                                              || (hit_state_s1_i == LS_UPG_O)));
  assign latched_reasons_s1  = 3'(mshr_kill_s1_i) + 3'(wb_kill_s1_i) + 3'(window_kill_s1_i)
                            + 3'(copy_kill_s1) + 3'(own_upgrade_kill_s1);

  // Carry the stage 1 state to the commit
  always_ff @(posedge clk_i) begin
    state_s2_q   <= state_s1;
    state_s3_q   <= state_s2_q;
    state_s4_q   <= state_s3_q;
    reasons_s2_q <= snoop_s1_i.valid ? latched_reasons_s1 : 3'd0;
    other_q      <= {other_q[1:0], other_s1};
  end

  assign other_commit_s4 = rst_ni && commit_hit_s4_i && other_q[2];

  // Sample the covergroups of the shared collector
  always @(posedge clk_i) begin
    if (other_s1) begin
      collect.cg_snoop_answer.sample(state_s1, snoop_s1_i.cmd, 1'b1);
    end
    if (other_commit_s4) begin
      collect.cg_snoop_commit.sample(state_s4_q, bus_l1_commit_i.cmd, 1'b1);
    end
    if (other_s1 && window_kill_s1_i) begin
      collect.cg_window_kill.sample(snoop_s1_i.cmd, 1'b1);
    end
  end

  // Kill conditions, each alone
  kill_mshr_alone: cover property (@(posedge clk_i) rst_ni && snoop_s1_i.valid
                                  && mshr_kill_s1_i && (latched_reasons_s1 == 3'd1));
  kill_wb_alone: cover property (@(posedge clk_i) rst_ni && snoop_s1_i.valid
                                && wb_kill_s1_i && (latched_reasons_s1 == 3'd1));
  kill_window_alone: cover property (@(posedge clk_i) rst_ni && snoop_s1_i.valid
                                    && window_kill_s1_i && (latched_reasons_s1 == 3'd1));
  kill_copy_alone: cover property (@(posedge clk_i) rst_ni && snoop_s1_i.valid
                                  && copy_kill_s1 && (latched_reasons_s1 == 3'd1));
  kill_own_upgrade_alone: cover property (@(posedge clk_i) rst_ni && snoop_s1_i.valid
                                         && own_upgrade_kill_s1 && (latched_reasons_s1 == 3'd1));
  kill_supply_busy_alone: cover property (@(posedge clk_i) rst_ni && s2_valid_i && !s2_kill_i
                                         && s2_supply_i && supply_busy_s2_i);

  // Answer of an MSHR that takes the response if it commits
  snarf_answer: cover property (@(posedge clk_i) rst_ni && l1_bus_sresp_o.valid
                               && l1_bus_sresp_o.snarf);

  // Two conditions in one answer
  kill_two_reasons: cover property (@(posedge clk_i) rst_ni && s2_valid_i
                                   && ((reasons_s2_q >= 3'd2)
                                       || (s2_kill_i && s2_supply_i && supply_busy_s2_i)));

endmodule
