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
   * - Atomics merging into an MSHR
     - An AMO, LR or SC that meets an MSHR on its line does not become one of its targets. It
       waits for that MSHR's install and then runs on the installed line.
   * - ECC error injection, ECC logs and the maintenance engine
     - Their register windows are reserved and answer ``PSLVERR``. No top-level test injects
       an ECC error into the data arrays.
   * - L2 build in the test suite
     - The L2 build lints, elaborates and synthesizes, but no test in ``dv/tests.list`` runs it
       yet: the L2 bank bench and the L2-build top-level tests are being written from the
       specification. The L2 hit latency and the L2-build streaming figure are therefore not
       measured by ``make test``.
   * - L2 maintenance walk
     - The L2 banks take ``maint_req_t`` but never answer with done, so a maintenance
       operation with L2 scope stays busy until reset.
   * - Corrected words written back into the L2
     - The errors table says a corrected word is written back to the L2 array when the line
       stays in the L2. The banks correct in line and log, but do not write the word back, so
       a later hit on the word corrects and logs it again.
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
   * - ``top_store_vs_clean_c2``
     - In none of the eight rounds did core 0's stores perform on both sides of core 1's
       clean commit, so the case is not shown. The data checks pass.
   * - ``top_random_atomics_errors_c2``
     - The memory port's assertion ``a_one_per_line`` fires at about cycle 6851 (seed 8): a data
       transaction on a line commits while the memory side still has another one on that line
       in flight. This can be a coherence fault at the memory side. The two bus transactions
       are not yet traced. A trial MSHR waiter order (below) moved the same report to
       ``top_random_atomics_c2`` at cycle 8280 and cleared it here, so it depends on timing
       rather than on one L1 sequence.
   * - ``top_perf_stream_c8``
     - The response channel meets its target (90.2 percent busy against 85), but some loads
       respond after 4,956 cycles against the specification's bound of 3,504. A miss that
       finds every MSHR busy waits for a free one, and each MSHR that frees goes to a younger
       request, so one load per thread waits until the stream ends. The bound's walk assumes
       the oldest waiter gets the next MSHR. A waiter order was built and withdrawn: an age
       matrix of the 16 queue slots and 8 store-buffer entries refused for want of an MSHR,
       which let only the oldest be woken and allocate. With it the longest response was 774
       cycles, ``top_contend_c8`` and the accept tests passed (0.913 to 0.939 per cycle), but
       ``top_random_atomics_c2`` failed on the memory port's ``a_one_per_line``, so it was
       reverted until that report is traced.
   * - ``top_reset_mid_atomics_c2``
     - At cycle 10136 (seed 9) a load of core 0 thread 3 at word 0x20018 reads
       0x33e4ace10ded6598, where the latest store in witness order gives 0x33e4c1a034086598.
       Not yet traced.
   * - ``top_random_atomics_contend_c8``
     - With 32 threads on contended lines, AMOs respond after up to 3,473 cycles against the
       bound of 3,324.
   * - ``top_self_clean_full_wb_c2``
     - The clean commits (cycle 161 with seed 1) before any victim's WriteBack has committed,
       so the test sees no full victim entries at the clean's commit. Its other checks pass.
   * - ``pipe_random_s1``, ``pipe_random_s2``, ``pipe_reset_s1``, ``pipe_reset_s2``,
       ``pipe_err_hold``
     - The pipeline bench's snoop model writes line states on random ways whose line is not in
       its snoop window. The real snoop pipeline writes a commit's state only while the line
       is in the last window cycle, which the pipeline now relies on (specification, hazard
       rules), so rule 1's assertion fires and a store is lost under that model. The bench
       model is to be brought to the specification.
   * - ``coh_unit``
     - Its store-refusal case expects the MSHR file to refuse a store after the grant of a
       ReadShared or into a snarfing entry. The specification now lets that store merge, and
       the entry continues as an Upgrade after an S install, so the bench case disagrees with
       the specification and is to be rewritten.
   * - ``top_register_map_c2``, ``top_register_map_c8``
     - No L1 answers a maintenance start yet, so the idle invalidate of L1 0 that the test
       starts never ends and ``MAINT_STATUS.DONE`` is never set. The rest of the register walk
       passes.
   * - ``top_maint_c2``, ``top_maint_c8``, ``top_maint_reset_c2``
     - No L1 answers a maintenance start yet, so the first operation stays busy and the test
       stops after 50,000 cycles.
   * - ``pipe_transit``
     - It expects a load to a dirty victim being copied out to hit. The victim's tag is
       replaced at allocation, so the load misses and waits for the writeback entry. The
       specification's tables cover a line that stays in the array while its supply copy is
       read, not a victim.
   * - ``l2_bank_random_s1``, ``l2_bank_random_s2``
     - A request to a line whose eviction is ending (the victim's BRESP has come, the fill's tag
       is not yet written) is not killed and hits the evicted way. It gets the L2's stale data,
       or it takes ownership of a line that then leaves the L2, and inclusion is lost.
   * - ``top_copyback_snoop_l2_c2``, ``top_copyback_snoop_l2_c8``
     - In the L2 build the L2 acknowledges a WriteBack 8 cycles after its commit (27 in the
       bus-only build), so none of the 32 eviction rounds puts core 1's request on the ordered
       victim and the test cannot show its case. The supply-copy rounds at eight cores show
       theirs (16 of 32).
   * - ``pipe_transit``
     - A load of an idle thread to a dirty victim in ``LS_COPY_I`` waits until the victim entry
       is freed (31 cycles) instead of hitting in 3.
   * - L2-build twins of failing bus-only tests (atomics, CBOs, maintenance, target merging,
       transit hits)
     - They fail in the L2 build for the reason their bus-only twin fails, as listed in
       ``dv/known_failures.list``.
   * - ``top_ecc_l2_c2``
     - A second L2 hit on a word whose single-bit error was corrected logs it again. The Errors
       table of the specification has the bank write the corrected word back when the line
       stays in the L2. The L1 rounds and the other L2 rounds pass in the L2 build.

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
       to a dirty victim in ``LS_COPY_I`` still waits for the victim entry (``pipe_transit``).
       Latency only, no wrong data.
   * - L1 timing
     - ``make synth`` closes the L1 by 53 ps by the layout estimate. Before repair with ideal
       clocks, the snoop pipeline's S1 register misses by 157 ps into the store buffer, the
       snoop input by 146 ps and the core request input by 94 ps. The commit input and the S1
       side-port path now meet (+615 ps, and +552 ps for the S1 stage). Runs a few commits
       apart gave the core request path between -94 ps and -344 ps. The core request path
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
     - An SC must succeed only where it directly follows its LR, no younger request of its
       thread was accepted before it answered, no other local thread had a window on the line
       and no window block can be in force. Every other SC whose reservation the model cannot
       see broken may fail, because an eviction of a clean line is not visible at the ports.
       A spurious SC failure outside that case is not caught; in the lock loops of
       ``top_lrsc_window_c8`` only a few SCs (4 of 276 in the last run) are held to their
       window. A thread's own cbo.flush or cbo.inval is allowed to keep or
       clear its reservation, as the specification does not say which.
   * - Source of a perform event
     - The merge tests take a load or store event in perform slot 0 as an MSHR target served
       from a line buffer, as the RTL emits them today (the atomics unit also uses the low
       slots). The interface does not yet state the meaning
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
       MSHR as the ReadShared) and the store's perform slot (slot 0).
   * - Coverage points
     - Verilator counts procedural statements only, and the test plan's cover points are not
       yet written as cover properties or covergroups.
         * - L2 streaming rate and fairness under full MSHRs
     - A scratch run of ``top_perf_stream_c8`` on a copy of the top-level bench set to the L2
       build (not in the suite) kept the response channel 77.4% busy against 85%, and some
       loads responded after about 4,800 cycles, past the specification's bound. The 32 L2
       MSHRs are all in use in that test, each for the AXI latency plus about 15 cycles of
       queueing, buffer read-out and array and tag writes, which caps the rate near 0.4 lines
       a cycle. A bank kills a request when its eight MSHRs are in use, and a retried request
       has no claim on the next MSHR that frees, so later requests can take it first. A trial
       that reserved freed MSHRs for killed requests left them idle while the requests came
       back and lowered the rate, so it was not kept. The response-time bound of the
       specification does not yet count these kills either.
   * - L2 timing
     - ``make synth`` closes one L2 bank by 22 ps by the layout estimate. Before repair with
       ideal clocks the T+2 victim choice misses by up to 299 ps and the sweep's write mask by
       219 ps. The victim choice needs another register stage before layout.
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
          - 27 of the 30 mutant rows are drawn. The three rows of the L2 are drawn once the L2's
       own tests pass in the suite. The
       register block grew into three units: its old row's line is gone, a replacement row
       (m32) survives ``apb_regs`` because that test reads no maintenance register, and the
       error-log and maintenance units get one row each once their own tests pass on this
       branch, which makes 32 rows.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written. No routed netlist exists, so no equivalence check and no
       netlist simulation from unknown state has been run.
