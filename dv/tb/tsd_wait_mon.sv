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

  // Reservations ended because their request left its entry without a commit, kills of another
  // request of the same L1 while a reservation was held, and the longest time from such a kill
  // to the end of a reservation that was not taken
  int unsigned rsv_ended  [RsvSources];
  int unsigned rsv_blocked[RsvSources];
  longint      rsv_blocked_longest[RsvSources];

  // Reservations handed on to an older killed request of the L1, and the most reservations of
  // its own L1 that passed one request while it waited
  int unsigned rsv_handed [RsvSources];
  int unsigned rsv_passed_most[RsvSources];

  // Requests killed for want of a slot again after they took one while recorded, and those of
  // them that found a later kill of their L1 still waiting behind them
  int unsigned rsv_rewaits[RsvSources];
  int unsigned rsv_rewaits_kept[RsvSources];

  // Held requests killed with a slot free because older held reservations of other L1s still
  // needed the free slots
  int unsigned rsv_deferred[RsvSources];

  // Reservations held now, each with its requester, line and the cycle it was made
  bit          rsv_held     [RsvSources][tsd_pkg::MaxCores];
  string       rsv_held_text[RsvSources][tsd_pkg::MaxCores];

  // Cycles with a request waiting at the arbiter and no free ID, the longest such stretch, and
  // the most of them inside one request's wait
  longint      id_stall_cycles;
  longint      id_stall_longest;
  longint      id_stall_in_wait;
  int unsigned id_busy_most;

  // Cycle of the most IDs in use, and the IDs in use 16, 32 and 48 cycles before it, which show
  // how fast the count rose
  localparam int unsigned IdRiseStep = 16;
  localparam int unsigned IdRiseSteps = 3;
  longint      id_busy_most_cycle;
  int unsigned id_busy_before[IdRiseSteps];

  // Cycles with every ID busy, waiting or not, and the stretches of them
  longint      id_full_cycles;
  longint      id_full_stretches;

  function automatic void clear_counts();
    for (int source = 0; source < RsvSources; source++) begin
      want_kills[source]  = 0;
      hold_kills[source]  = 0;
      rsv_made[source]    = 0;
      rsv_taken[source]   = 0;
      rsv_expired[source] = 0;
      rsv_gone[source]    = 0;
      rsv_longest[source] = 0;
      rsv_ended[source]   = 0;
      rsv_blocked[source] = 0;
      rsv_blocked_longest[source] = 0;
      rsv_handed[source]  = 0;
      rsv_passed_most[source] = 0;
      rsv_rewaits[source] = 0;
      rsv_rewaits_kept[source] = 0;
      rsv_deferred[source] = 0;
      for (int agent = 0; agent < tsd_pkg::MaxCores; agent++) rsv_held[source][agent] = 1'b0;
    end
    id_stall_cycles  = 0;
    id_stall_longest = 0;
    id_stall_in_wait = 0;
    id_busy_most     = 0;
    id_busy_most_cycle = 0;
    for (int step = 0; step < IdRiseSteps; step++) id_busy_before[step] = 0;
    id_full_cycles    = 0;
    id_full_stretches = 0;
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
    input logic [SrcTagW-1:0] set_tag_i,
    input logic [LineAddrW-1:0] set_line_i,
    input logic done_i,
    input logic [AgentW-1:0] done_agent_i,
    input logic snoop_i,
    input logic blocked_i,
    input logic [MaxCores-1:0] expire_i,
    input logic [MaxCores-1:0] gone_i,
    input logic [MaxCores-1:0] ended_i,
    input logic [MaxCores-1:0] hand_i,
    input logic [MaxCores-1:0][SrcTagW:0] hand_head_i,
    input logic seen_i,
    input logic [AgentW-1:0] seen_agent_i,
    input logic [SrcTagW-1:0] seen_tag_i,
    input bus_commit_t commit_i,
    input logic defer_i
);

  localparam int unsigned Tags = 1 << SrcTagW;

  longint made_cycle[1 << AgentW];
  bit     made[1 << AgentW];
  logic [SrcTagW-1:0] made_tag[1 << AgentW];
  longint blocked_cycle[1 << AgentW];
  bit     blocked[1 << AgentW];
  logic [SrcTagW-1:0] blocked_tag[1 << AgentW];
  logic [LineAddrW-1:0] blocked_line[1 << AgentW];
  bit     waiting[MaxCores][Tags];
  bit     flying[MaxCores][Tags];
  bit     flew[MaxCores][Tags];
  int unsigned passed[MaxCores][Tags];
  longint killed_cycle[MaxCores][Tags];

  // Note a reservation of the agent taken by one request, and count it against every other
  // request of the L1 that waits for one
  function automatic void note_take(int agent, int tag);
    longint own_kill;
    own_kill = waiting[agent][tag] ? killed_cycle[agent][tag] : cycle;

    // Require the oldest kill among the waiting requests of the L1 to take it
    for (int other = 0; other < Tags; other++) begin
      if (waiting[agent][other] && (other != tag) && (killed_cycle[agent][other] < own_kill)) begin
        fail($sformatf({"%s: reservation of agent %0d taken by tag %0d, killed in cycle %0d, ",
                        "while tag %0d, killed in cycle %0d, waits"}, source_name(Source), agent,
                       tag, own_kill, other, killed_cycle[agent][other]));
      end
    end
    for (int other = 0; other < Tags; other++) begin
      if (waiting[agent][other] && (other != tag)) begin
        passed[agent][other]++;
        if (passed[agent][other] > rsv_passed_most[Source]) begin
          rsv_passed_most[Source] = passed[agent][other];
        end
        if (passed[agent][other] == tsd_bus_fabric_bound_pkg::RsvAhead + 1) begin
          fail($sformatf("%s: %0d reservations of agent %0d passed its waiting tag %0d, bound %0d",
                         source_name(Source), passed[agent][other], agent, other,
                         tsd_bus_fabric_bound_pkg::RsvAhead));
        end
      end
    end
    waiting[agent][tag] = 1'b0;
  endfunction

  // A reservation left by a request that ended without a commit ends at the latest at the
  // second retry of another killed request of its L1, each within a kill round
  function automatic longint ended_bound();
    return longint'(tsd_bus_fabric_bound_pkg::rsv_left_wait(num_cores, axi_max_latency,
                                                            build_l2)) +
           longint'(tsd_bus_fabric_bound_pkg::CommitCycles);
  endfunction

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
      rsv_expired[Source] += $countones(expire_i);
      rsv_gone[Source] += $countones(gone_i);
      rsv_ended[Source] += $countones(ended_i);
      rsv_handed[Source] += $countones(hand_i);
      if (defer_i) rsv_deferred[Source]++;

      // Time the end of a reservation that held off another request of its L1
      for (int agent = 0; agent < MaxCores; agent++) begin
        if (blocked[agent] && (gone_i[agent] || expire_i[agent])) begin
          longint waited;
          waited = cycle - blocked_cycle[agent];
          if (waited > rsv_blocked_longest[Source]) rsv_blocked_longest[Source] = waited;
          if (ended_i[agent] && (waited > ended_bound())) begin
            fail($sformatf({"%s: reservation of agent %0d ended %0d cycles after it held off ",
                            "another request of its L1, bound %0d"}, source_name(Source), agent,
                           waited, ended_bound()));
          end
          blocked[agent] = 1'b0;
        end
        if (gone_i[agent] || expire_i[agent]) made[agent] = 1'b0;
      end

      // Take only a reservation still held, because the commit of a request that took one can
      // come after another agent's command has ended it
      if (done_i && made[done_agent_i]) begin
        longint waited;
        waited = cycle - made_cycle[done_agent_i];
        made[done_agent_i] = 1'b0;
        blocked[done_agent_i] = 1'b0;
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
        made_tag[set_agent_i] = set_tag_i;
        blocked[set_agent_i] = 1'b0;
      end

      // Time a reservation handed on from its hand-on, as if it had been made then
      for (int agent = 0; agent < MaxCores; agent++) begin
        if (hand_i[agent]) begin
          made_cycle[agent] = cycle;
          made[agent] = 1'b1;
          made_tag[agent] = hand_head_i[agent][SrcTagW-1:0];
          blocked[agent] = 1'b0;
          rsv_held_text[Source][agent] = $sformatf("agent %0d tag %0d handed on in cycle %0d",
                                                   agent, hand_head_i[agent][SrcTagW-1:0], cycle);
        end
      end

      // Count the reservations that pass each request killed for want of a slot, until it is
      // broadcast without such a kill
      for (int agent = 0; agent < MaxCores; agent++) begin
        if (hand_i[agent]) note_take(agent, hand_head_i[agent][SrcTagW-1:0]);
      end
      if (set_i) note_take(set_agent_i, set_tag_i);
      // Keep a request in its L1's kill order while it takes a slot without the reservation,
      // until its commit, and drop it when its entry is broadcast on other business
      if (seen_i && (seen_agent_i < MaxCores) && waiting[seen_agent_i][seen_tag_i]) begin
        if (!snoop_i) begin
          waiting[seen_agent_i][seen_tag_i] = 1'b0;
        end else if (!want_i) begin
          flying[seen_agent_i][seen_tag_i] = 1'b1;
          flew[seen_agent_i][seen_tag_i] = 1'b1;
        end
      end
      if (commit_i.valid && (commit_i.src < MaxCores) && waiting[commit_i.src][commit_i.src_tag]) begin
        if (!commit_i.killed) waiting[commit_i.src][commit_i.src_tag] = 1'b0;
        flying[commit_i.src][commit_i.src_tag] = 1'b0;
      end

      // Start the wait of a request at its first kill, and count a later wait that keeps it
      if (want_i && !set_i && (set_agent_i < MaxCores) &&
          !(made[set_agent_i] && (made_tag[set_agent_i] == set_tag_i))) begin
        if (!waiting[set_agent_i][set_tag_i]) begin
          waiting[set_agent_i][set_tag_i] = 1'b1;
          flew[set_agent_i][set_tag_i] = 1'b0;
          passed[set_agent_i][set_tag_i]  = 0;
          killed_cycle[set_agent_i][set_tag_i] = cycle;
        end else if (flew[set_agent_i][set_tag_i]) begin
          bit behind;
          behind = 1'b0;
          for (int other = 0; other < Tags; other++) begin
            if (waiting[set_agent_i][other] && (other != set_tag_i) &&
                (killed_cycle[set_agent_i][other] > killed_cycle[set_agent_i][set_tag_i])) begin
              behind = 1'b1;
            end
          end
          rsv_rewaits[Source]++;
          if (behind) rsv_rewaits_kept[Source]++;
          flew[set_agent_i][set_tag_i] = 1'b0;
        end
      end

      // Note the first kill of another request while the agent's reservation is held, and
      // forget it once that request is served without the reservation
      if (blocked_i && made[set_agent_i]) begin
        rsv_blocked[Source]++;
        if (!blocked[set_agent_i]) begin
          blocked[set_agent_i] = 1'b1;
          blocked_cycle[set_agent_i] = cycle;
          blocked_tag[set_agent_i] = set_tag_i;
          blocked_line[set_agent_i] = set_line_i;
        end
      end
      if (snoop_i && blocked[set_agent_i] && (blocked_tag[set_agent_i] == set_tag_i) &&
          (!want_i || (blocked_line[set_agent_i] != set_line_i))) begin
        blocked[set_agent_i] = 1'b0;
      end
    end else begin
      for (int agent = 0; agent < (1 << AgentW); agent++) begin
        made[agent] = 1'b0;
        blocked[agent] = 1'b0;
      end
      for (int agent = 0; agent < MaxCores; agent++) begin
        for (int tag = 0; tag < Tags; tag++) begin
          waiting[agent][tag] = 1'b0;
          flying[agent][tag] = 1'b0;
          flew[agent][tag] = 1'b0;
        end
      end
    end

    // Publish the reservations held
    for (int agent = 0; agent < MaxCores; agent++) begin
      rsv_held[Source][agent] = made[agent];
    end
    if (rst_ni && set_i) begin
      rsv_held_text[Source][set_agent_i] = $sformatf("agent %0d tag %0d line 0x%0h made in cycle %0d",
                                                     set_agent_i, set_tag_i, set_line_i, cycle);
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

  longint      stretch;
  longint      in_wait[NumReq];
  bit          full_q;
  int unsigned recent [$];

  function automatic longint stall_bound();
    return longint'(tsd_bus_fabric_bound_pkg::id_wait(
        num_cores, tsd_bus_fabric_bound_pkg::mem_grants(build_l2)));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stretch = 0;
      full_q  = 1'b0;
      for (int r = 0; r < NumReq; r++) in_wait[r] = 0;
      recent.delete();
    end else begin
      // Record a new peak with the counts before it
      if (ids_busy_i > id_busy_most) begin
        id_busy_most = ids_busy_i;
        id_busy_most_cycle = cycle;
        for (int step = 0; step < IdRiseSteps; step++) begin
          id_busy_before[step] = (recent.size() >= (step + 1) * IdRiseStep) ?
                                 recent[recent.size() - (step + 1) * IdRiseStep] : 0;
        end
      end
      recent.push_back(ids_busy_i);
      if (recent.size() > IdRiseSteps * IdRiseStep) void'(recent.pop_front());

      // Count the cycles and stretches with no free ID
      if (!ids_avail_i) begin
        id_full_cycles++;
        if (!full_q) id_full_stretches++;
      end
      full_q = !ids_avail_i;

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
