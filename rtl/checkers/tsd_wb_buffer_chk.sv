// Writeback buffer checker

module tsd_wb_buffer_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  // A checker reads only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input l1_victim_t                             tp_wb_victim_s2_i,
  input logic                                   wb_tp_victim_ready_o,
  input bus_snoop_t                             sp_h4_snoop_s1_i,
  input wb_snoop_t                              wb_sp_match_s1_o,
  input supply_start_t                          sp_wb_supply_i,
  input logic                                   wb_sp_supply_busy_o,
  input bus_beat_t                              wb_h4_beat_o,
  input logic                                   h4_wb_beat_ready_i,
  input wb_entry_t [WbEntries-1:0]              ent_q_i,
  input wb_entry_t [WbEntries-1:0]              ent_d_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic dup_line;
  logic ordered_miss;
  logic own_on_ordered;
  logic job_lost;

  always_comb begin
    dup_line     = 1'b0;
    ordered_miss   = 1'b0;
    own_on_ordered = 1'b0;
    job_lost       = 1'b0;
    for (int a = 0; a < WbVictims; a++) begin
      for (int b = a + 1; b < WbVictims; b++) begin
        if (ent_q_i[a].valid && ent_q_i[b].valid && (ent_q_i[a].line == ent_q_i[b].line)) begin
          dup_line = 1'b1;
        end
      end
      if (ent_q_i[a].valid && (ent_q_i[a].phase == VPH_ORDERED) && sp_h4_snoop_s1_i.valid &&
          (sp_h4_snoop_s1_i.src != AgentId) && (sp_h4_snoop_s1_i.line == ent_q_i[a].line) &&
          !wb_sp_match_s1_o.kill) begin
        ordered_miss = 1'b1;
      end
      if (ent_q_i[a].valid && (ent_q_i[a].phase == VPH_ORDERED) && sp_h4_snoop_s1_i.valid &&
          (sp_h4_snoop_s1_i.src == AgentId) && (sp_h4_snoop_s1_i.cmd != CMD_WRITE_BACK) &&
          (sp_h4_snoop_s1_i.line == ent_q_i[a].line)) begin
        own_on_ordered = 1'b1;
      end
    end
    for (int e = 0; e < WbEntries; e++) begin
      if (ent_q_i[e].valid && ent_q_i[e].job && ent_d_i[e].job &&
          (ent_d_i[e].job_tid != ent_q_i[e].job_tid)) begin
        job_lost = 1'b1;
      end
    end
  end

  a_victim_when_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_wb_victim_s2_i.valid |-> wb_tp_victim_ready_o);

  a_one_entry_per_line: assert property (@(posedge clk_i) disable iff (!rst_ni) !dup_line);

  // An ordered WriteBack kills every other request to its line until its completion
  a_ordered_kills: assert property (@(posedge clk_i) disable iff (!rst_ni) !ordered_miss);

  // No request of this cache reaches the bus on the line of its own ordered WriteBack, because
  // a miss, CBO or walk pass waits for the entry and an eviction never picks a way with an MSHR
  a_no_own_request_on_ordered: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !own_on_ordered);

  a_supply_entry_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sp_wb_supply_i.valid |-> !wb_sp_supply_busy_o);

  a_one_job_per_entry: assert property (@(posedge clk_i) disable iff (!rst_ni) !job_lost);

  // Hold a beat until it is taken, and follow beat 0 with beat 1
  a_beat_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wb_h4_beat_o.valid && !h4_wb_beat_ready_i) |=> $stable(wb_h4_beat_o));

  a_beat_pair: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wb_h4_beat_o.valid && h4_wb_beat_ready_i && !wb_h4_beat_o.beat) |=>
      (wb_h4_beat_o.valid && wb_h4_beat_o.beat &&
       (wb_h4_beat_o.tid == $past(wb_h4_beat_o.tid))));

endmodule
