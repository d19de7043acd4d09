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
   * - L2 corrected-word write-back
     - An L2 bank corrects a single-bit error in the data it sends but does not write the
       corrected word back into its array, so every later read logs the error again.
   * - Maintenance engine in the caches
     - The maintenance registers and the sequencer in the register block are built, but no
       L1 and no L2 bank has its share of the walk yet. The L1 walk waits for the
       cache-block operations, whose passes it reuses. A write of ``MAINT_CTRL.START`` is
       accepted and ``MAINT_STATUS.BUSY`` then stays high until reset, so every later write of
       ``MAINT_CTRL`` or ``MAINT_ADDR`` ends with ``PSLVERR``.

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
       ``top_upgrade_after_victim_c2``, ``top_random_atomics_c8``,
       ``top_random_atomics_errors_c2``, ``top_reset_mid_atomics_c2``,
       ``top_random_atomics_contend_c8``, ``top_amo_functions_c2``,
       ``top_lrsc_timeout_c2``
     - LR, SC and AMO are not wired into the L1.
   * - ``top_rcsc_order_c2``
     - Its rl and aq AMOs answer ``RSP_ERROR`` because atomics are not wired into the L1, and
       the test now fails on that response and on the forbidden store-buffering outcome.
   * - ``top_cbo_c2``, ``top_dr01_zero_then_unique_c2``, ``top_self_clean_full_wb_c2``,
       ``top_store_vs_clean_c2``, ``top_cbo_dma_c2``
     - Cache-block operations are not built.
   * - ``top_register_map_c2``, ``top_register_map_c8``
     - No L1 answers a maintenance start yet, so the idle invalidate of L1 0 that the test
       starts never ends and ``MAINT_STATUS.DONE`` is never set. The rest of the register walk
       passes.
   * - ``top_maint_c2``, ``top_maint_c8``, ``top_maint_reset_c2``, ``top_maint_l2_c2``,
       ``top_maint_l2_c8``, ``top_maint_reset_l2_c2``, ``top_register_map_l2_c2``,
       ``top_register_map_l2_c8``
     - No L1 and no L2 bank answers a maintenance start yet, so the first operation stays
       busy and the test stops after 50,000 cycles (the register walks fail only on
       ``DONE``).
   * - ``top_ecc_l2_c2``, ``top_ecc_l2_c8``
     - The L2 does not write a corrected word back, and an armed flip is not taken by the
       array write of a WriteBack into the L2, so ``INJ_CTRL.ARM`` stays set. The L1 rounds
       pass.
   * - ``top_registers_l2_c2``, ``top_registers_l2_c8``
     - In the L2 build an AXI write error on a victim written back to memory is not logged.
   * - ``top_victim_kill_c2``, ``top_copyback_snoop_c2`` and their L2 twins
     - The tests now require the corner case to be seen (the killed WriteBack of the victim
       ordered later, a request killed by a supply copy in flight), and the L1 on this branch
       does not reach it. A later L1 with MSHR merging passes both.
   * - ``l2_bank_directed``, ``l2_bank_reset``
     - The L2 bank testbench drives an error-ready input (``regs_bank_err_ready_i``) that the
       L2 bank does not have, so it does not compile.
   * - ``l2_bank_random_s1``, ``l2_bank_random_s2``
     - A request to a line whose eviction is ending (the victim's BRESP has come, the fill's tag
       is not yet written) is not killed and hits the evicted way. It gets the L2's stale data,
       or it takes ownership of a line that then leaves the L2, and inclusion is lost.
   * - ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``
     - Target merging is not built, so the six loads of two cores to one failing line take
       four AXI reads and the error is logged four times.
   * - ``top_load_merge_c2``, ``top_merge_full_c2``, ``top_merge_stores_c2``,
       ``top_merge_store_granted_c2``, ``top_merge_order_c2``, ``top_merge_snarf_c2``
     - Target merging is not built. The perform record also does not yet say whether an
       operation performed from an MSHR line buffer, and which MSHR, so no test can see a
       merge happen. Each test fails with "no ... merged" until both are in.
   * - ``top_random_merge_c2_s1``, ``top_random_merge_c2_s2``, ``top_random_merge_c8``,
       ``l1_random_merge_s1``
     - Target merging is not built, so no MSHR serves two targets and no store turns a waiting
       ReadShared into a ReadUnique.
   * - ``l1_random_merge_s2``
     - Besides the missing merges, a load binds the dirty value of a line in the cycle a remote
       MakeInvalid commits on it. Its perform event comes two cycles after its array read, in
       the commit cycle, so the witness order puts it after the invalidation. Either the
       specification states the perform stage of a load and a replay on an invalidating
       commit, or the RTL emits the event earlier.
   * - ``top_transit_hit_c2``, ``pipe_transit``
     - A load to a line waiting for its Upgrade, to a line whose supply copy is in flight, or to
       a dirty victim being copied out replays until the install (17 to 88 cycles in these
       runs) instead of hitting in three cycles.
   * - the other L2-build top-level tests in ``dv/known_failures.list``
     - Most fail as their bus-only twins do (atomics, CBOs, merging), and the list gives that
       reason. ``top_perf_stream_l2_c8``, ``top_perf_accept_l2_c8``, ``top_cbo_basic_l2_c2``
       and ``top_perf_stream_binv_l2_c8`` fail for causes not yet traced.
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
       ``top_transit_hit_c2`` and ``pipe_transit`` measure it.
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
     - An SC must succeed only where it directly follows its LR and no window block can be in
       force; every other SC whose reservation the model cannot see broken may fail, because
       an eviction of a clean line is not visible at the ports. A spurious SC failure outside
       that case is not caught. A thread's own cbo.flush or cbo.inval is allowed to keep or
       clear its reservation, as the specification does not say which.
   * - Full MSHR entry
     - A pass that meets an entry with four targets must wait for that MSHR's install rather
       than replay every cycle. The ports show only that the fifth request is no target and
       that the line is read once, so ``top_merge_full_c2`` cannot tell waiting from replaying.
   * - Store merged after the grant
     - At the ports, an MSHR that issues its own Upgrade after an S install looks like a store
       that waited for the fill and allocated an Upgrade of its own. ``top_merge_store_granted_c2``
       tells them apart only through the perform record's MSHR of the store.
   * - Coverage points
     - Verilator counts procedural statements only, and the test plan's cover points are not
       yet written as cover properties or covergroups.
   * - Lost side-read error events
     - By design (specification, register block): an L1 drops a copy-out or supply ECC event
       when more than two side reads of one bank find errors while its higher-priority events
       hold the log port. The log then shows ``OVERFLOW``, but the counts miss the dropped
       errors.

   * - A CBO by the L1 that holds the line dirty, in the L2 build
     - The commit's owner bit leaves out the requester, and the L2 section does not say how
       the bank learns that the requester's own dirty data is coming. The L2 bank bench does not
       issue such a CBO until the specification says.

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
     - 27 of the 30 mutant rows are drawn. The three rows of the L2 join with the L2. The
       register block grew into three units: its old row's line is gone, a replacement row
       (m32) survives ``apb_regs`` because that test reads no maintenance register, the
       error-log unit has one row (m33), and the maintenance unit gets one once its own test
       passes, which makes 32 rows.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written. No routed netlist exists, so no equivalence check and no
       netlist simulation from unknown state has been run.
