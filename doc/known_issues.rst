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
     - 66.7% against 85% (``make test``, ``top_perf_stream_binv_l2_c8``). Every miss needs a
       BackInvalidate, and the one memory-side request slot of the fabric caps them near one
       every three cycles. Two attempts were made (taking the next BackInvalidate in the
       cycle the held one is granted, and shorter L2 MSHR occupancy), which raised the figure
       from 50.0%. A queue of memory-side requests in the fabric is the next step. With a
       cold L2 the target is met (86.2%, ``top_perf_stream_l2_c8``).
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
   * - ``tsd_l1``, laid out whole with four MSHRs
     - Routed with no DRC violation, and hold, recovery and removal met at both corners, but
       setup misses at WC by 119.35 ps (+464.41 ps at BC). The worst path runs from the input
       ``core_l1_req_i[66]`` to a store-buffer entry through about 600 ps of hold buffers. The
       repair at clock tree synthesis runs before the input minimum delay takes the tree
       latency (164.93 ps at BC) and put in 25,837 hold buffers against the ideal edge, and the
       repair after global routing put in 8,497 more for the WC hold checks, which take the BC
       latency. One attempt was made. Leaving the repair to global routing
       (``SKIP_CTS_REPAIR_TIMING``) and counting the inputs from a register clock pin
       (``set_input_delay -reference_pin``), so that each corner takes its own latency, are
       the next steps.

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
     - Reading of the bound: the walk takes a free ID in every cycle. WriteBacks and the 64
       MSHRs together can use more than the 64 IDs, and the cycles a request then waits for an
       ID are not yet bounded.
   * - Memory-side kills in the response-time bound
     - Reading of the bound: the bus-only memory port kills a read or write it has no slot for,
       and an L2 bank kills a request when its eight MSHRs are in use. The walk counts only
       kills by an earlier transaction to the same line. ``top_perf_stream_c8`` sees about 1.2
       memory-port kills per committed read, and a killed request has no claim on the next
       free L2 MSHR.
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
   * - Pipeline model and the timing changes
     - To meet the clock the pipeline now drops an SC's intended state when the SC fails
       (rule 4), holds the way of a CBO in S2 before it allocates, frees victim entries a cycle
       after the completion, updates replacement a cycle after the pass, and leaves the slot
       of an acceptance-cycle load empty when the load turns out unable to bypass.
       The pipeline model (``model/tsd_pipeline.m``) does not have these changes, and
       ``make model`` was not run after them.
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
     - The memory port's end-to-end properties are proved only to 15 cycles, and its progress
       property was not decided and is not run.
   * - Line-state write order
     - Found by reading the RTL: the line-state unit applies the pass and fill state writes
       after the registered snoop write, so on one way they would win, while the
       specification gives the snoop write priority (tag and state pipeline). Rules 2 and 3
       keep a pass write from meeting a snoop write, which ``a_rule1_snoop_wins`` checks in
       every test with an L1, and the pipeline model blocks the fill in the landing cycle as
       specified. ``a_fill_apart_from_snoop`` checks in every test with an L1 that a fill
       write never meets a snoop write to its way, in the cycle the snoop write is decided or
       in the cycle it lands.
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
     - In the clean-clone run of ``make coverage-ci`` (every variable starting at zero), five
       tests that pass in the simulator failed under Verilator and were not investigated.
       ``top_maint_traffic_l2_c8``: the clean of everything under traffic did not end within
       50,000 cycles (started at about 55,500), the symptom of the walk hang mended in the
       L1 walker, so a hang in the L2 build is not ruled out. ``top_random_merge_l2_c2_s1``: at
       cycle 2,704 a store performed by core 0 thread 3 (word 0x20019, byte enables 04) matched
       no run of its buffered stores, so a data error in the L2 build is not ruled out.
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
       matches. The five failures are listed under "Failures under Verilator".
   * - Protocol model with merged LR and SC
     - The protocol model has rules for an LR or SC that joins a live read entry. One run of
       it on a single thread was stopped by a 30-minute limit after 3.1 million states without
       an error, so the model is not verified with those rules.
   * - Layout of the L1 and the L2 bank as wholes
     - The whole L1 and L2 bank are laid out with four MSHRs in place of eight (107,812 and
       53,506 cells), and so are the two MSHR files, so no layout holds the MSHR files at full
       size. The other units are laid out at full size with their ports timed against the
       block budgets of 30% of the period. The wholes time the paths between their units, but
       the paths between the top-level blocks (L1, fabric, L2 bank, memory port and register
       block) are still timed only against those budgets.
   * - Minimum port delays
     - From clock tree synthesis on, the minimum input delay holds the earliest clock latency
       of the block's own tree at BC. This assumes that the registers that drive the inputs in
       the chip are clocked no earlier than that. The same BC figure is used at WC, where the
       tree is slower, so the WC hold checks at the inputs are pessimistic and cost hold
       buffers. The minimum output delay still counts from the ideal clock edge, so the hold
       check at an output does not see the latency of the register that captures it. The
       repair at clock tree synthesis runs before the latency is added and pads the inputs for
       hold against the ideal edge, which costs the whole L1 its setup (Layout sign-off).
   * - Gate-level simulation
     - ``make gate-sim`` runs the fabric netlists and the synthesized two-core top of each
       build, all without delays (no SDF). The top netlists come from synthesis, not from the
       layout, so the routed netlists of the L1 and L2 units are proved equal to their RTL
       (``make equiv``) but not simulated. Each top netlist runs one random mix (seed 1) and
       the reset bench. The walk monitor reads state inside the L1 and the fabric test's
       fairness phase reads arbiter state, which a netlist does not have, so both run on the
       RTL only.
   * - Equivalence
     - ``make equiv`` proves each routed netlist in the checker's mode ``replace`` with the
       registers free: every power-up state of the netlist behaves as some power-up state of
       the RTL. Registers are not paired one to one, and there is no clock-crossing sign-off
       (every block has one clock).
   * - Physical verification
     - The flow merges the GDS, but no DRC or LVS of the GDS with KLayout has been run. The
       router's own DRC is the only one checked. It checks the register-file macros against
       the project's abstract with M4 blocked up to the macro edge (README, "Layout"), not
       against the platform's.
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
