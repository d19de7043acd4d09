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
    input logic [3:0] gone_i
);

  longint made_cycle[1 << AgentW];

  // Check each reservation's wait against the bound with the slowest AXI answer so far
  function automatic longint wait_bound();
    int unsigned grant;
    grant = tsd_bus_fabric_bound_pkg::grant_wait_build(num_cores, build_l2);
    if (Source >= RsvL2Base) begin
      return longint'(tsd_bus_fabric_bound_pkg::l2_rsv_wait(
          axi_max_latency, grant, tsd_bus_fabric_bound_pkg::CommitCycles + grant)) +
          longint'(tsd_bus_fabric_bound_pkg::CommitCycles);
    end
    return longint'(tsd_bus_fabric_bound_pkg::mem_rsv_wait(
        axi_max_latency, tsd_bus_fabric_bound_pkg::CommitCycles + grant)) +
        longint'(tsd_bus_fabric_bound_pkg::CommitCycles);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (want_i) want_kills[Source]++;
      if (hold_kill_i) hold_kills[Source]++;
      rsv_expired[Source] += int'(expire_i);
      rsv_gone[Source] += int'(gone_i);
      if (done_i) begin
        longint waited;
        waited = cycle - made_cycle[done_agent_i];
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
      end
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
    input logic              ids_avail_i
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
