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
     - 73.4% against 85% (``make test-one TEST=top_perf_stream_binv_l2_c8``). Every miss
       needs a BackInvalidate (1.00 per read in the window), so each line costs two address
       broadcasts, and the address bus is full: the 4,000-cycle window holds 1,469
       BackInvalidates, 1,470 committed reads and 1,059 reads killed for want of an L2 MSHR,
       349 of them because the free MSHRs were kept for reservations. The memory-side request
       queue lets the fabric grant the memory side twice in three cycles (425 grants in the
       window came right after another), which took the figure from 66.6% to 73.4% on the
       same tree. Of the 2,850 BackInvalidates of the run, only 1,003 took a line that an L1
       still held, because the in-L1 bit is not cleared when an L1 drops a clean line. The
       next step is presence that follows clean evictions, as a per-core presence vector in
       the L2 fed by an eviction notice that does not take an address broadcast, so that most
       misses need no BackInvalidate. A trial in a copy of the tree, in which the L2 lookup
       read exact presence from the testbench's inclusion model, measured 86.0% in the same
       test with no BackInvalidate at all, because the L2 then always found a victim outside
       every L1. The test's own check of at least 0.9 BackInvalidates per miss fails then, so
       the test must be rethought with that change. With a cold L2 the target is met (86.1%,
       ``top_perf_stream_l2_c8``).
   * - L1 timing before repair
     - ``make synth`` closes the L1 by 25 ps by the layout estimate. With ideal clocks before
       repair, timed on the written netlist, it misses by 70 ps with a total negative slack of
       5,939 ps. The S0 pick, ``core_l1_req_i`` to the data macros, ``bus_l1_snoop_i`` to a
       store-buffer entry and an MSHR entry to the oldest MSHR waiter now meet. These groups
       still miss: ``bus_l1_snoop_i`` through the S2 outcome to the MSHR waiter order (-70 ps
       to the age matrix, -45 ps to the oldest waiter), the AMO ALU from A1 to the A2 result
       (-35 ps), a store-buffer entry through the per-thread sync and empty flags to the core
       port's local response register (-25 ps), ``bus_l1_snoop_i`` to a thread queue entry
       (-20 ps) and to the line state (-18 ps), and ``core_l1_req_i`` to a store-buffer entry
       (-11 ps). The waiter order's age matrix takes its write enable from the S2 outcome at a
       fan-out of about 600 flops. In ``tsd_mshr_waiters`` the column of a slot that does not
       wait can be cleared every cycle from the registered waiting flags, since the oldest
       waiter is found only through the matrix masked by those flags. A joining slot then
       needs only its own row written, and the late outcome drives 25 flops instead of the
       whole matrix. A bank claim from S0 (the eight-core accept rate fell to 0.892) and an S2
       window check from T+1 (changes hazard rule 3) were tried before and taken out again. A
       trial that registered the store buffer's per-thread flags from the next entries made
       the snoop paths into those flags miss by up to 228 ps and was not kept.
   * - L2 bank timing before repair
     - ``make synth`` (L2 bank part) meets the clock for one L2 bank by 8 ps by the layout
       estimate. With ideal clocks before repair, timed on the written netlist, it misses by
       213 ps. The AXI read data reaches the array write stage with 727 ps to spare and the
       sweep reaches the tag write mask with 1,131 ps. These paths still miss: the T+4 victim
       way through the T+3 pick to the T+1 hold check (-213 ps, and -165 ps from the T+3
       class), T+4 to the hit queue's count (-59 ps) and ``mem_bank_rd_i`` through the fill
       beat select to ``bank_bus_beat_o`` (-107 ps). The last one runs from an input to an
       output through two beat picks, which the port budgets leave 1,000 ps for. In the L2
       build that input comes from a register of the AXI side, so the block's input budget
       overstates it. Runs of nearly the same design differ by up to 200 ps on the lookup
       paths: the T+4 path measured +59 ps in the build before. A trial that also took the
       exact T+3 pick into the walk's retry missed by 493 ps, so a walk pass retries on every
       way the miss ahead may pick.
       On the tree with the hashed L2 index and the split commit stage, before the fixes above
       were merged, the L2 bank part of
       ``make synth`` gives a worst slack of -259 ps before repair, at the tag array's read
       enable from the registered tag write through the walk's retry and its next offer, with
       the last two cells (an AO32 and a NOR2 driving the 16 macro enables) taking 844 ps of
       it. The same run has the AXI read data at -203 ps and the sweep mask at -71 ps. The
       T+3 paths keep 125 ps. A run with the set index folded again in every stage put those
       paths at -116 ps, so each transaction now carries its set from T.
   * - Full-size design timing before repair
     - ``make synth`` now builds ``tsd_top`` with eight cores in both builds. Neither meets
       the clock: by the layout estimate the bus-only build misses by 93 ps and the L2 build by
       50 ps, and with ideal clocks before repair by 551 ps and 596 ps (total negative slack
       1,527 ns and 2,189 ns), nearly all inside the L1s (A1 to a thread queue entry -396 ps,
       MSHR waiter order -326 ps, S2 -314 ps, snoop S1 -308 ps in the L2 build). Synthesis
       estimates every wire of the flat design from the area of the whole die, so the L1
       paths gain wire delay that a layout unit by unit would not have. Keeping each L1 as a
       module built once did worse (-1,148 ps) because the snoop broadcast then crosses the
       module borders without buffers. Closing the full-size figure needs either the L1
       paths above with about 600 ps of margin each, or a synthesis flow that builds and
       times each L1 in its own area. The two builds took about 40 of the run's 48 minutes.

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
   * - ``top_perf_stream_binv_l2_c8``
     - Target not met (see above).
   * - ``top_reset_sweep_c8_s3``
     - The memory-side reservation wait exceeds its bound (see "Memory-side reservation wait in
       the reset sweep").

Cover points not hit
--------------------

These cover points of the test plan are hit by no test. Each is named, with its reason, in
``dv/coverage/known_uncovered.list``, so the coverage run reports it without failing. All but
the first cannot be reached, and the list names the rule that forbids each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - point
     - reason
   * - all 64 transaction IDs busy (``all_ids_busy``)
     - Not reached. The memory side holds at most 32 reads, so the other 32 IDs must all be
       held by WriteBacks and supplies waiting for their beats at once. An eight-core trial
       of stores to full sets against memory of 20 to 100 cycles, run outside the suite,
       held at most 46 IDs.
   * - an aq request while a release of its thread is pending
     - The thread's ready stays low while a release store is in its store buffer
       (specification, "Ordering").
   * - rule 1, and a fill and a pass writing state in one set in one cycle
     - Rules 2 and 3 replay every such pass before it writes (specification, "Pipeline").
   * - another agent's Upgrade meeting or committing on ``LS_E`` or ``LS_M``
     - Marked not reachable in the answer and commit tables of the protocol, because an
       Upgrade comes from an S or O copy.
   * - the window kill of an Upgrade
     - A window opens only on a line held E or M and kills every other command while it is
       open, so no other cache holds the line to upgrade.
   * - the own-Upgrade kill alone
     - An Upgrade whose line was taken is granted only after the commit that took it, and
       by then its MSHR has turned the request into a ReadUnique and kills the grant too.
   * - an own request killed by this cache's ordered WriteBack
     - A miss, CBO or walk pass to a line in the writeback buffer waits for the entry, and
       an eviction never picks a way with an MSHR (see "Own later requests to a line in
       progress" below).

The L1 cannot count an errored fill by its AXI error kind, because the response channel
carries one error bit per beat. ``tsd_axi_cover`` counts SLVERR and DECERR reads at the port,
and ``top_cover_fill_error_targets_c2`` sends each kind to an MSHR with one to four targets.

Weaknesses not yet mended
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - found by, and state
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
       "Retry order inside an L1"). A reservation whose requester is not broadcast for 511 cycles
       (memory port) or 2,047 cycles (L2 bank) is dropped, and the request then starts again from its next kill. Neither case
       was seen: every reservation of ``top_mem_wait_c8`` and ``top_mem_wait_l2_c8`` was taken.
   * - Memory-side reservations in the L2 build
     - The L2 build's reservation wait ``R`` assumes that the held requests of the other L1s
       take at most 7 of the 8 MSHRs of a bank that free in one turnover. A bank's MSHR
       turnover is longer than its hold delay of 224 cycles, so another L1 can hold again
       within it, and the assumption is not proved. In the bus-only build the same count holds
       for AXI latencies below 320 cycles. ``top_mem_wait_c8`` runs at 333 cycles, past that
       limit, and its longest reservation took 375 cycles against ``R = 711``.
   * - Memory-side reservation wait in the reset sweep
     - ``top_reset_sweep_c8`` with seed 3 in place of 2 fails in the simulator on the read-slot
       reservation monitor. The reservation of agent 0 is made in cycle 805 and taken in cycle
       1405, 600 cycles later against a bound of 562, with no reset between and no expiry of
       that reservation. It has not been found whether the bound or the memory port is wrong.
       Seed 3 passed on the tree before the slot reservations went in. The run is in
       ``dv/tests.list`` as ``top_reset_sweep_c8_s3`` and listed as a known failure. The
       response-time bound's memory-side term rests on this wait, so the bound is not shown
       to hold until the cause is found.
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
     - The bus port still picks its next entry round robin, so a killed MSHR can wait for one
       grant of each of the other 11 entries of its L1. The bound counts this (``A`` in the
       specification's response-time bound), ``a_served_once`` checks it in every simulation and
       ``make formal`` checks it on the port to 20 cycles, with every presented request held
       until its grant. An entry that gives up its presented request (an MSHR that answers
       shared to another ReadShared) and then takes the fabric's grant of it is picked again in
       its turn, so it can be granted twice while another entry waits. The formal task finds
       this when the request may drop, and no simulation has shown it. An oldest-first port (an age matrix in which a
       killed entry keeps its place and a granted entry goes behind the ones that waited) was
       built, passed the ``top_bound_*`` tests and was proved by k-induction with three MSHRs
       and one victim entry, but it is not in the design, because with it
       ``top_maint_traffic_l2_c8`` hung (see "Walk replay on a held line").
   * - Walk replay on a held line
     - With the oldest-first bus port, ``top_maint_traffic_l2_c8`` (seed 2) hung in a clean of
       everything: from cycle 56,000 on, the walk of L1 0 replayed on line 0x402008 (state O,
       no MSHR, no traffic) with ``WAIT_LINE`` because the lookup found the way held, and three
       walk passes went round every three cycles without progress until the 50,000-cycle limit.
       The design with the round-robin port passes the test, so the walk or the lookup can
       reach a replay that never ends under other timing. Its cause was not found.
   * - MSHR waiter order and the walk bound
     - A freed MSHR goes to the oldest waiter that has not been passed over
       (``tsd_mshr_waiters``). A waiter that does not come back within 64 cycles while an MSHR
       is free is passed over but keeps its place, and ``a_leave_own`` checks in every
       simulation that no waiter leaves without a result of its own. A waiter can be passed over
       more than once in one stay if it is held behind an older request of its thread each time,
       so the 64-cycle term of the walk bound ``P`` counts one pass-over for each waiter ahead.
       The count of 24 is asserted in every simulation (``a_mshr_wait_bound``, counted while the
       walk is not passed over), but ``P`` in cycles is checked only by ``top_maint_stream_c2``
       and ``top_maint_stream_c8`` and is not proved.
   * - Repeated waits for an install
     - Found by reading the RTL. A pass that finds the MSHR of its line full or serving waits
       for its install, and the response-time bound counts that wait once (factor 2). When the
       pass comes back, other threads can have filled a new entry on the line again, so a pass
       can wait more than once, and nothing in the design ages such a pass.
       ``top_bound_install_*`` and ``top_bound_retry_*`` show it: every L1 has re-waits, and one
       request waited for up to 5 installs in a row. A claim that let the four oldest waiters
       of an installing MSHR merge or allocate first for 32 cycles was built, but with it
       ``top_maint_traffic_c2``, ``top_maint_traffic_l2_c2`` and ``top_maint_traffic_c8``
       failed their check that memory is at least as new as at the start of a clean or flush
       of everything, so it is not in the design. Why the claim led to those failures was not
       found.
   * - Walk progress limit and the bound
     - The walker checker's ``a_walk_progress`` limit of 8,192 cycles lies below the response
       bound ``B`` (13,848 cycles with eight L1s), so it checks the usual case rather than the
       bound. A walk on an idle L1 that replays on a line for longer than 8,192 cycles but within
       ``B`` fails the assertion. No test has shown it.
   * - Another cache's dirty line after a clean
     - A line that this L1's own cbo.clean wrote to memory now ends E or S. A line that another
       L1 held M or O when the CleanShared committed is supplied to memory but still ends O,
       as the commit table says, so it is written back once more at its eviction. The data is
       correct, but the write is not needed. Ending it in S would need a third final state for
       the copy of a supply.
   * - Dirty lines that move during a clean of everything
     - By design (specification, maintenance, and the interface's rule for software, "Cleaning
       whole caches"):
       under core traffic a dirty line that moves from an L1 whose walk has not reached it into
       one whose walk has passed it is cleaned by neither walk, so memory can be older than a
       store that performed before ``START``. ``top_maint_traffic_*`` therefore leave out the
       lines that an L1 supplied to another L1, or that an Upgrade took, during the operation and print their count (7 to
       10 lines an operation on their seeds). With the hashed L2 index ``top_maint_traffic_l2_c8``
       (seed 2) saw such a line end older than at ``START`` before the test left moved lines
       out. Closing it needs either a mark on lines that were dirty at ``START``, carried with
       the data on a transfer, or a supplier that writes the line to memory as it hands it on,
       ordered before any later write of the line.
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
       both tests fail on ``a_one_data_txn_per_line``. By the RTL the writeback buffer's part
       cannot be reached while the guard is in: S2 sends every miss, CBO and walk pass whose
       line has an entry in the writeback buffer to wait for it (``WAIT_WB``), an eviction
       never picks a way with an MSHR, and a pass that read the set before a victim was
       allocated replays by rule 2. No own request to a line can therefore be on the bus
       while that line's WriteBack is ordered, and ``ordered_victim_kills_own`` is listed as
       unreachable. The kill stays in as a second line of defence.
   * - File size and repeated code
     - ``tsd_mem_port.sv`` has grown to 686 lines with the slot reservations and the reset
       gating, past the 600 lines of logic at which a file is split, and ``tsd_l1.sv`` holds
       623 lines, most of them the wiring between the L1's units. The AXI port lists still
       repeat across the memory port, the L2's AXI side, the top and the checker binds, because
       no AXI request and response struct pair is in the package yet. The cover modules share
       one collector each, but their bin lists are still written per covergroup.
   * - Walk pass behind a dropped intent
     - Found while the pipeline model was brought up to the RTL. Hazard rule 4 says that a pass
       behind one that does not write decides on the row as it was read. A maintenance walk pass
       instead replays when the pass ahead of it dropped its intended state
       (``tsd_tag_pipe_decide``), a stall that the specification does not state and the model
       does not have. It costs walk cycles only, and no test has shown a fault from it.
   * - Pipeline model, way choice
     - The pipeline model has one line and no victim choice. The CBO way that S1 holds while
       the CBO is in S2 and the registered replacement touch are therefore not modelled. The
       other timing changes of the pipeline are in the model and ``make model`` passes with
       them.
   * - Acceptance-cycle bypass of a load
     - The same-line condition of the bypass (``same_line`` in ``tsd_core_port``) is redundant
       for function. A load taken on the bypass writes its queue slot in the acceptance cycle
       with the same-line mask of its thread's live entries (``line_dep``), and in S2, two
       cycles later, the tag pipeline replays the pass while ``cp_tp_blocked_o`` names that
       slot. That signal is set by the same terms (an older entry to the line that holds or is
       an atomic) and also by an older load to the line that is in flight, so a load that the
       condition keeps off the bypass would replay in S2 instead. The only entries that the
       condition counts and the mask does not are those freed in the acceptance cycle, which
       have already answered. Without the condition (applied to a copy of the RTL),
       ``top_cover_bypass_same_line_c2`` and its L2 twin, ``top_random_c2_s1``,
       ``top_random_atomics_c2``, ``top_load_store_load_miss_c2`` and
       ``top_amo_after_store_c2`` pass, and the new test shows that the case is reached (14
       of 16 rounds, and ``tsd_core_port_cover.bypass_held_by_same_line``). The condition
       saves a replay and an S0 slot. No equivalence proof was run. Whether to remove it is
       left to the tag pipeline.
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
       reference model does not count a cbo.flush or cbo.inval of the thread's own core among
       the events that must fail an SC. Only ``top_own_cbo_resv_*`` checks that rule.
   * - rl operations behind a dropped store
     - An rl store that reports the sticky store error is shown to write
       (``top_release_after_error_*``). The same rule for an rl AMO, LR or SC is met by
       construction, because only the response status is changed, but no directed test
       shows it.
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
       their effect on memory (``top_maint_traffic_*``). The check of everything leaves out
       each line that a ReadUnique with an owner or an Upgrade touched during the operation
       (7 and 8 lines in ``top_maint_traffic_c2``), since those may have moved between L1s. The one-L1 operations are checked for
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
   * - Same-step writes in the benches
     - Verilator applied two nonblocking writes of one signal from one process in one time step
       out of order in the pipeline bench. Only that bench and the reset waits of the top-level
       tests were searched for such writes and for level waits on a reset. The other unit
       benches pass under Verilator from random state, and the top-level bench in the five tests
       that the test plan names, but none of them was read for the pattern.
   * - Port gating by the reset level
     - The port readies and valids are gated by the reset input, so no port is ready in reset
       even before the reset has reached the flops behind it. No test of ``make test`` fails
       without the gate, because the simulator starts the registers unknown and the first fall
       of the reset clears them. Only the Verilator runs of ``make coverage`` from random state
       need it. The gate also makes ``rst_ni`` a combinational input of these outputs, and the
       layout has not yet timed that path, since the reset is cut from timing until placement.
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
       matches. The failures of that run are explained and mended. That run
       counted the covergroups of one L1 only (see the test plan's cover points). With every
       instance counted and the cover-point tests added, the list was rebuilt from three runs
       of ``dv/coverage.sh``, one per bench: the two-core bus-only bench (all 64 of its tests
       passed), the eight-core bus-only bench with the L1 bench (42 of 52 tests, the slowest
       ten stopped unfinished) and the two-core L2 bench (56 of 57 passed, and
       ``top_random_merge_l2_c2_s1`` failed under Verilator as above). Merged by hand they hit
       no listed point and every other point except a CleanShared of another agent committing
       on ``LS_UPG_O``, which the earlier full run hit, and they cover 4,291 of 4,326 lines
       (99.2%) and 1,627 of 1,658 branches (98.1%). One run of ``make coverage-ci`` on the
       merged tree, from random state, was stopped by its 50-minute limit on a machine loaded
       by other jobs (its Verilator builds alone took 1,584 s) before it reported, so ``make
       coverage-ci`` is not yet shown to pass and stays out of ``make ci``. A second run in a
       clean clone of the final tree on an idle machine (591 s of Verilator builds, 244 tests)
       failed: one cover point was hit nowhere and is not listed, and three tests failed under
       Verilator only. ``top_maint_c8`` and ``top_maint_traffic_c8`` took a memory-port read
       reservation 661 cycles after its kill against a bound of 538 (the wait of
       ``top_reset_sweep_c8_s3``), and in ``top_random_atomics_c8`` a cbo.clean of core 3
       answered ``RSP_POISON`` at cycle 44 and a cbo.inval of core 7 at cycle 164 where
       ``RSP_OKAY`` was expected. The poison answers are a new disagreement between the two
       simulators, not yet explained, and a possible data error, so they stand in the way of
       a release.
   * - Eight-core reset sweeps under Verilator
     - ``top_reset_sweep_c8`` passes under Verilator from random state with seeds 2 and 3
       (``dv/coverage.sh`` on a list of the two lines), with its watchers waiting for the
       reset's edges. The seed-3 line (``top_reset_sweep_c8_s3``) fails in the simulator on the
       memory-side reservation wait and is a listed known failure (see "Memory-side reservation wait in the
       reset sweep"). ``top_reset_sweep_l2_c8`` stays out with the other tests of the
       eight-core L2 bench.
   * - Protocol model on two lines
     - ``make model`` checks the merged LR and SC, a third cache and fill errors on one line,
       and two lines only with two caches, one ID and none of these. No run has covered two
       lines with two IDs and the merged LR and SC together, because it does not finish
       within five minutes.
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
   * - Timing of the MSHR waiter pass-over
     - The waiter order's choice of the oldest waiter now leaves out waiters passed over, which
       adds a mask to the path that ``make synth`` already showed at -121 ps. It was changed
       after the last run of ``make synth`` and its timing has not been measured.
   * - Deepest fabric grant bound
     - ``make formal-full`` was stopped with ``progress_three_mem`` at 27 of its 29 cycles on
       this tree. An earlier run of that task took 31 minutes on a shared machine.
   * - Memory-side queue beyond simulation and the CI proofs
     - The fabric with the memory-side queue was synthesized alone (worst slack +455 ps before
       repair by both the layout estimate and the timing of the written netlist). ``make
       formal-full``, ``make gate-sim``, ``make pnr`` and ``make equiv`` have not been run on
       it. No top-level test resets the L2 build while BackInvalidates wait in ``tsd_l2``'s
       queue, because the tests that reset make no BackInvalidates. ``fabric_mem_collide``
       resets the fabric alone with two memory-side requests queued.
