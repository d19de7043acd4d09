Test plan
=========

The testbench is module-based SystemVerilog. One thread BFM per hardware thread issues
constrained mixes of loads, stores, atomics, CBOs and fences on fixed seeds. The AXI4 slave
BFM adds random latency, backpressure and SLVERR or DECERR injection. A transaction-level
reference model of memory, written from :doc:`specification` and :doc:`interface`, gives the
expected values, and a witness-order checker builds the order of the reference document
(section 3.4) from the bus commits and each L1's perform events and checks every load against
it. A response monitor checks that every request gets exactly one response within the bound
of the specification's response-time section. Bound checker modules carry the concurrent
assertions of each unit.

Tests are listed in ``dv/tests.list``, and you run them with ``make test``. Unit benches exist for the
library, the fabric, the memory port, the register block, the pipeline, the bus side of the L1
and the whole L1. The protocol models run with ``make model``.

Cover points
------------

Each cover point is collected in the top-level and L1 benches and must be hit by the test
suite. The coverage run reports them beside line and branch coverage.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - group
     - points
   * - line state x processor event
     - every cell of the processor-event table in :doc:`protocol`: load, store drain, AMO, LR,
       SC, each CBO and eviction in each of the ten states, including replays in the
       transient states
   * - line state x snoop command
     - every cell of the snoop-answer and commit tables, for each of the eight L1-visible
       commands
   * - kill reasons
     - each of the six kill conditions asserted alone; memory-side kill; two reasons in one
       answer; a latched kill whose condition ends inside the window
   * - MSHR
     - each phase; request change before the grant; store after the grant (Upgrade after an S
       fill); all 8 MSHRs busy; 4 targets from 4 threads; a target of every kind; snarf with
       and without a later store; an errored snarf
   * - writeback buffer
     - 4 victims busy; victim supplies for ReadShared and stays; victim given to ReadUnique,
       CleanShared, CleanInvalid; victim cancelled by Upgrade, MakeUnique, MakeInvalid;
       WriteBack killed and retried; ordered victim kills; supply entry busy kill
   * - pipeline hazards
     - each of the five rules firing; rule 3 with a latched kill ignored; rule 3 with a
       supply-busy kill not ignored; rule 5 on the AMO write stage; fill yielding to a
       processor state write
   * - atomics
     - every AMO function at 4 and 8 bytes; LR, SC success and failure; SC through Upgrade;
       window opened, timed out, closed by SC, closed by another request; window kill of each
       command; window block after a kill (second review 2)
   * - ordering
     - fence; aq; rl; aq after rl (RCsc); store acknowledgment held by an older same-line
       request; forwarding from older and not younger entries; AMO after buffered store
   * - bus
     - all 64 IDs busy; aging winner; BackInvalidate winner (L2 build); beat contention of 9
       sources; completion every cycle
   * - errors
     - SLVERR and DECERR on a read with 1 to 4 targets and with snarfers; write error; sticky
       store error on a fence and on an rl store; correctable and uncorrectable ECC; poison
       round trip through AXI; malformed request of each kind
   * - reset
     - reset in every MSHR phase and with beats in flight; APB access during reset; a request
       in the first cycle after reset
   * - starvation
     - each wait counter reaching its limit of 8

Requirement corner cases
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - case
     - test
     - procedure and check
   * - a snoop that hits a line whose copyback is on the bus
     - ``top_copyback_snoop_c2``
     - Core 0 writes X, core 1 reads X (core 0 goes to ``LS_COPY_O``); a third request to X
       arrives while the copy is in flight. It must be killed and retried, and every load must
       match the witness order.
   * - a load merged into another thread's pending write miss
     - ``top_load_merge_c2``
     - Thread 0 stores to a missing line; thread 1 loads the same line before the fill. The
       load is a target of the ReadUnique MSHR and returns the value after thread 0's store
       if the store is ahead of it in the target list, before it otherwise.
   * - an SC whose upgrade loses to a snoop invalidation
     - ``top_sc_upgrade_loses_c2``
     - LR on a line that is then downgraded to S; the window times out; another core's
       ReadUnique commits before the SC's Upgrade. The Upgrade is killed by its own
       requester and the SC answers 1 without writing.
   * - a victim whose copyback is killed and reissued
     - ``top_victim_kill_c2``
     - A dirty victim's WriteBack is killed (by a committed MSHR or the memory side) and
       retried aged until it commits; memory ends with the latest data.
   * - an AXI error on a fill with four merged targets
     - ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``
     - Four threads miss on one line; the read returns SLVERR (DECERR). All four answer
       ``RSP_ERROR``, the line is not installed, the error is logged once with its address.

Design-review and model cases
-----------------------------

Each row is a directed test. A row marked "planned" is not yet in the suite and stands in the
known-issues list until it passes.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - test
     - case
     - procedure and check
   * - ``l1_dr01``
     - DR-01
     - A ReadUnique fill has its beats but is held from installing by bank pressure; a snoop
       to the line arrives. The L1 must answer kill until its install.
   * - ``top_dr01_zero_then_unique_c2``
     - DR-01, protocol model trace
     - Core 0 runs cbo.zero on X; while its MakeUnique is committed but not installed, core 1
       issues LR and a store to X. Core 1's ReadUnique must be killed until core 0 installs M,
       and at most one transaction to X is ever ordered.
   * - ``top_amo_after_store_c2``
     - DR-02
     - Thread 0 stores 5 to X, then ``amoadd.d X,1`` without aq or rl on an M line. The AMO
       returns 5 and X ends as 6. Repeat with LR/SC and cbo.zero.
   * - ``top_release_after_miss_c2``
     - DR-03
     - Thread 0's load to X misses; ``amoswap.w.rl L,0`` follows. Core 1 spins on L, then
       stores X=1. Thread 0's load must return the old X.
   * - ``top_store_after_grant_c2``
     - DR-04, both models
     - Core 1's load misses X and is granted; in the window a store of core 1 to X merges;
       core 0's load miss to X waits and snarfs. Core 1 must install S and then Upgrade; no
       two caches ever hold X with one writable.
   * - ``l1_store_after_grant``
     - DR-04, pipeline model trace
     - Same in the L1 bench with the other agent keeping an O copy.
   * - ``top_lrsc_window_c8``
     - DR-05, MF-3
     - Thread 0 of core 0 runs LR X; core 1 reads X and cores 2 and 3 store X during the
       window; thread 1 of core 0 stores X. All are held until the SC, which succeeds; the
       window never stays open without its reservation.
   * - ``top_load_store_load_miss_c2``
     - DR-06
     - Load X misses, store X=5, load X: the first returns the old value, the second 5.
   * - ``top_amo_vs_snoop_c2``
     - DR-07
     - Core 0 holds X in M and streams AMOs to X while core 1 issues ReadUnique to X. Every
       AMO result must be in the value core 1 sees.
   * - ``top_store_vs_clean_c2``
     - DR-07, protocol model trace
     - Core 0 streams stores to its M line X while core 1 runs cbo.clean on X. No store is
       lost and memory holds the value of the commit point.
   * - ``l1_store_vs_snoop_window``
     - DR-07, pipeline model trace
     - A store to an M line is in S2 at T+3 of another agent's ReadShared. It must replay and
       perform after the commit in the new state's rules.
   * - ``top_store_error_fence_c2``
     - DR-08
     - A store to a DECERR region is acknowledged; the fill fails; the next fence answers
       ``RSP_ERROR`` and the one after it ``RSP_OKAY``.
   * - ``top_self_clean_full_wb_c2``
     - DR-09, protocol model trace
     - Core 0 fills its four victim entries while AXI writes are held off, then runs cbo.clean
       on its own M line. The clean supplies from the supply entry and completes once writes
       resume; nothing hangs.
   * - ``coh_unit``
     - DR-09, DR-01
     - Supply entry busy kill, kill from commit to install, victim given to a unique request.
   * - ``top_poison_c2``, ``top_poison_c8``
     - DR-10
     - Poisoned words written back and read again answer ``RSP_POISON``.
   * - ``l1_accept_rate``, ``top_perf_accept_c2``, ``top_perf_accept_c8``
     - DR-11
     - Four threads, hit-dominated mix with 8 misses outstanding: 0.9 accepted per cycle or
       more.
   * - ``top_perf_stream_c8``
     - DR-14
     - Eight cores stream read misses to distinct lines against a 60-cycle memory: the
       response channel is busy 85 percent of cycles or more.
   * - ``fabric``
     - DR-13, SR-3
     - Arbitration phases, aging, ID exhaustion, BackInvalidate priority and the grant bounds.
   * - ``fabric_fairness``
     - DF-1
     - Agent 3 requests lines of its own while the other seven L1s contend for 12 lines and
       six in ten of their broadcasts are killed. Every held request of agent 3 is granted
       within the held bound, and the run counts the grants to aged requesters while it
       waited, so the case is shown to happen.
   * - ``top_cbo_l2_c2`` (planned, L2 build)
     - SR-1
     - cbo.clean, cbo.flush and cbo.inval on lines dirty in an L1 and in the L2: each
       completes only after BRESP, flush and inval leave no L2 copy.
   * - ``top_lr_spin_c2``
     - SR-2
     - Thread 0 spins LR/SC on X; core 1 stores X. Core 1's store completes within the bound.
   * - ``top_amo_row_c2``
     - SR-4, pipeline model trace
     - Thread 0 runs AMOs on word 0 of a row while thread 1 stores to word 1 of the same row
       back to back. Both results survive.
   * - ``top_rcsc_order_c2``
     - SR-5
     - A store with rl followed by a load with aq to another line: the load does not perform
       before the store.
   * - ``l1_starvation``
     - SR-6
     - A stream of load hits on one bank while a fill, a copy-out and line-buffer responses
       wait: each is served within its bound.
   * - ``top_rule3_supply_kill_c2``
     - MF-1, protocol model trace
     - Core 0 holds A and B in M. Core 1's ReadShared A commits (supply entry busy); core 1's
       ReadShared B is broadcast while the supply is in flight, and core 0 stores to B. The
       supply entry frees before T+3 of B, B commits, and core 0's store must have replayed:
       no store is lost.
   * - ``top_upgrade_after_victim_c2``
     - MF-2, protocol model trace
     - Core 0 makes X dirty and core 1 reads it (O and S); core 0 evicts X with AXI writes held
       off; core 1 runs LR X. Its Upgrade cancels the victim and must install M; core 1 later
       evicts X and core 0's read returns the latest data.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - target
     - test
     - pass criterion
   * - L1 hit latency
     - ``l1_hit_latency``
     - 3 cycles, accepted to response
   * - L1 accept rate
     - ``top_perf_accept_c2``, ``top_perf_accept_c8``
     - 0.9 per cycle or more
   * - response channel busy
     - ``top_perf_stream_c8``
     - 85 percent or more
   * - L2 hit latency (L2 build)
     - ``top_l2_hit_latency_c2`` (planned)
     - 20 cycles or fewer unloaded
   * - response-time bound
     - every top-level test
     - every response within the bound of the specification

Reset
-----

``top_reset_mid_c2``, ``top_reset_mid_c8``, ``l1_reset_s1``, ``l1_reset_s2`` and
``pipe_reset_s1`` reset the block under traffic with requests in every phase, check that no
port accepts a transfer during reset, and issue an access in the first cycle after reset. A
test runs from random initial register state (``-initreg random``).

Hazard-rule assertions
----------------------

Each hazard rule of the tag and state pipeline has a concurrent assertion in
``rtl/checkers/tsd_tag_pipe_chk.sv``. Each was seen to fire on a one-line fault that removes
its rule, applied to a copy of the tree:

.. list-table::
   :header-rows: 1
   :widths: 10 45 20 25

   * - rule
     - fault
     - test
     - what fired
   * - 1
     - a same-cycle snoop state write no longer replays the pass
     - ``pipe_random_s1``
     - ``a_rule1_snoop_wins``
   * - 2
     - a state change between S1 and S2 no longer replays the pass
     - ``pipe_random_s1``
     - ``a_rule2_changed``
   * - 3
     - the snoop window no longer replays a state- or data-changing pass
     - ``l1_store_vs_snoop_window``
     - ``a_rule3_window`` and the bench's data check
   * - 4
     - the S2 to S1 bypass removed
     - ``l1_same_set``
     - ``a_rule4_state_bypass``, ``a_rule4_tag_bypass``
   * - 5
     - S0 no longer blocks a row with a drain write pending in S1
     - ``pipe_hot_s1``
     - ``a_rule5_pending_row`` and the data checks

A second rule 1 fault, which gave the pass write priority over the snoop write in the state
flops, was caught by nothing, because the replay of rule 1 keeps the two writes from ever
meeting. The copy-out half of rule 5 was not faulted.

Top-level checkers against RTL faults
-------------------------------------

Each top-level checker was seen to fire on a one-line fault applied to a copy of the RTL and
run with ``top_random_c2_s1``:

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - checker
     - fault
     - first report
   * - load value
     - one bit of the S2 load word flipped in the tag pipeline
     - a load differs from the latest store in witness order
   * - single writer
     - the snoop pipeline keeps an E line valid on an invalidating snoop
     - a store performs in a cache that is not the line's unique holder
   * - same-line response order
     - the core port ignores same-line dependencies between queued requests
     - a store responds before an older load to its line
   * - exactly one response
     - the core port never frees a responded queue entry
     - a response has no outstanding request
   * - response bound and watchdog
     - the bus port never presents an MSHR request
     - a load waits past the bound, then the watchdog ends the run

The end-of-test check for requests that never got a response was not reached by any of these
faults, because an earlier check or the watchdog ended the run first. One fault, removing the
same-line condition from the acceptance-cycle bypass of a load, was caught by no test.

Coverage
--------

``make coverage`` builds every bench of ``dv/tests.list`` under Verilator with line and branch
coverage of ``rtl/`` (the macro models and the checkers are left out), runs each with its
seed from a random initial state, merges the passing runs and reports per file. A bench that
fails to build or run, a missing report section or a figure under 90 percent fails the run.
No line is excluded. The last full run, on the tree with atomics, CBOs and target merging not
yet wired in, measured:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - RTL
     - lines
     - branches
   * - ``rtl/common``
     - 65 of 65 (100.0%)
     - 39 of 39 (100.0%)
   * - ``rtl/l1``
     - 1,632 of 1,635 (99.8%)
     - 596 of 599 (99.5%)
   * - ``rtl/bus``
     - 206 of 206 (100.0%)
     - 61 of 61 (100.0%)
   * - ``rtl/mem``
     - 263 of 263 (100.0%)
     - 140 of 141 (99.3%)
   * - all
     - 2,166 of 2,169 (99.9%)
     - 836 of 840 (99.5%)

Verilator places coverage points only on procedural statements and on the arms of ``if``,
``case`` and ``?:``, so continuous assignments are not counted and the figures cover about
2,200 of the 9,200 lines of RTL. The test plan's cover points are not yet written as
covergroups or cover properties, so the run reports none and exits with a failure. For both
reasons coverage is not yet part of ``make ci``.

Formal verification
-------------------

``make formal`` runs SymbiYosys on the bus fabric and the memory port. Each design is wrapped
in a harness under ``formal/`` that drives its inputs freely within the bus rules and the AXI4
slave rules, and checks immediate assertions. The fabric runs with two L1s and the memory
side, narrowed to 3-bit line addresses and 8-bit data, and its grant bounds also with three
L1s and the memory side, narrowed to 2-bit lines and 1-bit data. A grant-bound task watches one
requester, chosen freely at reset, holds its request until the grant and lets every other
agent request, answer and kill freely. It checks only the bound, and leaves the other
assertions to the safety task, so that it reaches a useful depth. The memory port runs with at
most eight transactions in flight. Reset is applied in the first cycle only. Every property
also exists as a concurrent assertion in the design's bound checker, which runs in every
simulation (the grant bounds as ``a_held_bound`` and ``a_retry_bound`` in the fabric checker).

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - property
     - design
     - result
   * - commits four cycles after their broadcast, in broadcast order
     - fabric
     - proved (k-induction)
   * - no two transactions to one line in the window T to T+4
     - fabric
     - proved (k-induction)
   * - at most one grant a cycle, only to a requester that asked, with its request
     - fabric
     - proved (k-induction)
   * - a transaction ID granted only while free and freed exactly once
     - fabric
     - proved (k-induction)
   * - a line's two beats back to back from one source
     - fabric
     - proved (k-induction)
   * - a killed requester is broadcast within K + 7 + 5 (NumCores - 1 + B) + F
     - fabric
     - bounded: 30 cycles with two L1s (``retry``) and with three L1s (``retry_three``)
   * - a held request is broadcast within P + 6 + 5 (NumCores - 1 + B) + F, and a memory-side
       request within P + 6 + 5 NumCores + F
     - fabric
     - bounded: 30 cycles with two L1s, without and with memory-side requests
       (``progress_two``, ``progress_two_mem``), 29 cycles with three L1s and the memory
       side (``progress_three_mem``)
   * - AXI requests and write data held until ready with a stable payload, burst shape
     - memory port
     - proved (k-induction)
   * - snoop answers at T+3, never shared or owner
     - memory port
     - proved (k-induction)
   * - no AXI ID in use twice, two beats per accepted read, one completion per write
     - memory port
     - bounded, 15 cycles
   * - every accepted read and write completes within a bound
     - memory port
     - undecided, not run

A bounded result holds only for traces of that many cycles from reset. With three L1s the
held bound is 16 cycles for an L1 and 21 for the memory side, so a 29-cycle trace holds a
whole violating wait only if the watched request starts within the first 11 cycles after
reset (the first 6 for the memory side). That task took 31 minutes on a shared machine, the
last cycle of depth 11 of them. The task catches the fault it was written for: with the
arbiter from before design review DF-1, which took retries after a kill first and aged only
blocked requesters, ``progress_three_mem`` fails at step 18.

At the memory port, 15 cycles reach one complete read and one write acknowledgment, so its
end-to-end properties rest on simulation. Formal is not yet part of ``make ci``.

Mutation testing
----------------

``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn with ``shuf`` from a fixed random
source by ``dv/mutants/draw.sh``, each with the operator that made it and the test that must
catch it. ``make mutants`` applies each to a copy of the tree and runs its test; a fault counts
as caught only when the test fails on a check or on the cycle watchdog, never on a build error
or a wall-clock time-out. A unit's rows joined the table in the landing where its own tests
first passed, and later draws only add rows. The L2 rows join with the L2.
