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
   * - LR, SC and AMO
     - The atomics unit (``rtl/l1/tsd_atomics*.sv``) is written and passes its own testbench
       (``amo``, ``amo_s2``), including the no-new-window rule of the LR spin case, but it is
       not wired into the pipeline, the snoop pipeline and the MSHR file. The core port answers
       LR, SC and AMO with ``RSP_ERROR`` and no side effect. The forward-progress window
       therefore kills no snoop, and the aq and rl ordering rules act on no operation yet.
   * - Cache-block operations
     - cbo.clean, cbo.flush, cbo.inval and cbo.zero are answered ``RSP_ERROR`` with no side
       effect. The snoop pipeline and the memory port handle CleanShared, CleanInvalid,
       MakeInvalid and MakeUnique from other agents.
   * - MSHR target merging
     - The MSHR file offers merges (up to four targets, loads into any entry, stores into a
       unique entry or a shared one not yet granted) and serves merged targets in order, as
       its own bench shows. The pipeline does not yet send merges, so a request to a line with
       a pending MSHR waits for the fill. A trial of the pipeline side passed the merge tests
       and cured the contention failure below, but made ``l1_random_s3`` fail in a way traced
       to that bench's model of supply-busy kills, so it is not in.
   * - Store merged after the grant
     - The specification lets a store merge into a granted ReadShared and issue an Upgrade
       after an S install. The MSHR file refuses that merge instead, and the store waits for
       the fill and then upgrades on its own. The result is the same, but the specification
       and the RTL must be brought to one rule.
      * - L2 build in the test suite
     - The L2 build lints, elaborates and synthesizes, but no test in ``dv/tests.list`` runs it
       yet: the L2 bank bench and the L2-build top-level tests are being written from the
       specification. The L2 hit latency and the L2-build streaming figure are therefore not
       measured by ``make test``.
   * - L2 maintenance walk
     - The L2 banks take ``maint_req_t`` but never answer with done, so a maintenance
       operation with L2 scope stays busy until reset.
      * - Corrected words after a cleaning read
     - A bank writes a corrected line back after a read hit, but not after the read of a
       cbo.clean or cbo.flush cleaning, although a cleaned line stays in the L2. A later hit on
       the word corrects and logs it again.

   * - CBO on a line the requester itself holds dirty, L2 build
     - The commit's owner bit leaves out the requester, so the L2 sees such a cleaning CBO as
       one without an owner and completes it at the commit without taking the data. This
       waits for the fabric to count the requester's own owner answer for CleanShared and
       CleanInvalid, as the cache-block operations need in both builds.
   * - Maintenance engine in the caches
     - The maintenance registers and the sequencer in the register block are built, but no
       L1 and no L2 bank has its share of the walk yet. The L1 walk waits for the
       cache-block operations, whose passes it reuses. A write of ``MAINT_CTRL.START`` is
       accepted and ``MAINT_STATUS.BUSY`` then stays high until reset, so every later write of
       ``MAINT_CTRL`` or ``MAINT_ADDR`` ends with ``PSLVERR``.
      * - L2 error logs and injection
     - The L2 banks log their ECC errors and take injections in the L2 build. The bus-only
       top ties these ports off, and no test in the suite runs the L2 build yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_sc_upgrade_loses_c2``, ``top_random_atomics_c2``, ``top_amo_after_store_c2``,
       ``top_amo_row_c2``, ``top_amo_vs_snoop_c2``, ``top_lr_spin_c2``,
       ``top_lrsc_window_c8``, ``top_release_after_miss_c2``,
       ``top_upgrade_after_victim_c2``
     - LR, SC and AMO are not wired into the L1.
   * - ``top_cbo_c2``, ``top_dr01_zero_then_unique_c2``, ``top_self_clean_full_wb_c2``,
       ``top_store_vs_clean_c2``
     - Cache-block operations are not built.
   * - ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``
     - Target merging is not built, so four loads to one failing line take four fills.
   * - ``top_contend_c8``
     - With 32 threads on four lines, some loads respond after 3,558 cycles against the
       specification's bound of 3,324. They wait behind other threads' store MSHRs for the
       line and lose it again before they replay. Target merging is expected to cure it.

Weaknesses not yet mended
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - found by, and state
   * - Fabric fairness with more than two L1s
     - Formal proof with two L1s and the memory side bounds every held request. With eight
       L1s, a request that is neither blocked nor aged loses to every aged requester, so seven
       L1s that keep re-requesting lines in the window could in principle hold it back
       without bound. Aging every passed-over requester closes this but lengthened the worst
       response in the streaming test past its bound. The arbitration scheme needs a decision.
   * - Loads to a line with a pending Upgrade or a copyback in flight
     - Design review: such a load replays until the line is installed instead of hitting in
       three cycles, as the specification's tables say. Latency only, no wrong data.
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
   * - Coverage points
     - Verilator counts procedural statements only, and the test plan's cover points are not
       yet written as cover properties or covergroups.
         * - L2 streaming rate and fairness under full MSHRs
     - A scratch run of ``top_perf_stream_c8`` on a copy of the top-level bench set to the L2
       build (not in the suite) kept the response channel 79.0% busy against 85%, and some
       loads responded after about 4,800 cycles, past the specification's bound. The 32 L2
       MSHRs are all in use in that test, each for the AXI latency plus about 15 cycles of
       queueing, buffer read-out and array and tag writes, which caps the rate near 0.4 lines
       a cycle. A bank kills a request when its eight MSHRs are in use, and a retried request
       has no claim on the next MSHR that frees, so later requests can take it first. A trial
       that reserved freed MSHRs for killed requests left them idle while the requests came
       back and lowered the rate, so it was not kept. The response-time bound of the
       specification does not yet count these kills either.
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
          - 27 of the 30 mutant rows are drawn. The three rows of the L2 are drawn once the L2's
       own tests pass in the suite. The
       register block grew into three units: its old row's line is gone, a replacement row
       (m32) survives ``apb_regs`` because that test reads no maintenance register, and the
       error-log and maintenance units get one row each once their own tests pass on this
       branch, which makes 32 rows.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written. No routed netlist exists, so no equivalence check and no
       netlist simulation from unknown state has been run.
