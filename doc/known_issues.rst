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
   * - L2 build
     - ``Build = BUILD_L2`` stops elaboration with an error, so the L2 hit latency target is
       not measured, and the L2 rules of the specification (CBOs through the L2,
       BackInvalidate) are not exercised at the top level.
   * - ECC error injection, ECC logs and the maintenance engine
     - Their register windows are reserved and answer ``PSLVERR``. No top-level test injects
       an ECC error into the data arrays.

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
   * - ``top_perf_stream_c8``
     - The response channel meets its target (90.2 percent busy against 85), but some loads
       respond after 4,956 cycles against the specification's bound of 3,504. A miss that
       finds every MSHR busy waits for a free one, and each MSHR that frees goes to a younger
       request, so one load per thread waits until the stream ends. The bound's walk assumes
       the oldest waiter gets the next MSHR. On the arbiter before the fairness change the
       same loads waited 2,908 cycles, under the bound by chance. The grant order only moved
       the timing.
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
   * - Fabric grant bound, proof depth
     - Every requester that A2 passes over now ages, so each held request has the bound that
       the specification derives (design review DF-1). The formal proofs of the grant bounds
       are bounded: 30 cycles from reset with two L1s and the memory side, 29 cycles (held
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
     - 27 of the 30 mutant rows are drawn. The three rows of the L2 join with the L2.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written. No routed netlist exists, so no equivalence check and no
       netlist simulation from unknown state has been run.
