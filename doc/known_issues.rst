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
   * - ``pipe_random_s1``, ``pipe_random_s2``, ``pipe_reset_s1``, ``pipe_reset_s2``,
       ``pipe_err_hold``
     - The pipeline bench's snoop model writes line states on random ways whose line is not in
       its snoop window. The real snoop pipeline writes a commit's state only while the line
       is in the last window cycle, which the pipeline now relies on (specification, hazard
       rules), so rule 1's assertion fires and a store is lost under that model. The bench
       model is to be brought to the specification.
   * - ``top_copyback_snoop_c2``, ``top_victim_kill_c2``
     - They expect a WriteBack that was killed once to be ordered later, and a request to be
       killed by a supply copy in flight. With merging and loads hitting lines in
       ``LS_COPY_O`` and ``LS_COPY_I``, fewer requests reach the bus in these rounds, and a
       WriteBack can be cancelled by a ReadUnique after its kill, which the specification
       allows. The expectations are under review with the test's owner.
   * - ``coh_unit``
     - Its store-refusal case expects the MSHR file to refuse a store after the grant of a
       ReadShared or into a snarfing entry. The specification now lets that store merge, and
       the entry continues as an Upgrade after an S install, so the bench case disagrees with
       the specification and is to be rewritten.
   * - ``top_register_map_c2``, ``top_register_map_c8``
     - No L1 answers a maintenance start yet, so the idle invalidate of L1 0 that the test
       starts never ends and ``MAINT_STATUS.DONE`` is never set. The rest of the register walk
       passes.
   * - ``top_ecc_c2``, ``top_ecc_c8``, ``top_err_saturate_c2``
     - The L1 logs its ECC errors with ``SYNDROME`` 0, where the interface's error log gives
       the SECDED syndrome, and 0xFF for a word stored poisoned. Injection, correction, poison,
       counts, saturation, overflow and the interrupt pass.
   * - ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``
     - Target merging is not built, so the six loads of two cores to one failing line take
       four AXI reads and the error is logged four times.
   * - ``top_load_merge_c2``, ``top_merge_full_c2``, ``top_merge_stores_c2``,
       ``top_merge_store_granted_c2``, ``top_merge_order_c2``, ``top_merge_snarf_c2``,
       ``top_random_merge_c2_s1``, ``top_random_merge_c2_s2``, ``top_random_merge_c8``,
       ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``, ``l1_random_merge_s1``,
       ``l1_random_merge_s2``
     - Target merging is built, and the perform record now names the line buffer and MSHR
       that served an operation (``src``, ``mshr``). The testbench's merge monitor and the L1
       bench do not read these fields yet, so every test fails with "no merge seen" or "no
       request was served as an MSHR target". ``top_contend_c8`` passes with merging.
   * - ``top_transit_hit_c2``
     - It expects a 3-cycle load in every round. The specification has a load to a line with a
       pending Upgrade hit only until that Upgrade commits, and replay while another agent's
       snoop to its line is in the last two window cycles, so some rounds take 4 to 9 cycles.
       The rounds inside the Upgrade interval and the copy interval are to be counted alone.
   * - ``pipe_transit``
     - It expects a load to a dirty victim being copied out to hit. The victim's tag is
       replaced at allocation, so the load misses and waits for the writeback entry. The
       specification's tables cover a line that stays in the array while its supply copy is
       read, not a victim.

   * - every L2-build top-level test (``top_*_l2_c2*`` and ``top_*_l2_c8*``), including
       ``top_hit_latency_l2_c2``, ``top_perf_stream_binv_l2_c8``, ``top_cbo_l2_c2`` and
       ``top_reset_sweep_l2_c2``
     - The L2 build is not built. ``rtl/tsd_l2.f`` does not exist and ``tsd_top`` rejects
       ``BUILD_L2`` at elaboration, so these runs stop before the first cycle.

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
   * - L1 timing
     - ``make synth`` closes the L1 with 0 ps to spare by the layout estimate. Before repair
       with ideal clocks, the core request input misses by 204 ps through the store-buffer
       write and its coalescing check, and the completion input by 39 ps. The commit input and
       the S1 side-port path now meet (+646 ps, and +403 ps for the S1 stage). Successive runs
       on slightly different RTL gave -204 ps to -344 ps for the core request path. The core request path
       needs the store-buffer write registered, which moves a store's first forwarding cycle.
   * - Pipeline model and the registered snoop write
     - The snoop pipeline's state write now lands a cycle after its commit, and S2 relies on
       the snoop window instead of comparing that write (specification, hazard rules). The
       pipeline model (``model/tsd_pipeline.m``) still writes the snoop's state in the commit
       cycle and was not re-run for this change. Rule 1's and rule 2's assertions in the
       tag-pipe checker cover the new timing in every L1 test.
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
