Known issues
============

This list holds every feature not yet built, every target not yet met, every test that fails
and every weakness found by a test, a model, a proof or a reading of the RTL that is not yet
mended. A failing test named here is also listed in ``dv/known_failures.list``, so
``make test`` reports it without failing. A release has none of the first three kinds and no
known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - Store merged after the grant
     - The specification lets a store merge into a granted ReadShared and issue an Upgrade
       after an S install. The MSHR file refuses that merge instead, and the store waits for
       the fill and then upgrades on its own. The result is the same, but the specification
       and the RTL must be brought to one rule.
   * - Atomics merging into an MSHR
     - An AMO, LR or SC that meets an MSHR on its line does not become one of its targets. It
       waits for that MSHR's install and then runs on the installed line.
   * - Corrected words after a cleaning read
     - A bank writes a corrected line back after a read hit, but not after the read of a
       cbo.clean or cbo.flush cleaning, although a cleaned line stays in the L2. A later hit on
       the word corrects and logs it again.
   * - CBO on a line the requester itself holds dirty, L2 build
     - The commit's owner bit leaves out the requester, so the L2 sees such a cleaning CBO as
       one without an owner and completes it at the commit without taking the data. This
       waits for the fabric to count the requester's own owner answer for CleanShared and
       CleanInvalid, as the cache-block operations need in both builds.
   * - Maintenance engine in the L2
     - The L1 share of every operation is built (``SCOPE`` L1, LINE and the L1 part of ALL).
       The L2 banks take ``maint_req_t`` but never answer with done, so ``SCOPE`` L2, and
       ``SCOPE`` ALL in the L2 build, leave ``MAINT_STATUS.BUSY`` high until reset, and every
       later write of ``MAINT_CTRL`` or ``MAINT_ADDR`` ends with ``PSLVERR``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_store_vs_clean_c2``
     - In none of the eight rounds did core 0's stores perform on both sides of core 1's
       clean commit, so the case is not shown. The data checks pass.
   * - ``top_self_clean_full_wb_c2``
     - The clean commits (cycle 161 with seed 1) before any victim's WriteBack has committed,
       so the test sees no full victim entries at the clean's commit. Its other checks pass.
   * - ``coh_unit``
     - Its store-refusal case expects the MSHR file to refuse a store after the grant of a
       ReadShared or into a snarfing entry. The specification now lets that store merge, and
       the entry continues as an Upgrade after an S install, so the bench case disagrees with
       the specification and is to be rewritten.
   * - ``top_maint_l2_c2``, ``top_maint_l2_c8``
     - No L2 bank answers a maintenance start, so the first operation with ``SCOPE`` L2 stays
       busy and the test stops after 50,000 cycles. ``top_maint_reset_l2_c2`` passes because
       its operations with L2 scope are ended by a reset.
   * - ``top_store_vs_clean_l2_c2``, ``top_self_clean_full_wb_l2_c2``
     - In the L2 build the case is not shown: no clean of core 1 committed between two of core
       0's stores to its line, and only one WriteBack waited when the self-clean committed.
       The data checks pass, as in the bus-only twins.
   * - ``top_atomics_unbuilt_l2_c2``
     - It expects LR, SC and AMO to answer ``RSP_ERROR``, but the atomics unit is now in the
       L1 and executes them. Its bus-only twin has left the test list, and this one is to be
       dropped or rewritten the same way.
   * - ``l1_random_merge_s2``
     - A load binds the dirty value of a line in the cycle a remote MakeInvalid commits on it.
       Its perform event comes two cycles after its array read, in the commit cycle, so the
       witness order puts it after the invalidation. Either the specification states the
       perform stage of a load and a replay on an invalidating commit, or the RTL emits the
       event earlier.
   * - ``top_transit_hit_c2``, ``top_transit_hit_l2_c2``
     - A load of an idle thread to a line in ``LS_COPY_O`` answers in 6 cycles instead of 3
       (round 38). Loads to a line waiting for its Upgrade answer in 3.
   * - ``top_copyback_snoop_l2_c2``, ``top_copyback_snoop_l2_c8``
     - In the L2 build the L2 acknowledges a WriteBack 8 cycles after its commit (27 in the
       bus-only build), so none of the 32 eviction rounds puts core 1's request on the ordered
       victim and the test cannot show its case. The supply-copy rounds at eight cores show
       theirs (16 of 32).
   * - ``pipe_transit``
     - A load of an idle thread to a dirty victim in ``LS_COPY_I`` waits until the victim entry
       is freed (31 cycles) instead of hitting in 3.
   * - ``top_perf_accept_l2_c8``
     - In the L2 build with eight cores every L1 accepts fewer requests per cycle than the
       target of 0.9 (0.78 to 0.88, ``make test-one TEST=top_perf_accept_l2_c8``).
   * - ``top_perf_stream_l2_c8``, ``top_perf_stream_binv_l2_c8``
     - The L2 build misses the streaming target: 84.9 percent busy with a cold L2 and 66.6
       percent with every victim held in an L1, against 85. Loads wait up to 4,823 and
       44,175 cycles against the bounds of 3,090 and 3,162. See the L2 streaming weakness
       below.
   * - ``top_perf_stream_c8``
     - The response channel meets its target (90.2 percent busy against 85), but some loads
       respond after 4,956 cycles against the specification's bound of 3,504. A miss that
       finds every MSHR busy waits for a free one, and each MSHR that frees goes to a younger
       request, so one load per thread waits until the stream ends. The bound's walk assumes
       the oldest waiter gets the next MSHR. On the arbiter before the fairness change the
       same loads waited 2,908 cycles, under the bound by chance. The grant order only moved
       the timing.

Weaknesses not yet mended
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - found by, and state
   * - Maintenance walk line in S1
     - Reading of the RTL. A walk pass takes its line from the tag row in S1, so the MSHR and
       writeback-buffer lookups of S1 start after a way select of the tag RAM output. The
       path has not yet been through synthesis at 2.5 ns.
   * - Maintenance walk rate on an idle L1
     - Reading of the RTL and the times in ``top_maint_c2``. A walk pass in S2 keeps S0 off
       its set and bank, as every pass other than a load does, so consecutive positions of one
       set issue two in every three cycles and the specification's rate of one line a cycle
       on an idle L1 is not met. A walk pass writes no data row and could release S0. A trial
       of that change made ``top_maint_reset_c2`` (seed 1) fail at cycle 5192 on the memory
       port's one-transaction-per-line assertion, after the third reset, with an AXI write to
       line 0x405003 while another write to it was outstanding. That clash is not yet traced
       and the change is not in.
   * - Maintenance tests and the CBO merge race
     - No test shows that a maintenance pass met a core request on its line. The race in
       which a store merged into a CBO MSHR allocated in the same cycle was found by
       ``top_maint_c2`` through the reference model and is fixed, but no test checks for it
       directly.
   * - Fabric grant bound, proof depth
     - Every requester that A2 passes over now ages, so each held request has the bound that
       the specification derives (design review DF-1). The formal proofs of the grant bounds
       are bounded: 30 cycles from reset with two L1s and the memory side, 26 cycles (held
       request) and 30 cycles (retry) with three L1s and the memory side. Eight L1s are
       checked only in simulation (``fabric_fairness`` and the fabric checker in every test).
   * - Transaction IDs in the response-time bound
     - Reading of the bound: the walk takes a free ID in every cycle. WriteBacks and the 64
       MSHRs together can use more than the 64 IDs, and the cycles a request then waits for an
       ID (F in the fabric's grant bound) are not yet bounded.
   * - Memory-port kills in the response-time bound
     - Reading of the bound: the bus-only memory port kills a read or write it has no slot for
       (32 of each), and the walk counts only kills by an earlier transaction to the same
       line. ``top_perf_stream_c8`` sees about 1.2 kills per committed read. A request can be
       killed this way more often than the walk allows.
   * - Retry order inside an L1
     - Reading of the bound: the fabric's retry bound counts from a retry presented in the
       cycle after its kill. The L1's bus port picks its next entry round robin after every
       grant, so a killed MSHR can wait behind every other requesting entry of its L1 before
       it is presented again, which the walk does not count.
   * - Loads to a line with a pending Upgrade or a copyback in flight
     - A load to a line whose MSHR has committed, or whose MSHR holds an older load of the
       same thread, merges or waits for the install, as the specification now states. A load
       in ``LS_COPY_O`` or ``LS_COPY_I`` still waits in some cases (see the failing tests
       ``top_transit_hit_c2`` and ``pipe_transit``). Latency only, no wrong data.
   * - L1 timing
     - ``make synth`` closes the L1 by 14 ps by the layout estimate. Before repair with ideal
       clocks, the commit input to the line-state flops misses by 374 ps and the S1 side-port
       write path by 107 ps. Both need a register stage before layout.
   * - Acceptance-cycle bypass of a load
     - A fault that removes the same-line condition from the bypass passed
       ``top_random_c2_s1`` and ``top_sets_c8``. Either the other conditions cover it or no
       test reaches the case. Not yet settled.
   * - SECDED and poison
     - A poisoned word with one more flipped bit decodes as corrected at 16 of the 72 bit
       positions, so its poison is lost. No (72,64) code avoids this at every position.
   * - Memory-port formal depth
     - The memory port's end-to-end properties are proved only to 15 cycles, and its progress
       property was not decided.
   * - SC checks of the reference model
     - An SC must succeed only where it directly follows its LR, no younger request of its
       thread was accepted before it answered, no other local thread had a window on the line
       and no window block can be in force. Every other SC whose reservation the model cannot
       see broken may fail, because an eviction of a clean line is not visible at the ports.
       A spurious SC failure outside that case is not caught; in the lock loops of
       ``top_lrsc_window_c8`` only a few SCs (4 of 276 in the last run) are held to their
       window. A thread's own cbo.flush or cbo.inval is allowed to keep or
       clear its reservation, as the specification does not say which.
   * - Source of a perform event
     - The merge tests take an event in perform slot 0 or 1 as an MSHR target served from a
       line buffer, as the RTL emits them today. The interface does not yet state the meaning
       of the slots, and no field names the MSHR, so the tests name an entry by its line and by
       the source tag of its transaction on the bus.
   * - Full MSHR entry
     - A pass that meets an entry with four targets must wait for that MSHR's install rather
       than replay every cycle. The ports show only that the fifth request is no target and
       that the line is read once, so ``top_merge_full_c2`` cannot tell waiting from replaying.
   * - Store merged after the grant
     - At the ports, an MSHR that issues its own Upgrade after an S install looks like a store
       that waited for the fill and allocated an Upgrade of its own.
       ``top_merge_store_granted_c2`` tells them apart by the Upgrade's source tag (the same
       MSHR as the ReadShared) and the store's perform slot (a line-buffer slot).
   * - Coverage points
     - Verilator counts procedural statements only, and the test plan's cover points are not
       yet written as cover properties or covergroups.
   * - L2 streaming rate and fairness under full MSHRs
     - ``make test-one TEST=top_perf_stream_l2_c8`` (cold L2, seed 1) keeps the response
       channel 84.9 percent busy against 85, and its longest load takes 4,823 cycles against
       the bound of 3,090. The 32 L2 MSHRs are all in use, each for the AXI latency and a
       few cycles more per line. Read beats now go straight from AXI to the bank, the fill is
       written and sent as its last beat arrives, and an MSHR is counted free in the cycle it
       finishes. This raised the figure from 79.9 percent. The rest of the loss is the time a
       freed MSHR waits for a request: a bank kills a request while its eight MSHRs are in use,
       the address channel is then nearly always busy with retries (about 1.5 kills per
       line), and a killed request has no claim on the next MSHR that frees, so one can lose
       it again and again. An earlier trial that reserved freed MSHRs for killed requests left
       them idle while the requests came back and lowered the rate. The response-time bound
       does not count these kills either. With every victim held in an L1,
       ``top_perf_stream_binv_l2_c8`` reaches 66.6 percent (50.3 before the L2 took its next
       BackInvalidate in the grant cycle and before the changes above). There every miss
       needs a BackInvalidate, and the L2 presents one request at a time, at most one every
       three cycles, so BackInvalidates are capped near 0.33 a cycle and each MSHR waits for
       its turn. A queue of memory-side requests in the fabric would lift that cap.
   * - L2 timing
     - ``make synth`` closes one L2 bank by 32 ps by the layout estimate. Before repair with
       ideal clocks the T+2 victim choice misses by up to 280 ps and the sweep's write mask by
       99 ps. The victim choice needs another register stage before layout.
   * - Lost side-read error events
     - By design (specification, register block): an L1 drops a copy-out or supply ECC event
       when more than two side reads of one bank find errors while its higher-priority events
       hold the log port. The log then shows ``OVERFLOW``, but the counts miss the dropped
       errors.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - Coverage and formal in CI
     - ``make coverage`` and ``make formal`` run by hand. They join ``make ci`` once every
       unit runs at the top level.
   * - Mutants
     - The table has 37 rows, and 35 of them have a verdict. The L2's three rows (m35 to m37)
       run against ``l2_bank_random_s1`` on the bank's own files, and m37 is killed. m35 and
       m36 have no verdict: the bench reports each fault within 2,000 cycles and the bank's
       checkers fail, but it then waits without end, because its watchdog counts only
       broadcasts, commits and completions still open, so neither its summary nor its watchdog
       comes. Both runs were stopped by hand, and ``make mutants`` will meet the same runs until
       the bench ends them. The register block grew into three units: its old row's line is
       gone, a replacement row (m32) survives ``apb_regs`` because that test reads no
       maintenance register, the error-log row (m33) is killed by ``top_ecc_c2``, and the
       maintenance row (m34) is killed by ``top_maint_reset_l2_c2`` only. In the bus-only
       build that fault ends every operation of ``top_maint_reset_c2`` and ``top_maint_c2`` in
       the same cycle as the design does, so those tests cannot catch it.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written. No routed netlist exists, so no equivalence check and no
       netlist simulation from unknown state has been run.
