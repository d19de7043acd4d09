Known issues
============

Each entry is a feature not yet built, a target not met, a failing test, a cover point not hit, a
weakness or a check not yet run, with its reason. A failing test named here is also listed in
``dv/known_failures.list`` with the first check it must fail on, and ``make test`` fails if it
passes or fails on another check. A release needs none of the first three kinds and no known data
corruption or hang.

Features not yet built
----------------------

None.

Release blockers
----------------

* Install claims. ``I``, ``J`` and the MSHR wait of the response-time bound are proved only for a
  request that keeps its claim until it merges, allocates or finishes.
* Memory-side orders. The slot reservations are proved at a reduced size with a modelled client,
  and the wait of a recorded request only to 40 cycles from reset.
* Kill rounds on a hot line. The line order bounds the kill rounds of the request that holds its
  L1's record, not those of another request of the same L1 killed meanwhile.
* Clock before repair. ``make synth`` times the L1, the L2 bank and both full-size builds below
  400 MHz with ideal clocks (see "Targets not met"). Every entry of ``make pnr`` passes after
  repair (README, "Layout").

Targets not met
---------------

=========================================== =============================================================
target                                      best figure (make target, tree) and reason
=========================================== =============================================================
L1 timing before repair                     -319 ps with ideal clocks on the written netlist, +73 ps by the
                                            layout estimate (``make synth``, 3c0dfa5). The worst paths end at
                                            the install claims' wake register
                                            (``u_tag_pipe.u_decide.u_claims.wake_q``), reached from the MSHR
                                            install, which arrives at about 1,120 ps, and from the snoop
                                            input through the S2 outcome. Taking the install compare off the
                                            path (precomputed per MSHR, or a registered install) was not
                                            tried. If the snoop input still misses, the snoop broadcast needs
                                            one more register stage
L2 bank timing before repair                -270 ps with ideal clocks, +12 ps by the layout estimate (``make
                                            synth``, 3c0dfa5). The worst paths run from T+4 into the bank's
                                            tag write register, from that register into the reservations'
                                            kill order, and from T+2 through the kill for want of a slot into
                                            the reservation unit (see "Timing of the reservations")
full-size design timing before repair       -376 ps (bus-only) and -214 ps (L2 build) by the layout estimate
                                            (``make synth``, 3c0dfa5). With ideal clocks the worst paths
                                            (-76,883 ps and -64,612 ps) run from the reset synchronizer
                                            through one buffer inside an L1 that drives about 13,650 loads, a net
                                            that only layout buffers. Timed alone inside the tops, the L1
                                            misses by 250 ps and 585 ps and the L2 bank by 66 ps
=========================================== =============================================================

* CI time. ``.ci/run`` took 31.2 minutes at best on eight otherwise idle cores (tree 5987752, and
  31.5 minutes on tree 40cd08d), above the 30 minutes of the target. The coverage step took 13.3
  minutes of it (its compile 5.9 minutes and 35 processor-minutes), and the lint, test,
  elaboration, mutant and formal steps together 19.4 minutes. It was not run on two cores, where by
  the processor times in the test plan it needs at least 42 minutes.

Layout sign-off
---------------

* Every one of the 22 entries passes, each on a tree with the RTL and constraints of this one
  (README, "Layout").
* The L1's perform-record outputs (``l1_perf_o``) are not timed in the ``tsd_l1`` entry, because
  the top leaves them open and only the testbench's monitors read them. Their slot 2 follows the
  atomic write stage's late valid and missed setup at WC by 15.92 ps when it was timed.
* The L2 read beats run from ``tsd_l2_mem`` registers through the bank (``mem_bank_rd_i`` to
  ``bank_bus_beat_o``) and back through the beat pick of ``tsd_l2_mem``. The bank's beat outputs
  are due at 70% of the period and ``tsd_l2_mem`` takes them at 30%, so no block check covers the
  whole chain, and only ``make synth`` times it, with ideal clocks.
* ``tsd_mem_port`` (71,559 cells), ``tsd_l2_bank`` (77,507 with four MSHRs) and ``tsd_tag_pipe``
  (41,879 cells) are past the 40,000 cells up to which a block is laid out whole, and are still
  laid out whole.
* Hold slack at BC ends below the 20 ps margin, still positive, in 16 entries, least in
  ``tsd_l2_bank`` (3.39 ps), ``tsd_snoop_pipe`` (5.18 ps) and ``tsd_l2_data`` (9.94 ps).
  ``tsd_l2_mem`` meets setup at WC by 18.49 ps.
* The power straps over the macros miss some M4 to M5 vias (56 in the whole L1, 328 in the whole
  L2 bank, 18 in ``tsd_mem_port``, counted on an earlier layout and not counted again). Every power
  shape is connected, but no IR drop analysis is run.
* The clock trees of the whole L1 and L2 bank had a skew of 273 ps and 279 ps or more on an earlier
  layout, and the L1's tree put up to 495 ps of latency before a register, which the outputs
  (counted from the ideal edge) are charged. These were not measured again.
* In ``tsd_l1_bus_port`` the router did not keep a non-default spacing rule at 2 places on an
  earlier layout, with no DRC violation reported. This was not checked again.
* The flow runs no check for unconstrained endpoints, unclocked registers or combinational loops.
  Layouts of ``tsd_l1``, ``tsd_l2_bank`` and ``tsd_l2_mshr`` on an earlier tree were checked by
  hand and showed none. The current layouts were not.

Failing tests
-------------

* ``top_id_full_c8``: it requires all 64 transaction IDs busy at once and reaches 58 (below).

Cover points not hit
--------------------

Each point is named with its reason in ``dv/coverage/known_uncovered.list``, so the coverage run
reports it without failing. All but the first cannot be reached.

* All 64 IDs busy (``all_ids_busy``). Not reached, and no rule forbids it. With the 32 read slots
  held, only WriteBacks and cleans add lines, the channel sends one line every two cycles, and the
  second clean of each L1 is killed before its first line is sent (58 IDs in ``top_id_full_c8``).
* An aq request while a release of its thread is pending. The thread is not ready while a release
  store is in its store buffer.
* Rule 1, and a fill and a pass writing state in one set in one cycle. Rules 2 and 3 replay every
  such pass before it writes.
* Another agent's Upgrade answered or committed on ``LS_E`` or ``LS_M``. An Upgrade comes from an S
  or O copy.
* The window kill of an Upgrade. A window opens only on a line held E or M, so no other cache can
  upgrade it.
* The own-Upgrade kill alone. By the grant, an Upgrade whose line was taken has become a
  ReadUnique, which is killed too.
* An own request killed by this cache's ordered WriteBack. A miss, CBO or walk pass to a line in
  the writeback buffer waits for the entry (``a_no_own_request_on_ordered``).

Weaknesses not yet mended
-------------------------

Protocol, bounds and proofs:

* Replay behind a notice. A miss to a line that another MSHR of its L1 carries as its
  clean-eviction notice replays without a wait while that request is in the window. The
  response-time bound has no term for these replays. A request is in the window for at most
  five cycles at a time, and each retry of it re-enters the window only after a new grant, so the
  replays end with the kill rounds of that request, which the line order bounds only as stated
  under "Kill rounds on a hot line".
* Notice queue. A bank drops a notice when its queue of four is full, and the notice of a miss
  that completes by snarf is lost. Both leave a presence bit set, which costs a needless
  BackInvalidate. The drops are counted by the bank bench only.

* Local response bound, MSHR atomic targets. The 7 cycles after a local response becomes urgent
  were derived for S3 loads, pipeline atomics and one urgent line-buffer response. A run of MSHR
  atomic targets answering from A2 is only argued, and no test drives it.
* Fabric grant bound depth. ``make formal`` bounds the grant proofs to 30 cycles with two L1s, and
  to 20 with the memory side or three L1s (27 for the retry bound). ``make formal-full`` reaches 30
  cycles, with ``progress_three_mem`` stopped at 27 of its 29. Eight L1s are checked only in
  simulation.
* Transaction IDs in the bound. The ``F`` term needs every WriteBack and BackInvalidate to free its
  ID within ``H`` cycles. The check runs in every test, but no test has all 64 IDs busy (at most 58,
  in ``top_id_full_c8``).
* Memory-side kills within one L1. The reservation order is proved by induction only on
  ``tsd_slot_rsv`` alone at two or three L1s, with the take rules modelled, and the wait of a
  recorded request only to 40 cycles. No test measures how long a request that left without a
  commit stays recorded, and a new request of its entry on another line keeps its place.
* Kill rounds on a hot line. An L1 holds one record, so a request of that L1 killed on another line
  is not ordered, nor is the hand-on of the record within an L1. Memory-side kills and
  BackInvalidates of a recorded line are not counted as rounds. ``line_order`` is bounded to 30
  cycles, not proved. No request lost more than 7 rounds in ``top_hot_line_c8`` and
  ``top_hot_line_l2_c8`` (seeds 1 to 3).
* Write-slot reservations. The end of a write reservation at another agent's command on the line of
  a waiting WriteBack is not reached, because no test mixes killed WriteBacks with cleans that hold
  write slots.
* Timing of the reservations. The oldest-request search reads the registered kill order and works
  out its events for both values of the T+2 kill for want of a slot, so the kill picks between them
  last. The kill order is still written under an enable that the kill drives. Writing the
  requester's row and column whatever the kill would take it off the path, because a row of an
  unrecorded request is never read, but the registers would then hold other values and it was not
  tried. The memory port's reservation units are not timed by ``make synth``.
* Memory-side grants in the L2 build. ``M = 32`` rests on a reading of the MSHR turnover, not on a
  proof or a check.
* Walk replay on a held line. The rule that a walk pass counts as a CBO in S2 only when it hit its
  own way is argued in the specification and asserted by ``tsd_l1_walk_hold_chk``, not proved.
* MSHR waiter order and the walk bound. ``P`` counts one pass-over per waiter ahead but not the
  pass-overs after install waits, and ``P`` in cycles is checked only by ``top_maint_stream_c2`` and
  ``top_maint_stream_c8``.
* Install claims. A holder that gives up or lets lapse its claim rejoins the install order as the
  youngest, and the proofs cover only a request that keeps its claim, with 6 requests in place of
  24. A kept holder on another thread's LR/SC window holds off that window's SC. A pass held off a
  claimed line is not counted as an install wait. The factor 2 for a fence, an older request or a
  victim entry is not added on top of the install waits. ``top_bound_install_*`` and
  ``top_bound_retry_*`` run without CBOs.
* Walk progress limit. ``a_walk_progress`` fires after 8,192 cycles, far below ``B``, so a legal but
  long walk would fail it. No test has shown one.
* Another cache's dirty line after a clean. A line that another L1 held M or O at the CleanShared
  stays O and is written back again at its eviction. The data is correct.
* Dirty lines that move during a clean of everything are cleaned by neither walk ("Interface",
  "Maintenance engine"). Closing this needs a dirty-at-start mark carried with the data, or a
  supplier that writes the line back as it hands it on.
* Two data transactions to one line at the memory side. ``tsd_l1_write_chk`` catches a second write
  of a line from one L1 at its commit, in simulation only.
* Own later requests to a line in progress. The L1's own-request kill cannot be reached while a way
  with a CBO in an MSHR is never a victim, so no test exercises it. It stays as a second guard.
* Pipeline model. It has one line and no victim choice, so the CBO way held in S2, the replacement
  touch and the maintenance walk pass are not modelled.
* Acceptance-cycle bypass. Its same-line condition is not needed for function, but removing it
  moves responses and needs its own timing review.
* SECDED and poison. A poisoned word with one more flipped bit decodes as corrected at 16 of the 72
  bit positions and loses its poison. No (72,64) code avoids this.
* Memory-port formal depth. The end-to-end properties are checked to 15 cycles only, and progress
  is composed from stage proofs. The reservation ends for snarfed reads and given-up WriteBacks
  have no property of their own.
* Walk passes are not published as pending row writes. No test fails from this alone.
* L1 walk progress under core traffic. ``a_walk_progress`` restarts on every core pass offered at S0,
  so a walk that keeps replaying under traffic is caught only by the tests' 50,000-cycle limit or
  ``a_mshr_wait_bound``.
* L2 walk progress under traffic. A bank's walk issues only in cycles without a broadcast to the
  bank, so a broadcast stream can hold it back. Its bound is not stated.
* Lost side-read error events. An L1 drops a copy-out or supply ECC event when more than two side
  reads of one bank find errors while the log port is busy. ``OVERFLOW`` is set but the counts miss
  them.
* File size and repeated code. ``tsd_l1.sv`` (623 lines) is left whole, since it is wiring only. The
  AXI struct conversion is written three times.

Verification:

* Cancel of a queued clear at the ports. ``top_pr2_snarf_l2_c2`` shows the snarf commit that
  follows c's notice, 6 to 11 cycles later, but the bus does not show whether the clear was still
  queued then. The cancel itself is shown only by the bank bench (``l2_bank_presence_s1``,
  ``notices``).
* Rounds of the presence tests. Their line pickers loop without a time step when no unused L1 set
  or L2 slice is left, which happened at 64 rounds of ``top_pr2_snarf_l2_c2``. With the 32 rounds
  of the suite they finish, but more rounds would hang the test rather than fail it.

* SC checks. Only SCs that directly follow their LR are held to succeed, so a spurious SC failure
  elsewhere is not caught. The model does not count an own-core cbo.flush or cbo.inval as ending a
  reservation (only ``top_own_cbo_resv_*`` checks it).
* AMO dropped in A2 on an E line. An AMO or SC that hits E turns the line to M in S2, and a drop in
  A2 leaves it M with unchanged data. The L1 unit bench's model marks a line M only when the
  atomic performs, so in a trial run a drop on an E line by a CleanShared failed its owner check
  while the data stayed right. No committed L1 unit test makes that sequence, and whether the
  top-level drop tests meet an E line was not counted. No test drops one operation in A2 twice,
  because the replay of a dropped pass goes through an MSHR once its line is no longer writable.
* rl operations behind a dropped store. Only the rl store is tested. The rl AMO, LR and SC meet the
  rule by construction.
* Error-log saturation. Only ``LOG_COUNT.UNCORR`` of L1 0 is saturated, not ``CORR``, the L2 logs or
  ``ERR_COUNT``.
* Interrupt timing. The one-cycle lag of ``irq_o`` after an error event is not checked.
* Maintenance effect under traffic. Only the clean and flush of everything and of one line are
  checked for their effect on memory, leaving out lines that moved between L1s. The one-L1
  operations are checked only without traffic.
* Full MSHR entry at the ports. Waiting and replaying look the same at the ports, so
  ``top_merge_full_c2`` shows only that the fifth request is no target.
* L2 walk meeting random traffic. The reads killed on walk-held lines are printed, not required.
* Store runs with repeated bytes. When a younger buffered store repeats bytes already held, the
  model cannot tell which stores a perform took and leaves them out of the ordering checks (counted
  in each test's ``checker:`` lines).
* Line coverage of assignments. Verilator counts procedural statements only.
* Same-step writes in the benches. Only the pipeline bench and the top-level reset waits were
  searched for two nonblocking writes of one signal in one step.
* Start state. ``make test`` starts the design from random two-state values, so the checkers'
  unknown-value checks cannot fail there, and ``make test SIM_START=x`` is not in ``make ci``.
* Port gating by the reset level. No test needs the gate on the port readies and valids, and the
  layout does not time ``rst_ni`` to the gated outputs before placement. The gate on
  ``l1_core_rsp_o`` is needed by the top-level benches' in-reset check at their first clock edge.
* Cover points sampled at two cores. ``every_source_offers_beat`` counts 3 sources at two cores and
  9 at eight without saying which.
* Random mixes in two simulators. One seed gives both simulators the same requests, but the start
  state differs, so a failure can be replayed in the other simulator only while the timing agrees.
* Seed lines of earlier failures (``top_random_atomics_errors_c2_seed107`` and the like) no longer
  replay their failures, because the benches draw from their own streams. They still run as further
  random mixes.
* Hit mix in the order of threads. Which thread takes the last free miss in a cycle depends on the
  simulator's process order. The accept tests ran in the simulator only.

Checks not yet run
------------------

* Coverage of the CI set. ``make coverage-ci`` runs the tests of ``dv/coverage/ci_tests.list`` on
  the two-core and unit benches and builds no bench at three, five or eight cores. ``make
  coverage`` over every test has not been run on this tree.
* Eight-core reset sweeps under Verilator. ``top_reset_sweep_l2_c8`` stays out with the rest of the
  eight-core L2 bench, and ``top_reset_sweep_c8`` passed under Verilator on seeds 2 and 3 only.
* Protocol model on two lines. No run covers two lines with two IDs and the merged LR and SC
  together, because it does not finish within five minutes.
* Layout of the L1 and the L2 bank as wholes. The whole L1, the whole L2 bank and both MSHR files
  are laid out with four MSHRs, and the paths between top-level blocks are timed only against the
  port budgets.
* Minimum port delays. The minimum output delay counts from the ideal edge, so hold at an output
  does not see the capturing register's latency.
* Paths from an input straight to an output are charged the clock tree latency once. Counting the
  maximum output delay from the same register was not tried.
* Gate-level simulation. ``make gate-sim`` runs without delays, and only the fabric's routed netlist
  is simulated. The walk monitor and the fabric's fairness phase run on the RTL only.
* Equivalence. ``make equiv`` leaves the registers free and does not pair them. There is no
  clock-crossing sign-off, because every block has one clock.
* Physical verification. No DRC or LVS of the merged GDS has been run. Only the router's DRC is
  checked, against the project's macro abstract.
* Fast corner arcs. The fast library's non-unate XOR and XNOR arcs are dropped, and the macros are
  timed at BC with their WC figures.
* Seed sweep at eight cores. The eight-core runs on seeds 101 to 106 were made before the last
  design mends and were not repeated, and the mixes at three and five cores have not been swept.
* Deepest fabric grant bound. ``make formal-full`` was stopped with ``progress_three_mem`` at 27 of
  its 29 cycles.
* Memory-side queue beyond simulation and the CI proofs. ``make formal-full`` has not run on the
  fabric with the memory-side queue. ``top_reset_binv_l2_c8`` passed on seeds 1 to 3 in the
  simulator and on seed 1 under Verilator, but stays out of ``make coverage-ci``.
* Core counts 3 to 7. ``make lint`` covers 2 and 8 cores and ``make elab`` 5 and 8. Slang at 3 to 7
  cores and Verilator at 3, 5 and 7 were run by hand on tree b263d3b and passed. Twelve tests run at
  3 and 5 cores, none at 4, 6 or 7, and no build at 3 to 7 cores has been synthesized.
