// Snoop pipeline checker

module tsd_snoop_pipe_chk
  import tsd_pkg::*;
  import tsd_l1_bus_pkg::*;
(
  // A checker reads only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic          clk_i,
  input logic          rst_ni,
  input bus_snoop_t    bus_l1_snoop_i,
  input bus_commit_t   bus_l1_commit_i,
  input bus_sresp_t    l1_bus_sresp_o,
  input supply_start_t sp_wb_supply_o,
  input logic          wb_sp_supply_busy_i,
  input logic          final_valid_i,
  input logic          s4_valid_i,
  input logic [TxnIdW-1:0] s4_tid_i,
  input logic          window_kill_s1_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  // Answer every broadcast exactly three cycles later
  property p_answer_at_t3;
    logic [TxnIdW-1:0] tid;
    @(posedge clk_i) disable iff (!rst_ni)
    (bus_l1_snoop_i.valid, tid = bus_l1_snoop_i.tid) |-> ##3
      (l1_bus_sresp_o.valid && (l1_bus_sresp_o.tid == tid));
  endproperty
  a_answer_at_t3: assert property (p_answer_at_t3);

  a_no_answer_without_broadcast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_bus_sresp_o.valid |-> $past(bus_l1_snoop_i.valid, 3));

  a_kill_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_bus_sresp_o.valid && l1_bus_sresp_o.kill) |->
      !(l1_bus_sresp_o.owner || l1_bus_sresp_o.shared));

  // Commits follow broadcast order, one cycle after the answer
  a_commit_in_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_l1_commit_i.valid |-> (s4_valid_i && (s4_tid_i == bus_l1_commit_i.tid)));

  // A snoop on a line under a forward-progress window is answered with kill
  a_window_kill: assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_kill_s1_i |-> ##2 (l1_bus_sresp_o.valid && l1_bus_sresp_o.kill));

  // Never start a supply while the supply entry or its final state write is busy
  a_supply_entry_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sp_wb_supply_o.valid |-> !(wb_sp_supply_busy_i || final_valid_i));

endmodule
