// Bus fabric grant and response-time bounds

package tsd_bus_fabric_bound_pkg;

  // Held request to its broadcast, and commit of a kill to the retry's broadcast, with no
  // requester served ahead
  localparam int unsigned HeldBase = 6;
  localparam int unsigned RetryBase = 7;

  // Cycles lost to each requester served ahead: the cycle it wins and four cycles in which a
  // shared line is blocked
  localparam int unsigned WinnerCost = 5;

  // Memory-side grants: the arbiter can grant the memory side's queued request in the cycle
  // after its head, so at most MemGrantRun grants come in a row and at most MemGrantRun in any
  // MemGrantSpan cycles
  localparam int unsigned MemGrantRun = 2;
  localparam int unsigned MemGrantSpan = 3;

  // Response-time walk outside the fabric
  localparam int unsigned CommitCycles = 5;
  localparam int unsigned InstallCycles = 36;
  localparam int unsigned CoreSideCycles = 82;

  // L1 side of the walk. The bus port grants every other entry of its L1 at most once while an
  // entry waits, because a granted entry goes behind it and keeps that place when killed. The
  // grant of a request that its entry gave up is one of these. The registered WriteBack
  // completion holds the line one cycle longer in every kill round.
  localparam int unsigned L1EntriesAhead = tsd_pkg::Mshrs + tsd_pkg::WbVictims - 1;
  localparam int unsigned WbCompleteCycles = 1;

  // Install and MSHR waits of one request. Before it holds its line, every MSHR allocated on the
  // line after the one it first waits for is paid for by a request older than it that left the
  // install order, and each MSHR installs at most twice (a fill in UPG_S and its Upgrade). As a
  // kept holder it waits only for the MSHR of the line and those of the other holders, since no
  // new holder joins while a holder is kept. A request joins the MSHR waiter order at most once,
  // because it keeps its place there through every replay until it merges, allocates or
  // finishes.
  localparam int unsigned InstallsPerMshr = 2;
  localparam int unsigned LineWaiters = 24;
  localparam int unsigned InstallWaits = InstallsPerMshr * LineWaiters;
  localparam int unsigned HolderInstallWaits = InstallsPerMshr * tsd_pkg::MshrTargets;
  localparam int unsigned ChainInstallWaits = InstallWaits + HolderInstallWaits;
  localparam int unsigned ChainMshrWaits = 1;

  // One MSHR wait: the waiters ahead (every other line waiter and the maintenance walk) and the
  // request itself take one MSHR each, and the MSHRs turn over once a walk. A waiter ahead is
  // passed over after its lapse once, and once more after each of its install waits, since it
  // keeps its place while it waits for an install.
  localparam int unsigned MshrWaitersAhead = LineWaiters;
  localparam int unsigned MshrWaitWalks = (MshrWaitersAhead + 1 + tsd_pkg::Mshrs - 1) /
                                          tsd_pkg::Mshrs;
  localparam int unsigned MshrLapseCycles = 64;
  localparam int unsigned MshrPassOvers = 1 + ChainInstallWaits;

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

  // Memory-side reservations, one per L1: the hold starts this many cycles after the
  // reservation is made, and a reservation whose requester has not broadcast for its limit
  // cycles is dropped
  localparam int unsigned MemRsvHold = 96;
  localparam int unsigned L2RsvHold = 224;
  localparam int unsigned MemRsvLimit = 511;
  localparam int unsigned L2RsvLimit = 2047;

  // Memory port slot from its broadcast to its release: commit, AXI address, the slowest AXI
  // answer, the beat-0 wait and two beats
  localparam int unsigned SlotOverhead = 26;

  // L2 MSHR from its commit to its release: AXI read and victim write in turn, fill and tag
  // writes
  localparam int unsigned L2MshrOverhead = 60;

  // Transaction ID held by a WriteBack or a BackInvalidate: broadcast, commit, and two beats
  // behind one line of every other agent
  localparam int unsigned IdHoldBase = 9;

  // Requests per L1, and L2 MSHRs that can win a memory-side grant during one wait
  localparam int unsigned MshrsPerCore = 8;
  localparam int unsigned L2MshrsAll = 32;

  // Reservations of the own L1 that can pass a waiting request. The memory side hands a freed
  // reservation on in the order of the kills and kills every later request of the L1 while an
  // older one is recorded. A request keeps its place until it commits, also through a slot taken
  // without the reservation and a kill at that commit, so each other entry that can ask for a
  // slot or an MSHR passes it at most once over all its waits. WriteBacks and cleans share the
  // write slots and the L2 MSHRs.
  localparam int unsigned RsvAhead = L1EntriesAhead;

  function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint unsigned max_of_long(input longint unsigned a,
                                                 input longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Memory-side grants that can pass one L1 request, by build
  function automatic int unsigned mem_grants(input bit l2_build);
    return l2_build ? L2MshrsAll : 0;
  endfunction

  // ID term: cycles of one grant wait without a free transaction ID. With every ID in use and
  // an MSHR request waiting, at least one ID belongs to a WriteBack or BackInvalidate, which
  // frees it within id_hold. Each stretch ends in a grant, and at most num_cores - 1 + grants
  // requesters are granted ahead.
  function automatic int unsigned id_hold(input int unsigned num_cores);
    return IdHoldBase + 2 * num_cores;
  endfunction

  function automatic int unsigned id_wait(input int unsigned num_cores, input int unsigned grants);
    return (num_cores + grants) * (id_hold(num_cores) + 1);
  endfunction

  // Grant wait G, counting memory-side grants and ID stalls
  function automatic int unsigned grant_wait_build(input int unsigned num_cores,
                                                   input bit l2_build);
    int unsigned grants;
    int unsigned stall;
    grants = mem_grants(l2_build);
    stall  = id_wait(num_cores, grants);
    return max_of(held_wait(num_cores, grants, stall), retry_wait(num_cores, grants, stall));
  endfunction

  // Presentation of an L1 request or retry behind the entries its bus port serves first: each
  // within a held grant wait, and the next one presented a cycle after the grant
  function automatic int unsigned l1_order_wait(input int unsigned num_cores, input bit l2_build);
    return L1EntriesAhead * (grant_wait_build(num_cores, l2_build) + 1);
  endfunction

  // Grant wait G of the bus-only build with a free ID in every cycle, as the fabric proofs use it
  function automatic int unsigned grant_wait(input int unsigned num_cores);
    return max_of(held_wait(num_cores, 0, 0), retry_wait(num_cores, 0, 0));
  endfunction

  // Slot turnover of the memory port and of an L2 MSHR
  function automatic longint unsigned slot_turnover(input longint unsigned axi_latency);
    return axi_latency + SlotOverhead;
  endfunction

  function automatic longint unsigned l2_mshr_turnover(input longint unsigned axi_latency,
                                                       input int unsigned grant);
    return grant + 2 * axi_latency + L2MshrOverhead;
  endfunction

  // Reservation wait: from the first kill for want of a slot to the take, with retry_gap the
  // longest time between two broadcasts of the killed request. Held reservations are served in
  // the order of their holds, and at most one per other L1 is older, fewer than the 8 MSHRs of a
  // bank or the 32 slots of the memory port, so one turnover after the hold is enough.
  function automatic longint unsigned mem_rsv_wait(input longint unsigned axi_latency,
                                                   input int unsigned retry_gap = 0);
    return MemRsvHold + 1 + slot_turnover(axi_latency) + retry_gap;
  endfunction

  function automatic longint unsigned l2_rsv_wait(input longint unsigned axi_latency,
                                                  input int unsigned grant,
                                                  input int unsigned retry_gap = 0);
    return L2RsvHold + 1 + l2_mshr_turnover(axi_latency, grant) + retry_gap;
  endfunction

  // One kill round: the grant, the commit, the data and install of the request that holds the
  // line, the own L1's entries served first and the registered WriteBack completion
  function automatic longint unsigned kill_round(input int unsigned num_cores,
                                                 input longint unsigned axi_latency,
                                                 input bit l2_build);
    return longint'(grant_wait_build(num_cores, l2_build)) + CommitCycles + axi_latency +
           InstallCycles + l1_order_wait(num_cores, l2_build) + WbCompleteCycles;
  endfunction

  // Kill rounds of one request on a line conflict before its commit. The fabric's line order lets
  // each other L1 take the line once with a request, the holder at the first kill included, and
  // each of those requests and the owner at that kill hand the line on with at most one
  // WriteBack.
  function automatic int unsigned kill_rounds(input int unsigned num_cores);
    return 2 * (num_cores - 1);
  endfunction

  // A reserved request that has found its slot can still be killed by other agents at its
  // commit, and keeps its reservation through those kill rounds
  function automatic longint unsigned rsv_kill_rounds(input int unsigned num_cores,
                                                      input longint unsigned axi_latency,
                                                      input bit l2_build);
    return longint'(kill_rounds(num_cores)) * kill_round(num_cores, axi_latency, l2_build);
  endfunction

  // A reservation left by a request that ended without a commit ends at the second retry of
  // another killed request of its L1, because the bus port grants no other entry twice while a
  // request waits for its retry
  function automatic longint unsigned rsv_left_wait(input int unsigned num_cores,
                                                    input longint unsigned axi_latency,
                                                    input bit l2_build);
    return 2 * kill_round(num_cores, axi_latency, l2_build);
  endfunction

  // Memory-side term K: the other entries of the request's own L1 that pass it, one reservation
  // wait and the kill rounds of its request each, or the wait for one left by a request that
  // ended without a commit, and its own reservation wait. An entry recorded ahead that takes a
  // slot without the reservation costs only its kill rounds, and is passed at most once too. The
  // request keeps its reservation once made, so its own wait counts once however often it is
  // killed. Its own kill rounds are counted in the rounds of the bound. Reservations of other
  // L1s hold slots of their own.
  function automatic longint unsigned mem_kill_wait(input int unsigned num_cores,
                                                    input longint unsigned axi_latency,
                                                    input bit l2_build);
    int unsigned grant;
    longint unsigned each;
    grant = grant_wait_build(num_cores, l2_build);
    each  = l2_build ? l2_rsv_wait(axi_latency, grant, CommitCycles + grant) :
                       mem_rsv_wait(axi_latency, CommitCycles + grant);
    return each + longint'(RsvAhead) *
           max_of_long(each + rsv_kill_rounds(num_cores, axi_latency, l2_build),
                       rsv_left_wait(num_cores, axi_latency, l2_build));
  endfunction

  // Walks of one request and of the requests it waits for: its own, one per install wait, and
  // the MSHR turnovers of each MSHR wait
  function automatic int unsigned wait_walks();
    return 1 + ChainInstallWaits + ChainMshrWaits * MshrWaitWalks;
  endfunction

  // Cycles of the MSHR waits spent on waiters ahead that did not come back
  function automatic int unsigned mshr_lapse_wait();
    return ChainMshrWaits * MshrWaitersAhead * MshrPassOvers * MshrLapseCycles;
  endfunction

  // Response-time bound B, for the slowest AXI answer axi_latency and the LR/SC window length
  function automatic longint unsigned response_bound(input int unsigned num_cores,
                                                     input longint unsigned axi_latency,
                                                     input int unsigned lrsc_window,
                                                     input bit l2_build = 1'b0);
    return wait_walks() * ((kill_rounds(num_cores) + 1) *
                           kill_round(num_cores, axi_latency, l2_build) +
                           lrsc_window + CoreSideCycles +
                           mem_kill_wait(num_cores, axi_latency, l2_build)) + mshr_lapse_wait();
  endfunction

endpackage
