Known issues
============

This list holds every feature not yet built, every target not yet met, every test that fails
and every weakness found by a test, a model, a proof or a reading of the RTL that is not yet
mended. A failing test named here is also listed in ``dv/known_failures.list`` with the text
of the first check it is expected to fail on. ``make test`` reports such a test without
failing, but fails when it passes or fails on another check. A release has none of the first three kinds and no
known data corruption or hang, so this list also says which entries stand in the way of a
release.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - L2 maintenance walk
     - The L2 banks take the maintenance request but never answer it, so an operation with L2
       or ALL scope stays busy until reset (``top_maint_l2_c2``, ``top_maint_l2_c8``). The L1
       walk, the one-line operations and the register side are built.
   * - Atomics merging into an MSHR
     - An AMO, LR or SC that meets an MSHR on its line does not become one of its targets. It
       waits for that MSHR's install and then runs on the installed line. Loads and stores
       merge as specified.
   * - Maintenance walk rate
     - An idle L1 walks two lines every three cycles, against the specification's one line a
       cycle, because a walk pass two stages ahead in the same set holds the next one back. A
       trial that released it made ``top_maint_reset_c2`` fail the memory port's one-write-per-
       line check, so it was not kept. A walk pass also takes an MSHR only when no refused core
       pass waits for one, so a walk can wait behind a sustained miss stream. Its bound is not
       stated.
   * - Corrected words after an L2 cleaning read
     - An L2 bank writes a corrected line back after a read hit, but not after the read of a
       cbo.clean or cbo.flush cleaning, although the cleaned line stays in the L2. A later hit
       on the word corrects and logs it again.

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
     - 0.81 to 0.90 requests per cycle (the lowest L1 at 0.81) against 0.9 (``make test``, ``top_perf_accept_l2_c8``).
       Two cores and the bus-only build meet the target.
   * - L1 timing before repair
     - ``make synth`` closes the L1 by 53 ps by the layout estimate. With ideal clocks before
       repair the worst path misses by 157 ps (snoop S1 register to the store buffer), the
       snoop input by 146 ps and the core request input by 94 ps.
   * - L2 bank timing before repair
     - ``make synth`` closes one L2 bank by 32 ps by the layout estimate. With ideal clocks
       before repair the T+2 victim choice misses by up to 280 ps and the sweep's write mask
       by 99 ps. The victim choice needs another register stage. The last streaming changes
       (an MSHR finishing in a cycle counted free at T+2, the fill bypass into the array) add
       depth to these paths and have not been through synthesis.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_random_atomics_contend_c8``
     - With 32 threads on four lines, two AMOs and a load respond after up to 4,037 cycles
       against the specification's bound of 3,342 (``make test``). The atomics wait for an MSHR
       on their line to install instead of merging, which the bound does not count.
   * - ``top_maint_l2_c2``, ``top_maint_l2_c8``
     - The L2 maintenance walk is not built (see above).
   * - ``top_copyback_snoop_l2_c2``, ``top_copyback_snoop_l2_c8``
     - In the L2 build the L2 acknowledges a WriteBack 8 cycles after its commit (27 in the
       bus-only build), so no round puts the other core's request on the ordered victim and
       the test cannot show its case. Its data checks pass.
   * - ``top_perf_accept_l2_c8``, ``top_perf_stream_binv_l2_c8``
     - Targets not met (see above).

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
       which the bound does not count.
   * - Own later requests to a line in progress
     - An ordered MSHR or WriteBack kills its own L1's later requests to the line until it
       completes. ``a_one_data_txn_per_line`` checks the result at the fabric in every test,
       and the fabric's part is proved (``make formal``, ``one_line``). The L1's part has no
       test that reaches it: with the own-request kill taken out of the MSHR entry, or out of
       the writeback buffer (each applied to a copy), ``top_maint_c2`` and
       ``top_random_atomics_c2`` still pass, because a way with a CBO in an MSHR is never a
       victim and the case no longer arises on their seeds. With that guard also taken out,
       both tests fail on ``a_one_data_txn_per_line``.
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
       every test with an L1, and the pipeline model blocks the fill in the landing cycle as specified.
       A fill meeting a landing snoop write on one way is checked by no assertion.
   * - SC checks of the reference model
     - An SC must succeed only where it directly follows its LR, no younger request of its
       thread was accepted before it answered, no other local thread had a window on the line
       and no window block can be in force. A spurious SC failure outside that case is not
       caught, and in the lock loops of ``top_lrsc_window_c8`` only a few SCs are held to
       their window. The specification does not say whether a thread's own cbo.flush or
       cbo.inval clears its reservation, whether a core's own line stays dirty after its
       cbo.clean, or whether an rl store that answers with the sticky error still writes.
   * - Full MSHR entry at the ports
     - A pass that meets an entry with four targets waits for that MSHR's install rather than
       replaying. At the ports waiting and replaying look the same, so ``top_merge_full_c2``
       shows only that the fifth request is no target and that the line is read once.
   * - Lost side-read error events
     - By design (specification, register block): an L1 drops a copy-out or supply ECC event
       when more than two side reads of one bank find errors while its higher-priority events
       hold the log port. The log then shows ``OVERFLOW``, but the counts miss the dropped
       errors.
   * - Coverage points
     - Verilator counts procedural statements only, and the test plan's cover points are not
       yet written as cover properties or covergroups.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - Coverage in CI
     - ``make coverage`` runs by hand and was not run on this tree. It joins ``make ci`` once
       every unit runs at the top level, which waits for the L2 maintenance walk, and once the
       test plan's cover points are written.
   * - Deepest fabric grant bound
     - ``make formal-full`` was stopped with ``progress_three_mem`` at 27 of its 29 cycles on
       this tree. An earlier run of that task took 31 minutes on a shared machine.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written. No routed netlist exists, so no equivalence check and no
       netlist simulation from unknown state has been run.
