Known issues
============

Each entry below is a feature not yet built, a target not met, a failing test, a cover point not
hit, a weakness or a check not yet run, with its reason. A failing test named here is also
listed in ``dv/known_failures.list`` with the text of the first check it must fail on, and
``make test`` fails if it passes or fails on another check. A release needs none of the first
three kinds and no known data corruption or hang.

Features not yet built
----------------------

* L2 presence that follows clean evictions. The L2 keeps one "may be in an L1" bit per line,
  set by every fill and cleared only by a BackInvalidate. The per-L1 presence vector, the snarf
  wire and the clean-eviction notice of the L2 presence design are not built, so nearly every L2
  miss in steady state back-invalidates a line (see the response channel target below).

Release blockers
----------------

* Install claims. ``I``, ``J`` and the MSHR wait of the response-time bound are proved only for
  a request that keeps its claim until it merges, allocates or finishes.
* Memory-side orders. The slot reservations are proved at a reduced size with a modelled
  client, and the wait of a recorded request only to 40 cycles from reset.
* Kill rounds on a hot line. The line order bounds the kill rounds of the request that holds its
  L1's record, not those of another request of the same L1 killed meanwhile.
* Layout sign-off. Only the L1 and the L2 bank parts of ``make synth`` have been run since tree
  3dd724b, so the full-size builds have no timing figure after the last changes. The L1 and the
  L2 bank still miss the clock with ideal clocks before repair (see below). Every entry of
  ``make pnr`` passes (README, "Layout").

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - target
     - best figure (make target, tree) and reason
   * - Response channel busy, L2 build, every victim held in an L1
     - 80.5% against 85% (``make test``, ``top_perf_stream_binv_l2_c8``, 9a2e00e). Every miss
       needs a BackInvalidate, so the address bus is full. Only 1,162 of 3,082 BackInvalidates
       took a line that an L1 still held, because the in-L1 bit is not cleared when an L1 drops
       a clean line. Presence that follows clean evictions would remove most of them, and the
       test's check of 0.9 BackInvalidates per miss would then need to change. With a cold L2
       the target is met (85.8%).
   * - L1 timing before repair
     - -288 ps with ideal clocks on the written netlist (``make synth``, ccb26c0), +82 ps by the
       layout estimate. The worst paths end at the install claims' wake register
       (``u_tag_pipe.u_decide.u_claims.wake_q``, -288 ps) and membership register (``member_q``,
       -162 ps). With the hierarchy kept, the MSHR install reaches ``tsd_mshr_claims`` at about
       1,120 ps and the claim count, the new holders and the release take the remaining 1,400 ps.
       Further misses come from the snoop input through the S2 outcome into ``tsd_line_state``
       (-87 ps), the store buffer (-79 ps), the core port queue (-70 ps) and the MSHR waiters
       (-62 ps). If the snoop input still misses after repair, the snoop broadcast needs one more
       register stage. The waiter counts are four-state, with the line's holders in the same count
       as the waiters ahead.
   * - L2 bank timing before repair
     - -182 ps with ideal clocks (``make synth``, -325 ps on ccb26c0 before the reservation
       change), +16 ps by the layout estimate. The worst path runs from T+2 through the kill for
       want of a slot into the enable of the reservations' kill order (``u_rsv.older_q``), see
       "Timing of the reservations". The read beats (``bank_bus_beat_o``) miss by 42 ps.
   * - Full-size design timing before repair
     - -221 ps (bus-only) and -204 ps (L2 build) by the layout estimate, -7,677 ps and -6,382 ps
       with ideal clocks, dominated by one inverter inside an L1 driving wires estimated over
       the whole die (``make synth``, 3dd724b). Timed alone, the L1 module misses by 270 ps and
       265 ps and the L2 bank module by 91 ps.

Layout sign-off
---------------

* Every one of the 22 entries passes on trees 3409d3d and d8c8e24 (README, "Layout").
* The L2 read beats run from registers of ``tsd_l2_mem`` through the bank
  (``mem_bank_rd_i`` to ``bank_bus_beat_o``) and back through the beat pick of ``tsd_l2_mem``
  to the fabric. The bank's beat outputs are due at 70% of the period and ``tsd_l2_mem``
  takes its beat inputs at 30%, so no block check covers the whole chain. Only ``make synth``
  times it, with ideal clocks.
* ``tsd_mem_port`` (59,592 cells) and ``tsd_tag_pipe`` (41,846 cells) are past the 40,000 cells up
  to which a block is laid out whole, and are still laid out whole.
* The power straps over the macros miss some vias between M4 and M5 (56 in the whole L1, 328 in
  the whole L2 bank, 18 in ``tsd_mem_port``). Every power shape is connected, but no IR drop
  analysis is run.
* Hold slack at BC ends below the 20 ps margin, still positive, in 13 entries, least in
  ``tsd_snoop_pipe`` (6.44 ps) and ``tsd_l2_data`` (9.94 ps). ``tsd_l2_mem`` meets setup at WC
  by 6.13 ps only.
* The clock trees of the whole L1 and L2 bank have a skew of 273 ps and 279 ps or more, and the
  L1's tree puts up to 495 ps of latency before a register, which the outputs (counted from the
  ideal edge) are charged.
* In ``tsd_l1_bus_port`` the router did not keep a non-default spacing rule at 2 places, with
  no DRC violation reported.
* The flow runs no check for unconstrained endpoints, unclocked registers or combinational
  loops. The final layouts of ``tsd_l1``, ``tsd_l2_bank`` and ``tsd_l2_mshr`` were checked by
  hand and show none.

Failing tests
-------------

* ``top_perf_stream_binv_l2_c8``. The response channel target is not met (see above).
* ``top_id_full_c8``. It requires all 64 transaction IDs busy at once and reaches 58 (see
  "Cover points not hit").

Cover points not hit
--------------------

Each point is named with its reason in ``dv/coverage/known_uncovered.list``, so the coverage
run reports it without failing. All but the first cannot be reached.

* All 64 transaction IDs busy (``all_ids_busy``). Not reached, and no rule forbids it. With the
  32 read slots held only WriteBacks and cleans add lines, the channel sends one line every two
  cycles, and the second clean of each L1 is killed before its first line is sent.
  ``top_id_full_c8`` reached 58 IDs.
* An aq request while a release of its thread is pending. The thread's ready stays low while a
  release store is in its store buffer.
* Rule 1, and a fill and a pass writing state in one set in one cycle. Rules 2 and 3 replay
  every such pass before it writes.
* Another agent's Upgrade meeting or committing on ``LS_E`` or ``LS_M``. An Upgrade comes
  from an S or O copy.
* The window kill of an Upgrade. A window opens only on a line held E or M, so no other cache
  holds the line to upgrade.
* The own-Upgrade kill alone. By the grant, an Upgrade whose line was taken has become a
  ReadUnique, which is killed too.
* An own request killed by this cache's ordered WriteBack. A miss, CBO or walk pass to a line
  in the writeback buffer waits for the entry (``a_no_own_request_on_ordered``).

An errored fill cannot be counted by its AXI error kind in the L1, because the response channel
carries one error bit per beat. ``tsd_axi_cover`` counts SLVERR and DECERR reads at the port.

Weaknesses not yet mended
-------------------------

Protocol, bounds and proofs:

* Local response bound, MSHR atomic targets. The 7 cycles after a local response becomes
  urgent were derived for S3 loads, pipeline atomics and one urgent line-buffer response. A run
  of MSHR atomic targets answering from A2 is only argued, and no test drives it against an
  urgent local response.
* Fabric grant bound, proof depth. ``make formal`` proves the grant bounds to 20 cycles (retry
  bound 27) with two and three L1s, and ``make formal-full`` to 29 and 30 cycles. Eight L1s are
  checked only in simulation.
* Transaction IDs in the response-time bound. The ``F`` term needs every WriteBack and
  BackInvalidate to free its ID within ``H`` cycles. The check runs in every test but no
  top-level test runs out of IDs (at most 42 of 64 in ``top_id_wait_c8``).
* Memory-side kills within one L1. The slot reservation order is proved by induction only on
  ``tsd_slot_rsv`` alone at two or three L1s, with the take rules of both users modelled. The
  wait of a recorded request is bounded only to 40 cycles. No test measures how long a request
  that left without a commit stays in the record, and a new request of its entry on another
  line keeps its place.
* Kill rounds on a hot line. An L1 holds one record, so a request of that L1 killed on another
  line is not ordered, nor is the hand-on of the record within an L1. Memory-side kills and
  BackInvalidates of a recorded line are not counted as rounds. ``line_order`` is proved to 30
  cycles, not by induction. With the order, no request lost more than 7 rounds in
  ``top_hot_line_c8`` and ``top_hot_line_l2_c8`` (seeds 1 to 3).
* Write-slot reservations. The end of a write reservation at another agent's command on the line
  of a waiting WriteBack is not reached in simulation, because no test mixes killed WriteBacks
  with cleans that hold write slots.
* Timing of the reservations. The L2 bank's oldest-request search works out the next head for
  both values of the T+2 kill for want of a slot and picks one by it, so the kill no longer runs
  through the search (proved equal to the former version). The kill order itself is still
  written under an enable that the kill drives (-182 ps). Writing the row and column of the
  requester whatever the kill would move this off the path, since a row of an unrecorded request
  is never read, but the register contents would then differ from the current design. The
  memory port's reservation units are not timed by ``make synth``.
* Memory-side grants in the L2 build. ``M = 32`` rests on a reading of the MSHR turnover, not on
  a proof or a check.
* Walk replay on a held line. The rule that a walk pass counts as a CBO in S2 only when it hit
  its own way is argued in the specification ("Maintenance") and asserted by
  ``tsd_l1_walk_hold_chk`` in every simulation, not proved.
* MSHR waiter order and the walk bound. ``P`` counts one pass-over per waiter ahead but not the
  pass-overs after install waits. ``P`` in cycles is checked only by ``top_maint_stream_c2`` and
  ``top_maint_stream_c8``.
* Install claims. A holder that gives up or lets lapse its claim rejoins the install order as
  the youngest, and the proofs (``free``, ``returns``) cover only a request that keeps its claim,
  with 6 requests in place of 24. A kept holder on another thread's LR/SC window holds off that
  window's SC. A pass held off a claimed line is not counted as an install wait. The factor 2 for
  a fence, an older request or a victim entry is not added on top of the install waits.
  ``top_bound_install_*`` and ``top_bound_retry_*`` run without CBOs.
* Walk progress limit and the bound. ``a_walk_progress`` fires after 8,192 cycles, far below
  ``B``, so a legal but long walk would fail it. No test has shown one.
* Another cache's dirty line after a clean. A line that another L1 held M or O at the
  CleanShared stays O and is written back again at its eviction. The data is correct.
* Dirty lines that move during a clean of everything. A dirty line that moves from an L1 not yet
  walked to one already walked is cleaned by neither, as the interface states ("Cleaning whole
  caches"). Closing it needs a dirty-at-start mark carried with the data, or a supplier that
  writes the line back as it hands it on.
* Two data transactions to one line at the memory side. ``tsd_l1_write_chk`` catches a second
  write of a line from one L1 at its commit, in simulation only.
* Own later requests to a line in progress. The L1's own-request kill cannot be reached while a
  way with a CBO in an MSHR is never a victim, so no test exercises it. It stays in as a second
  line of defence.
* Pipeline model, way choice. The model has one line and no victim choice, so the CBO way held
  in S1 and the replacement touch are not modelled. The model has no maintenance walk pass.
* Acceptance-cycle bypass of a load. The same-line condition of the bypass is not needed for
  function, but removing it moves responses and needs its own timing review.
* SECDED and poison. A poisoned word with one more flipped bit decodes as corrected at 16 of
  the 72 bit positions and loses its poison. No (72,64) code avoids this.
* Memory-port formal depth. The end-to-end properties are checked to 15 cycles only, and
  end-to-end progress is composed from stage proofs. The reservation ends for snarfed reads and
  given-up WriteBacks have no property of their own.
* Walk passes and pending row writes. A walk pass is not published as a pending row write. No
  test fails from this alone.
* L1 walk progress under core traffic. ``a_walk_progress`` restarts on every core pass offered
  at S0, so a walk that keeps replaying under traffic is caught only by the tests' 50,000-cycle
  limit or ``a_mshr_wait_bound``.
* L2 walk progress under traffic. A bank's walk issues only in cycles without a broadcast to the
  bank, so a broadcast stream can hold it back. Its bound is not stated.
* Lost side-read error events. An L1 drops a copy-out or supply ECC event when more than two side
  reads of one bank find errors while the log port is busy. ``OVERFLOW`` is set but the counts
  miss them.
* File size and repeated code. ``tsd_l1.sv`` (623 lines) is left whole, since it is wiring only.
  The AXI struct conversion is written three times.

Verification:

* SC checks of the reference model. Only SCs that directly follow their LR are held to succeed,
  so a spurious SC failure elsewhere is not caught. The model does not count an own-core
  cbo.flush or cbo.inval as ending a reservation (only ``top_own_cbo_resv_*`` checks it).
* rl operations behind a dropped store. Only the rl store is tested. The rl AMO, LR and SC meet
  the rule by construction.
* Error-log saturation. Only ``LOG_COUNT.UNCORR`` of L1 0 is saturated. ``CORR``, the L2 logs and
  ``ERR_COUNT`` are not.
* Interrupt timing. The one-cycle lag of ``irq_o`` after an error event is not checked.
* Maintenance effect under traffic. Only the clean and flush of everything and of one line are
  checked for their effect on memory, leaving out lines that moved between L1s. The one-L1
  operations are checked only without traffic.
* Full MSHR entry at the ports. Waiting and replaying look the same at the ports, so
  ``top_merge_full_c2`` shows only that the fifth request is no target.
* L2 walk meeting random traffic. The count of reads killed on walk-held lines is printed but
  not required under random traffic.
* Store runs with repeated bytes. When a younger buffered store repeats bytes already held,
  the reference model cannot tell which stores a perform took and leaves them out of the
  ordering checks (counted in each test's ``checker:`` lines).
* Line coverage of assignments. Verilator counts procedural statements only.
* Same-step writes in the benches. Only the pipeline bench and the top-level reset waits were
  searched for two nonblocking writes of one signal in one step.
* Start state in the simulator. ``make test`` starts the design from random two-state values,
  so the checkers' unknown-value checks cannot fail there. ``make test SIM_START=x`` is not in
  ``make ci``.
* Port gating by the reset level. No test needs the gate on the port readies and valids, and
  the layout does not time ``rst_ni`` to those outputs before placement.
* Cover points sampled at two cores. ``every_source_offers_beat`` counts 3 sources at two cores
  and 9 at eight without saying which.
* Random mixes in two simulators. One seed gives both simulators the same requests, but the
  start state differs, so a failure can be replayed in the other simulator only while the timing
  agrees.
* Seed lines of earlier failures. The lines named for a failing seed (such as
  ``top_random_atomics_errors_c2_seed107``) no longer replay their failures, because the benches
  now draw from their own streams. They still run as further random mixes.
* Hit mix in the order of threads. Which thread takes the last free miss in a cycle depends on
  the simulator's process order. The accept tests ran in the simulator only.

Checks not yet run
------------------

* Coverage in CI. ``make coverage-ci`` runs the 47 tests of ``dv/coverage/ci_tests.list`` on
  the two-core and unit benches and does not build the benches at three, five and eight cores.
  ``dv/coverage/ci_uncovered.list`` names the cover points it does not hit. Two of them, a
  ReadShared or ReadUnique snoop meeting a line in ``LS_COPY_I``, were hit by that set before
  the last RTL changes and no longer are. No test tried since hits them, and ``make coverage``
  has not been run on this tree, so they may now be unhit by every test.
* Eight-core reset sweeps under Verilator. ``top_reset_sweep_l2_c8`` stays out with the rest of
  the eight-core L2 bench. ``top_reset_sweep_c8`` passed under Verilator on seeds 2 and 3.
* Protocol model on two lines. No run has covered two lines with two IDs and the merged LR and
  SC together, because it does not finish within five minutes.
* Layout of the L1 and the L2 bank as wholes. The whole L1, the whole L2 bank and both MSHR files are
  laid out with four MSHRs, and the paths between top-level blocks are timed only against the
  port budgets.
* Minimum port delays. The minimum output delay counts from the ideal edge, so hold at an output
  does not see the capturing register's latency.
* Paths from an input straight to an output. Such a path is charged the clock tree latency once.
  Counting the maximum output delay from the same register was not tried.
* Gate-level simulation. ``make gate-sim`` runs without delays, and only the fabric's routed
  netlist is simulated. The walk monitor and the fabric's fairness phase run on the RTL only.
* Equivalence. ``make equiv`` leaves the registers free and does not pair them. There is no
  clock-crossing sign-off, because every block has one clock.
* Physical verification. No DRC or LVS of the merged GDS has been run. Only the router's DRC is
  checked, against the project's macro abstract.
* Timing arc at the fast corner. The fast library's non-unate XOR and XNOR arcs are dropped, and
  the macros are timed at BC with their WC figures.
* Memory-port proofs after the reservation change. ``safety``, ``progress`` and ``reserve`` were
  proved and ``bmc`` reached 15 cycles, each alone. ``reach`` was stopped before its verdict.
* Timing of the install claims. ``make synth`` has not measured the claims after the rewritten
  count and the exit from the install order.
* Seed sweep at eight cores. The eight-core runs on seeds 101 to 106 predate the last design mends and were not
  repeated, and the mixes at three and five cores have not been swept.
* Deepest fabric grant bound. ``make formal-full`` was stopped with ``progress_three_mem`` at 27
  of its 29 cycles.
* Memory-side queue beyond simulation and the CI proofs. ``make formal-full`` has not run on the fabric with the memory-side queue.
  ``top_reset_binv_l2_c8`` passed on seeds 1 to 3 in the simulator and on seed 1 under
  Verilator, but stays out of ``make coverage-ci``.
* Core counts 3 to 7. ``make lint`` covers 2 and 8 cores and ``make elab`` 5 and 8. Slang at 3 to
  7 cores and Verilator at 3, 5 and 7 were run by hand on tree b263d3b and passed. Twelve tests
  run at 3 and 5 cores, no test runs at 4, 6 or 7, and no build at 3 to 7 cores has been
  synthesized.
