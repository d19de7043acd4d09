// Bus fabric grant and response-time bounds

package tsd_bus_fabric_bound_pkg;

  // Held request to its broadcast, and commit of a kill to the retry's broadcast, with no
  // requester served ahead
  localparam int unsigned HeldBase = 6;
  localparam int unsigned RetryBase = 7;

  // Cycles lost to each requester served ahead: the cycle it wins and four cycles in which a
  // shared line is blocked
  localparam int unsigned WinnerCost = 5;

  // Response-time walk outside the fabric
  localparam int unsigned CommitCycles = 5;
  localparam int unsigned InstallCycles = 36;
  localparam int unsigned CoreSideCycles = 82;

  // L1 side of the walk. The bus port serves every other entry of its L1 at most once ahead of
  // a waiting one, and the registered WriteBack completion holds the line one cycle longer in
  // every kill round.
  localparam int unsigned L1EntriesAhead = tsd_pkg::Mshrs + tsd_pkg::WbVictims - 1;
  localparam int unsigned WbCompleteCycles = 1;

  // Broadcast of a held L1 request, counted from its first cycle, with mem_grants memory-side
  // grants and stall_cycles cycles without a free ID while it waits
  function automatic int unsigned held_wait(
    input int unsigned num_cores, input int unsigned mem_grants, input int unsigned stall_cycles);
    return HeldBase + WinnerCost * (num_cores - 1 + mem_grants) + stall_cycles;
  endfunction

  // Broadcast of an L1 retry, counted from the commit that killed it
  function automatic int unsigned retry_wait(
    input int unsigned num_cores, input int unsigned mem_grants, input int unsigned stall_cycles);
    return RetryBase + WinnerCost * (num_cores - 1 + mem_grants) + stall_cycles;
  endfunction

  // Presentation of an L1 request or retry behind the entries its bus port serves first
  function automatic int unsigned l1_order_wait(input int unsigned num_cores);
    return L1EntriesAhead * (held_wait(num_cores, 0, 0) + 1);
  endfunction

  // Grant wait G of the response-time bound, bus-only build: no memory-side grants
  function automatic int unsigned grant_wait(input int unsigned num_cores);
    return (held_wait(num_cores, 0, 0) > retry_wait(num_cores, 0, 0)) ? held_wait(num_cores, 0, 0) :
      retry_wait(num_cores, 0, 0);
  endfunction

  // Response-time bound B, for the slowest AXI answer axi_latency and the LR/SC window length
  function automatic longint unsigned response_bound(input int unsigned num_cores,
                                                     input longint unsigned axi_latency,
                                                     input int unsigned lrsc_window);
    longint unsigned round;
    round = longint'(grant_wait(num_cores)) + CommitCycles + axi_latency + InstallCycles;
    round = round + l1_order_wait(num_cores) + WbCompleteCycles;
    return 2 * ((num_cores + 1) * round + lrsc_window + CoreSideCycles);
  endfunction

endpackage
