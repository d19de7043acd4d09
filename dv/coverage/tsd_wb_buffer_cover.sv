// Writeback buffer cover points

// One collector for every instance, since the coverage writer keeps the bins of a covergroup
// of one module instance only
package tsd_wb_buffer_cover_pkg;
  import tsd_pkg::*;

  class collector;
    // Another agent's command committed on a victim that still owns its line
    covergroup cg_victim_commit with function sample(bus_cmd_e cmd, logic victim_commit);
      command: coverpoint cmd iff (victim_commit) {
        bins read_shared_supplied = {CMD_READ_SHARED};
        bins read_unique_given = {CMD_READ_UNIQUE};
        bins clean_shared_given = {CMD_CLEAN_SHARED};
        bins clean_invalid_given = {CMD_CLEAN_INVALID};
        bins upgrade_cancelled = {CMD_UPGRADE};
        bins make_unique_cancelled = {CMD_MAKE_UNIQUE};
        bins make_invalid_cancelled = {CMD_MAKE_INVALID};
      }
    endgroup

    function new();
      cg_victim_commit = new;
    endfunction
  endclass

  collector collect = new;

endpackage

module tsd_wb_buffer_cover
  import tsd_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_wb_buffer_cover_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                       clk_i,
  input logic                       rst_ni,
  input wb_entry_t  [WbEntries-1:0] ent_q_i,
  input bus_commit_t                bus_l1_commit_i,
  input bus_snoop_t                 sp_h4_snoop_s1_i,
  input wb_snoop_t                  wb_sp_match_s1_o
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic all_victims_busy;
  logic victim_commit;
  logic own_writeback_killed;
  logic ordered_victim_match;
  logic other_s1;

  assign other_s1 = sp_h4_snoop_s1_i.valid && (sp_h4_snoop_s1_i.src != AgentId);

  // Find victims that another agent's command or this cache's own kill reaches
  always_comb begin
    all_victims_busy     = 1'b1;
    victim_commit        = 1'b0;
    own_writeback_killed = 1'b0;
    ordered_victim_match = 1'b0;
    for (int unsigned v = 0; v < WbVictims; v++) begin
      if (!ent_q_i[v].valid) begin
        all_victims_busy = 1'b0;
      end
      if (ent_q_i[v].valid && bus_l1_commit_i.valid && !bus_l1_commit_i.killed
          && (bus_l1_commit_i.src != AgentId) && (bus_l1_commit_i.line == ent_q_i[v].line)
          && (ent_q_i[v].phase == VPH_WAIT)) begin
        victim_commit = 1'b1;
      end
      if (ent_q_i[v].valid && bus_l1_commit_i.valid && bus_l1_commit_i.killed
          && (bus_l1_commit_i.src == AgentId)
          && (bus_l1_commit_i.src_tag == SrcTagW'(SrcTagWbBase + v))
          && (ent_q_i[v].phase == VPH_BCAST) && (bus_l1_commit_i.tid == ent_q_i[v].tid)) begin
        own_writeback_killed = 1'b1;
      end
      if (ent_q_i[v].valid && sp_h4_snoop_s1_i.valid
          && (ent_q_i[v].line == sp_h4_snoop_s1_i.line) && (ent_q_i[v].phase == VPH_ORDERED)) begin
        ordered_victim_match = 1'b1;
      end
    end
  end

  // Sample the covergroup of the shared collector
  always @(posedge clk_i) begin
    if (rst_ni && victim_commit) begin
      collect.cg_victim_commit.sample(bus_l1_commit_i.cmd, 1'b1);
    end
  end

  all_victims_busy_seen: cover property (@(posedge clk_i) rst_ni && all_victims_busy);
  writeback_killed_and_retried: cover property (@(posedge clk_i) rst_ni && own_writeback_killed);
  ordered_victim_kills_other: cover property (@(posedge clk_i) rst_ni && ordered_victim_match
                                             && other_s1 && wb_sp_match_s1_o.kill);
  ordered_victim_kills_own: cover property (@(posedge clk_i) rst_ni && ordered_victim_match
                                           && !other_s1 && wb_sp_match_s1_o.kill);

endmodule
