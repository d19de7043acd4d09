// Memory-side and ID wait monitors

package tsd_wait_pkg;

  // Reservation sources: the memory port's read and write slots, then the L2 banks' MSHRs
  localparam int unsigned RsvMemRead = 0;
  localparam int unsigned RsvMemWrite = 1;
  localparam int unsigned RsvL2Base = 2;
  localparam int unsigned RsvSources = 6;

  int unsigned want_kills [RsvSources];
  int unsigned hold_kills [RsvSources];
  int unsigned rsv_made   [RsvSources];
  int unsigned rsv_taken  [RsvSources];
  int unsigned rsv_expired[RsvSources];
  int unsigned rsv_gone   [RsvSources];
  longint      rsv_longest[RsvSources];

  // Cycles with a request waiting at the arbiter and no free ID, the longest such stretch, and
  // the most of them inside one request's wait
  longint      id_stall_cycles;
  longint      id_stall_longest;
  longint      id_stall_in_wait;
  int unsigned id_busy_most;

  function automatic void clear_counts();
    for (int source = 0; source < RsvSources; source++) begin
      want_kills[source]  = 0;
      hold_kills[source]  = 0;
      rsv_made[source]    = 0;
      rsv_taken[source]   = 0;
      rsv_expired[source] = 0;
      rsv_gone[source]    = 0;
      rsv_longest[source] = 0;
    end
    id_stall_cycles  = 0;
    id_stall_longest = 0;
    id_stall_in_wait = 0;
    id_busy_most     = 0;
  endfunction

  function automatic string source_name(int unsigned source);
    if (source == RsvMemRead) return "memory port reads";
    if (source == RsvMemWrite) return "memory port writes";
    return $sformatf("L2 bank %0d MSHRs", source - RsvL2Base);
  endfunction

endpackage

// Reservations of one source: the kills for want of a slot, each reservation's life and wait
module tsd_rsv_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_wait_pkg::*;
#(
    parameter int unsigned Source = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic want_i,
    input logic hold_kill_i,
    input logic set_i,
    input logic [AgentW-1:0] set_agent_i,
    input logic done_i,
    input logic [AgentW-1:0] done_agent_i,
    input logic [3:0] expire_i,
    input logic [MaxCores-1:0] gone_i
);

  longint made_cycle[1 << AgentW];
  bit     made[1 << AgentW];

  // Check each reservation's wait against the bound with the slowest AXI answer so far, with the
  // kill rounds of its request after it found a slot
  function automatic longint wait_bound();
    int unsigned grant;
    longint rounds;
    grant  = tsd_bus_fabric_bound_pkg::grant_wait_build(num_cores, build_l2);
    rounds = longint'(tsd_bus_fabric_bound_pkg::rsv_kill_rounds(num_cores, axi_max_latency,
                                                                 build_l2));
    if (Source >= RsvL2Base) begin
      return longint'(tsd_bus_fabric_bound_pkg::l2_rsv_wait(
          axi_max_latency, grant, tsd_bus_fabric_bound_pkg::CommitCycles + grant)) + rounds +
          longint'(tsd_bus_fabric_bound_pkg::CommitCycles);
    end
    return longint'(tsd_bus_fabric_bound_pkg::mem_rsv_wait(
        axi_max_latency, tsd_bus_fabric_bound_pkg::CommitCycles + grant)) + rounds +
        longint'(tsd_bus_fabric_bound_pkg::CommitCycles);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (want_i) want_kills[Source]++;
      if (hold_kill_i) hold_kills[Source]++;
      rsv_expired[Source] += int'(expire_i);
      rsv_gone[Source] += $countones(gone_i);
      for (int agent = 0; agent < MaxCores; agent++) begin
        if (gone_i[agent]) made[agent] = 1'b0;
      end

      // Take only a reservation still held, because the commit of a request that took one can
      // come after another agent's command has ended it
      if (done_i && made[done_agent_i]) begin
        longint waited;
        waited = cycle - made_cycle[done_agent_i];
        made[done_agent_i] = 1'b0;
        rsv_taken[Source]++;
        if (waited > rsv_longest[Source]) rsv_longest[Source] = waited;
        if (waited > wait_bound()) begin
          fail($sformatf("%s: reservation of agent %0d taken %0d cycles after it was made, bound %0d",
                         source_name(Source), done_agent_i, waited, wait_bound()));
        end
      end
      if (set_i) begin
        rsv_made[Source]++;
        made_cycle[set_agent_i] = cycle;
        made[set_agent_i] = 1'b1;
      end
    end else begin
      for (int agent = 0; agent < (1 << AgentW); agent++) made[agent] = 1'b0;
    end
  end

endmodule

// Transaction ID stalls at the arbiter
module tsd_id_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_wait_pkg::*;
#(
    parameter int unsigned NumReq = 9
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] waiting_i,
    input logic [NumReq-1:0] granted_i,
    input logic              ids_avail_i,
    input int unsigned       ids_busy_i
);

  longint stretch;
  longint in_wait[NumReq];

  function automatic longint stall_bound();
    return longint'(tsd_bus_fabric_bound_pkg::id_wait(
        num_cores, tsd_bus_fabric_bound_pkg::mem_grants(build_l2)));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stretch = 0;
      for (int r = 0; r < NumReq; r++) in_wait[r] = 0;
    end else begin
      if (ids_busy_i > id_busy_most) id_busy_most = ids_busy_i;

      // Count a stall only while some request waits
      if (!ids_avail_i && (waiting_i != '0)) begin
        id_stall_cycles++;
        stretch++;
        if (stretch > id_stall_longest) id_stall_longest = stretch;
        if (stretch == longint'(tsd_bus_fabric_bound_pkg::id_hold(num_cores)) + 2) begin
          fail($sformatf("no free ID for %0d cycles, longer than the ID hold bound %0d", stretch,
                         tsd_bus_fabric_bound_pkg::id_hold(num_cores) + 1));
        end
      end else begin
        stretch = 0;
      end

      // Sum the stalls inside each request's wait
      for (int r = 0; r < NumReq; r++) begin
        if (granted_i[r] || !waiting_i[r]) begin
          in_wait[r] = 0;
        end else if (!ids_avail_i) begin
          in_wait[r]++;
          if (in_wait[r] > id_stall_in_wait) id_stall_in_wait = in_wait[r];
          if (in_wait[r] == stall_bound() + 1) begin
            fail($sformatf("requester %0d waited %0d cycles without a free ID, bound %0d", r,
                           in_wait[r], stall_bound()));
          end
        end
      end
    end
  end

endmodule

// Trace of the memory port's read slots and reservations, under +rsv_trace
module tsd_rsv_trace
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
#(
    parameter int unsigned Agents = MaxCores,
    parameter int unsigned SlotW = AxiIdW,
    parameter int unsigned FreeW = AxiIdW + 1,
    parameter int unsigned HoldsW = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              snoop_i,
    input logic [AgentW-1:0] snoop_agent_i,
    input logic [TxnIdW-1:0] snoop_tid_i,
    input logic [SrcTagW-1:0] snoop_tag_i,
    input logic [LineAddrW-1:0] snoop_line_i,
    input logic              set_i,
    input logic              take_i,
    input logic [SlotW-1:0]  take_slot_i,
    input logic              want_i,
    input logic              match_i,
    input logic              own_i,
    input logic [FreeW-1:0]  free_i,
    input logic [HoldsW-1:0] holds_i,
    input logic              drop_i,
    input logic [SlotW-1:0]  drop_slot_i,
    input logic              done_i,
    input logic [SlotW-1:0]  done_slot_i,
    input logic              rsv_done_i,
    input logic              commit_i,
    input logic              commit_killed_i,
    input logic              commit_rd_i,
    input logic [AgentW-1:0] commit_agent_i,
    input logic [Agents-1:0] held_i,
    input logic [Agents-1:0] expire_i,
    input logic [Agents-1:0] gone_i
);

  bit enabled;
  logic [Agents-1:0] held_q;

  initial enabled = $test$plusargs("rsv_trace");

  always @(posedge clk_i) begin
    if (enabled && rst_ni) begin
      if (snoop_i) begin
        $display("rsv_trace [%0d] read agent %0d tag %0d line %h tid %0d: %s slot %0d, free %0d held %0d, match %0d own %0d%s",
                 cycle, snoop_agent_i, snoop_tag_i, snoop_line_i, snoop_tid_i,
                 take_i ? "take" : (want_i ? "kill" : "none"), take_slot_i, free_i, holds_i,
                 match_i, own_i, set_i ? ", reservation made" : "");
      end
      if (commit_i && commit_rd_i) begin
        $display("rsv_trace [%0d] commit agent %0d %s%s", cycle, commit_agent_i,
                 commit_killed_i ? "killed" : "ok", rsv_done_i ? ", reservation done" : "");
      end
      if (drop_i) $display("rsv_trace [%0d] slot %0d dropped", cycle, drop_slot_i);
      if (done_i) $display("rsv_trace [%0d] slot %0d freed", cycle, done_slot_i);
      for (int a = 0; a < Agents; a++) begin
        if (held_i[a] && !held_q[a]) $display("rsv_trace [%0d] agent %0d holds", cycle, a);
        if (expire_i[a]) $display("rsv_trace [%0d] agent %0d expires", cycle, a);
        if (gone_i[a]) $display("rsv_trace [%0d] agent %0d served otherwise", cycle, a);
      end
    end
    held_q <= held_i;
  end

endmodule
