Known issues
============

This list holds every feature not yet built, every target not yet met, every test that fails
and every weakness found by a test, a model, a proof or a reading of the RTL that is not yet
mended. A failing test named here is also listed in ``dv/known_failures.list`` with the text
of the first check it is expected to fail on. ``make test`` reports such a test without
failing, but fails when it passes or fails on another check. A release has none of the first
three kinds and no known data corruption or hang, so this list also says which entries stand
in the way of a release.

Features not yet built
----------------------

None. Every unit runs at the top level in its build.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - best figure, and the make target that measured it
   * - Response channel busy, L2 build, every victim held in an L1
     - 66.8% against 85% (``make test``, ``top_perf_stream_binv_l2_c8``). Every miss needs a
       BackInvalidate, and the one memory-side request slot of the fabric caps them near one
       every three cycles. Two attempts were made (taking the next BackInvalidate in the
       cycle the held one is granted, and shorter L2 MSHR occupancy), which raised the figure
       from 50.0%. A queue of memory-side requests in the fabric is the next step. With a
       cold L2 the target is met (85.5%, ``top_perf_stream_l2_c8``).
   * - L1 accept rate, L2 build, eight cores
     - 0.79 to 0.89 requests per cycle (the lowest L1 at 0.794) against 0.9 (``make test``,
       ``top_perf_accept_l2_c8``). The tree before the T+3 victim pick gave 0.81 to 0.90 with
       the same seed. With seed 2 the order reverses (lowest 0.786 with the T+3 pick, 0.748
       with the victim at T+2), so the figure moves with the victim choices rather than with
       the stage itself.
       Two cores and the bus-only build meet the target.
   * - L1 timing before repair
     - ``make synth`` closes the L1 by 19 ps by the layout estimate. With ideal clocks before
       repair three groups of paths still miss, with a total negative slack of 3,822 ps: a
       thread queue register to the data macro write enables (-60 ps), ``bus_l1_snoop_i`` to a
       store-buffer entry (-59 ps) and ``core_l1_req_i`` to the data macro write enables
       (-59 ps). Timing the written netlist again with the same libraries also shows an MSHR
       entry to the oldest MSHR waiter at -121 ps, which the run's own reports do not list.
       The S0 pick from the thread queues needs its candidates registered a cycle ahead. Two
       further changes were taken out again: a bank claim from S0 that let the side port and
       the macro enables wait for no pass decision (the eight-core accept rate fell to 0.892
       against 0.9), and an S2 window check from T+1 instead of T, which changes hazard rule 3
       and fails the unit testbench's store-against-snoop check.
   * - L2 bank timing before repair
     - ``make synth`` (L2 bank part) meets the clock for one L2 bank by 17 ps by the layout
       estimate. With ideal clocks before repair the AXI read data misses by 158 ps through
       the fill bypass into the array write stage, and the sweep's write mask by 79 ps. The
       victim way is now picked at T+3 and its paths keep 59 ps or more. Runs of nearly the
       same design differ by up to 200 ps on these paths, so the figures are not stable. A
       trial that also took the exact T+3 pick into the walk's retry missed by 493 ps, so a
       walk pass retries on every way the miss ahead may pick.

Layout sign-off
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - block or unit
     - state (``make pnr``)
   * - ``tsd_data_array``
     - Routed with no DRC violation and setup met (+106.70 ps at WC), but hold fails at both
       corners: -36.54 ps at BC and -20.97 ps at WC, on at least eight pins of each corner.
       The worst runs from the input ``h4_da_side_req_i[204]`` through the write-data SECDED
       encoder (XOR2x2) and the write-data select (AO32x1) to ``wd_in[32]`` of a
       ``fakeram7_128x64`` macro, and at WC also to ``addr_in[5]``. The macros' clock pins sit
       138 ps into the clock tree at BC, while the input's 50 ps minimum delay counts from the
       ideal clock edge, so the repair would have to pad these inputs by that much. The fix is
       left to the RTL (a register between the side port and the macro inputs).
   * - ``tsd_l2_tags``, ``tsd_snoop_pipe``
     - Detailed routing finishes with DRC violations at the pin edges of the
       ``fakeregfile_128x64`` macros: 1,855 in the L2 tags (16 macros, 1,411 of them against
       VDD or VSS, 96 shorts) and 457 in the snoop pipeline's duplicate tags (2 macros, 193
       against VDD or VSS, 102 shorts), nearly all on M4. The macro's VDD and VSS rails on M4
       end 48 nm from its pin edge, so a wire that reaches a pin breaks spacing to the rail.
       Extraction then refuses the layout, so neither the unrouted-net count nor any slack is
       reported. These arrays need another macro shape or a pin-access fix in the layout
       settings.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_perf_accept_l2_c8``, ``top_perf_stream_binv_l2_c8``
     - Targets not met (see above).

Cover points not hit
--------------------

These cover points of the test plan were not hit by the tests that ran in ``make coverage``.
Each is named, with its reason, in ``dv/coverage/known_uncovered.list``, so the run reports it
without failing. None was shown to be unreachable, so each wants a directed test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - points not hit
   * - line state x processor event
     - cbo.zero in ``LS_COPY_I``, and cbo.clean, cbo.inval and cbo.zero in ``LS_UPG_O``
   * - line state x snoop command
     - another agent's command meeting this cache's line: CleanInvalid in ``LS_COPY_I``,
       CleanShared, MakeInvalid and MakeUnique in ``LS_COPY_O``, MakeInvalid in ``LS_E``
       (answer and commit), MakeInvalid committing on ``LS_UPG_O``, MakeUnique in
       ``LS_UPG_S``, and an Upgrade granted after its requester lost the line meeting the new
       holder in ``LS_E`` or ``LS_M``
   * - kill reasons
     - the own-Upgrade kill alone
   * - MSHR and errors
     - an errored fill with exactly three targets, a reset while an MSHR snarfs
   * - writeback buffer
     - an own request killed by this cache's ordered WriteBack
   * - pipeline hazards
     - rule 1 (a commit and a pass writing one line's state in one cycle), a fill and a pass
       writing state in one set in one cycle
   * - ordering
     - an aq request while a release of its thread is pending
   * - bus
     - all 64 transaction IDs busy

Weaknesses not yet mended
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - found by, and state
   * - Repeated waits for an install
     - Found by reading the RTL. A pass that finds the MSHR of its line full or serving waits
       for its install, and the response-time bound counts that wait once (factor 2). When the
       pass comes back, other threads can have filled a new entry on the line again, so a pass
       can wait more than once. No run has shown it, and nothing in the design ages such a pass.
   * - Fabric grant bound, proof depth
     - Every requester that A2 passes over ages, so each held request has the bound that the
       specification derives (design review DF-1). The formal proofs of the grant bounds are
       bounded. ``make formal`` checks them to 20 cycles from reset with two L1s and the memory
       side and with three L1s and the memory side, and the retry bound to 27 cycles with three
       L1s, so with three L1s only requests that start in the first 2 cycles, and no
       memory-side request, are covered in CI. ``make formal-full`` goes to 30 cycles (two L1s
       and the memory side, and the retry bound with three L1s) and 29 cycles (held request,
       three L1s and the memory side) and runs outside CI. Eight L1s are checked only in
       simulation (``fabric_fairness`` and the fabric checker in every test).
   * - Transaction IDs in the response-time bound
     - The bound's ``F`` term rests on every WriteBack and BackInvalidate freeing its ID within
       ``H`` cycles of its grant. Every top-level test checks that no stretch without a free ID
       lasts longer than ``H + 1`` cycles, but no top-level test has run out of IDs, so the
       check has never been exercised there. Only the fabric test's ``exhaust`` phase, whose
       agents hold their beats on purpose, runs out of IDs.
   * - Memory-side kills within one L1
     - The memory-side term ``K`` counts the reservations of the other MSHRs of a request's own
       L1 once each, which holds only if the L1 presents its killed requests oldest first (see
       "Retry order inside an L1"). A reservation whose requester is not broadcast for 255
       cycles is dropped, and the request then starts again from its next kill. Neither case
       was seen: every reservation of ``top_mem_wait_c8`` and ``top_mem_wait_l2_c8`` was taken.
   * - Memory-side reservations in the L2 build
     - The L2 build's reservation wait ``R`` assumes that the held requests of the other L1s
       take at most 7 of the 8 MSHRs of a bank that free in one turnover. A bank's MSHR
       turnover is longer than its hold delay of 224 cycles, so another L1 can hold again
       within it, and the assumption is not proved. In the bus-only build the same count holds
       for AXI latencies below 320 cycles. ``top_mem_wait_c8`` runs at 333 cycles, past that
       limit, and its longest reservation took 375 cycles against ``R = 711``.
   * - Write-slot reservations
     - The memory port reserves write slots as it does read slots, but no test runs out of
       write slots, so a write reservation has never been made in simulation. Only the
       ``reserve`` proof and the concurrent assertions cover them. The memory-port unit test
       takes the number of held slots from the design when it judges a read kill, and leaves
       the rule for holding them to the bound checker.
   * - Timing of the reservations
     - ``make synth`` was not run after the slot and MSHR reservations went in. The L2 bank's
       kill decision at T+2 now adds the held reservations to the reserved MSHRs before its
       compare, and the memory port counts its free slots in the broadcast cycle.
   * - Memory-side grants in the L2 build
     - The grant wait of the L2 build counts one BackInvalidate grant for each of the 32 L2
       MSHRs (``M = 32``), by a reading of the MSHR turnover, not by a proof or a check.
   * - Retry order inside an L1
     - Reading of the bound: the fabric's retry bound counts from a retry presented in the
       cycle after its kill. The L1's bus port picks its next entry round robin after every
       grant, so a killed MSHR can wait behind every other requesting entry of its L1.
   * - MSHR waiter order
     - A freed MSHR goes to the oldest pass refused for want of one (``tsd_mshr_waiters``),
       which keeps ``top_perf_stream_c8`` and ``top_contend_c8`` within the bound. A waiter
       that does not come back within 64 cycles is dropped and re-enters behind the others,
       which the bound does not count. The maintenance walker is one of the waiters, and its
       bound ``P`` holds for one stay in the order. A walk whose pass keeps replaying for its
       line or set for 64 cycles while it is the oldest waiter is dropped and waits again from
       the back. The
       count of 24 is asserted in every simulation, but ``P`` in cycles is checked only by
       ``top_maint_stream_c2`` and ``top_maint_stream_c8`` and is not proved.
   * - Repeated cleans of one line by a walk
     - A line stays O after this L1's own CleanShared has written it to memory, so a walk that
       goes back to an earlier position after a replay cleans such a line again. A trace of
       ``top_maint_miss_behind_c2`` showed up to three walk MSHRs allocated for one line
       in one walk. The data is correct, but the walk takes longer and uses more bus cycles.
   * - Dirty lines that move during a clean of everything
     - By design (specification, maintenance): under core traffic a dirty line that moves
       from an L1 whose walk has not reached it into one whose walk has passed it is cleaned
       by neither walk, so memory can be older than a store that performed before ``START``.
       A verification run of ``CLEAN`` with ``SCOPE`` ALL under random traffic showed it (two
       L1s, seed 1). Closing it needs either a mark on lines that were dirty at ``START``,
       carried with the data on a transfer, or a supplier that writes the line to memory as
       it hands it on, ordered before any later write of the line.
   * - Two data transactions to one line at the memory side
     - Before the last fixes, ``top_random_atomics_c2`` and ``top_maint_c2`` saw a second AXI
       write burst to a line while the first was outstanding: an L1's own WriteBack of a line
       was ordered while its own CleanShared of that line, which had supplied the data, still
       waited for the memory acknowledgment. Two guards are now in: a way with a CBO in an
       MSHR is never a victim, and an ordered MSHR or WriteBack kills its own L1's later
       requests to the line until it completes. Both tests pass. The walk's one-line-a-cycle
       rate had made the same case appear in ``top_maint_reset_c2`` (seed 1, L1 1, line
       0x405005, cycle 4,138) on the tree before the guards. The bound checker
       ``tsd_l1_write_chk`` now catches a second write of a line from one L1 at its commit, in
       simulation only.
   * - Own later requests to a line in progress
     - An ordered MSHR or WriteBack kills its own L1's later requests to the line until it
       completes. ``a_one_data_txn_per_line`` checks the result at the fabric in every test,
       and the fabric's part is proved (``make formal``, ``one_line``). The L1's part has no
       test that reaches it: with the own-request kill taken out of the MSHR entry, or out of
       the writeback buffer (each applied to a copy), ``top_maint_c2`` and
       ``top_random_atomics_c2`` still pass, because a way with a CBO in an MSHR is never a
       victim and the case no longer arises on their seeds. With that guard also taken out,
       both tests fail on ``a_one_data_txn_per_line``.
   * - Pipeline model, way choice
     - The pipeline model has one line and no victim choice. The CBO way that S1 holds while
       the CBO is in S2 and the registered replacement touch are therefore not modelled. The
       other timing changes of the pipeline are in the model and ``make model`` passes with
       them.
   * - Response-time bound and the registered completion
     - A WriteBack's kills now last one cycle longer, because the writeback buffer registers
       the completion. The bound's kill rounds were not recomputed for it.
   * - Acceptance-cycle bypass of a load
     - A fault that removes the same-line condition from the bypass passed
       ``top_random_c2_s1`` and ``top_sets_c8``. Either the other conditions cover it or no
       test reaches the case. Not yet settled.
   * - SECDED and poison
     - A poisoned word with one more flipped bit decodes as corrected at 16 of the 72 bit
       positions, so its poison is lost. No (72,64) code avoids this at every position.
   * - Memory-port formal depth
     - The memory port's end-to-end properties (no AXI ID in use twice, two beats per accepted
       read, one completion per write) are checked only to 15 cycles. Its progress is proved
       stage by stage (``progress``), and the end-to-end bound is composed from those stages in
       the specification, not proved as one property. The slot reservation is proved by
       induction (``reserve``), and with its hold delay of 96 cycles no bounded task reaches a
       held slot.
   * - SC checks of the reference model
     - An SC must succeed only where it directly follows its LR, no younger request of its
       thread was accepted before it answered, no other local thread had a window on the line
       and no window block can be in force. A spurious SC failure outside that case is not
       caught, and in the lock loops of ``top_lrsc_window_c8`` only a few SCs are held to
       their window. A failed SC whose reservation was gone at its acceptance is checked for
       no bus request only while no other request of its core on the line is in flight, which
       holds 107 of 375 failed SCs (``make test``, ``top_random_amo_lrsc_c8``). The
       specification does not say whether a thread's own cbo.flush or cbo.inval clears its
       reservation, whether a core's own line stays dirty after its cbo.clean, or whether an
       rl store that answers with the sticky error still writes.
   * - Error-log saturation
     - ``top_err_saturate_*`` saturate only ``LOG_COUNT.UNCORRECTABLE`` of L1 0. The
       ``CORRECTED`` count needs 65,536 corrected reads, and a corrected row is written back,
       so each would need its own injection. No L2 bank's log is saturated, and ``ERR_COUNT``
       cannot reach 2^32 errors in simulation.
   * - Interrupt timing
     - The one-cycle lag of ``irq_o`` is checked exactly only for the two ECC classes after a
       write of ``ERR_IRQ_EN`` or ``ERR_STATUS``. The lag after an error event is not checked.
   * - Maintenance effect under traffic
     - Under traffic only the clean and flush of everything and of one line are checked for
       their effect on memory (``top_maint_traffic_*``). The one-L1 operations are checked for
       their effect only without traffic (``top_maint_ops_*``).
   * - Full MSHR entry at the ports
     - A pass that meets an entry with four targets waits for that MSHR's install rather than
       replaying. At the ports waiting and replaying look the same, so ``top_merge_full_c2``
       shows only that the fifth request is no target and that the line is read once.
   * - Lost side-read error events
     - By design (specification, register block): an L1 drops a copy-out or supply ECC event
       when more than two side reads of one bank find errors while its higher-priority events
       hold the log port. The log then shows ``OVERFLOW``, but the counts miss the dropped
       errors.
   * - L2 walk progress under traffic
     - Reading of the walk: a bank's walk issues only in cycles without a broadcast to that
       bank, and a pass retries for as long as an MSHR or an older transaction holds its way.
       A stream of broadcasts to one bank, or one line refetched without pause, can hold the
       walk back. Its bound is not stated. The walk checker's ``a_walk_progress`` counts only
       unbroken runs of cycles with a free tag-read slot, so under broadcasts the operation's
       50,000-cycle limit in ``top_maint_l2_c2`` and ``top_maint_l2_c8`` is the only check.
       Each retry also drops the walk pass behind it, so a way held for long costs a pass every
       three cycles.
   * - Walk passes and pending row writes
     - A walk pass is not published as a pending row write, so a walk replaying on a line
       that is being copied out cannot hold off the copy-out's row read. No test fails
       without this alone: ``top_maint_l2_c8`` hung only when an invalid way's old tag also
       sent a second walk position to the same row, which the own-way rule now prevents.
   * - L1 walk progress under core traffic
     - The walker checker's ``a_walk_progress`` counts only cycles in which no core pass is
       offered at S0, and any such offer starts the count again. A walk that keeps replaying
       while its own threads stay busy is caught only by the 50,000-cycle limit of the
       maintenance tests, or by ``a_mshr_wait_bound`` when it waits for an MSHR.
   * - L2 walk meeting random traffic
     - ``l2_bank_walk_s1`` and ``l2_bank_walk_s2`` show reads killed on lines the walk holds in a
       directed case. Under random traffic the count of such meetings is printed but not
       required, because with some seeds the traffic and the walk never share a line.
   * - Store runs with repeated bytes
     - A store perform gives the merged word but not the stores it took. When a younger
       buffered store of the thread writes bytes with the values the entry already holds, runs
       of more than one length match. The reference model then retires the shortest run and
       marks the other stores as possibly performed. Those stores are left out of the ordering
       checks of fences, releases and atomics and of the final check, and a load of their
       bytes may read either their data or memory. Each test prints the count of such
       performs in its ``checker:`` lines. The L1 unit testbench (``tsd_l1_core_bfm``) also
       takes the shortest run but keeps the other stores pending, so a store that an entry did
       merge in such a run would stay pending there and make a later perform of its word match
       no run.
   * - Line coverage of assignments
     - Verilator counts procedural statements only, so continuous assignments are not in the
       line figures of ``make coverage``.
   * - Coverage runs from zeros
     - ``make coverage`` starts every variable at zero. From Verilator's random two-state start,
       a reset synchronizer output that starts low gives no falling edge, so flops with an
       asynchronous reset keep their random value until the first clock edge and the register
       block checker's ``a_reset_ready`` fails in that cycle (``top_smoke_c2``, seed 1). The
       tests of ``make test`` start from random state in the simulator, where they pass.
   * - ``top_random_atomics_l2_c2`` left out of ``make coverage-ci``
     - Under Verilator this test once failed at cycle 1716 with a ReadShared whose data
       differed from the line at its commit. That was the L2 keeping its stale copy after a
       CleanShared with an L1 owner, since mended. On the final tree it passes under Verilator
       in a run of ``dv/coverage.sh`` on that test alone, but ``dv/coverage/ci_skip.list``
       still leaves it out of ``make coverage-ci``.
   * - Failures under Verilator
     - In the clean-clone run of ``make coverage-ci`` (every variable starting at zero), three
       tests that pass in the simulator failed under Verilator and were not investigated.
       ``mem_port_s1`` and ``mem_port_s7``: the bench saw AXI bursts "not one line" at cycle
       274. ``pipe_transit``: the bench's global time-out. Until each is explained these stand
       in the way of a release.
   * - Reset sweep under Verilator
     - In ``make coverage`` the four ``top_reset_sweep`` tests fail at the first reset under
       traffic (cycle 504 at two cores, 375 at eight): a core port is ready or responds, the
       AXI master is ready for R or B, or the APB port is ready while in reset. They pass in the
       simulator. The cause, Verilator's model of the asynchronous reset or the RTL, was not
       found. ``make coverage`` fails on them and ``make coverage-ci`` leaves them out.
   * - Coherence unit bench under Verilator
     - The Verilator build of ``tb_coh`` had not finished after more than 20 minutes of
       processor time and was stopped, so ``coh_unit``, ``coh_random_s1`` and
       ``coh_random_s2`` have not been run under coverage. ``make coverage-ci`` leaves them
       out (``dv/coverage/ci_skip.list``).
   * - Cover points not yet written
     - Six points of the test plan have no cover property yet: a latched kill whose condition
       ends inside the window, rule 3 ignoring a latched kill, rule 3 not ignoring a
       supply-busy kill, the window kill of each command (only a window kill alone is
       written), forwarding from older and not younger store-buffer entries, and reset with
       beats in flight. SLVERR and DECERR are told apart only at the AXI port, so an errored
       fill with 1 to 4 targets is counted without its kind.
   * - Cover points sampled at two cores
     - ``tsd_bus_fabric_cover.every_source_offers_beat`` asks for a beat from every L1 and the
       memory side in one cycle, which is 3 sources in a two-core bench and 9 in an
       eight-core one. The count does not say which.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - Coverage in CI
     - ``make coverage-ci`` is not part of ``make ci`` because it fails on the final tree. A
       run in a clean clone (about 25 minutes on eight cores, 1,518 s for the coverage step)
       measured 4,315 of 4,344 lines (99.3%) and 1,646 of 1,668 branches (98.7%), but five
       tests failed under Verilator, six cover points were never hit and are not listed
       (``ls_copy_i`` and ``ls_upg_o`` meeting a snoop MakeInvalid or MakeUnique, cbo.inval
       in ``LS_COPY_I`` and ``LS_COPY_O``, cbo.clean in ``LS_E``, cbo.zero in ``LS_UPG_S``),
       and nine listed points were hit, so ``dv/coverage/known_uncovered.list`` no longer
       matches. The failures still open are listed under "Failures under Verilator".
   * - Protocol model on two lines
     - ``make model`` checks the merged LR and SC, a third cache and fill errors on one line,
       and two lines only with two caches, one ID and none of these. No run has covered two
       lines with two IDs and the merged LR and SC together, because it does not finish
       within five minutes.
   * - One call of ``make pnr``
     - The blocks and units in the README's table were laid out by six calls of ``make pnr``,
       each on a part of the list (``PNR_BLOCKS``), at most two at a time, so no single call
       has run the whole list. ``tsd_mshr_file`` passes but is itself 42,515 cells, past the
       40,000 at which a unit would be split further.
   * - Layout of the L1 and the L2 bank as wholes
     - Both are past 40,000 cells, so ``make pnr`` lays them out unit by unit. The logic that
       each holds outside its units is not laid out (in the L1 the error-event queue and the
       wiring between units, in the bank the beat picker, the read-data SECDED decoder and the
       wiring between units). A unit's ports are timed against the block budgets of 30% of the
       period, not against the paths of the units beside it, so paths between units are not
       signed off.
   * - Gate-level simulation
     - ``make gate-sim`` runs only the fabric netlists, and without delays (no SDF). The
       fabric test's fairness phase reads arbiter state that a netlist does not have, so it is
       run on the RTL only. No netlist of the L1, the L2 or the memory port has been simulated.
   * - Equivalence
     - ``make equiv`` proves each routed netlist in the checker's mode ``replace`` with the
       registers free: every power-up state of the netlist behaves as some power-up state of
       the RTL. Registers are not paired one to one, and there is no clock-crossing sign-off
       (every block has one clock).
   * - Physical verification
     - The flow merges the GDS, but no DRC or LVS of the GDS with KLayout has been run. The
       router's own DRC is the only one checked.
   * - Timing arc at the fast corner
     - The platform's fast library gives ``XOR2x2_ASAP7_75t_R`` a non-unate arc from A to Y
       beside its two unate arcs, and the slow library has no such arc. The timer drops that
       arc at BC and times the two unate arcs there, as at WC.
   * - Synthesis of the final tree
     - The figures of ``make synth`` in this list and the README come from the L1 before the
       last merges and from the L2 bank alone. ``make synth`` was not run on the final merged
       tree.
   * - Deepest fabric grant bound
     - ``make formal-full`` was stopped with ``progress_three_mem`` at 27 of its 29 cycles on
       this tree. An earlier run of that task took 31 minutes on a shared machine.
