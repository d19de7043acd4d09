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

Tests are listed in ``dv/tests.list``, and you run them with ``make test``. Every top-level
test runs in both builds with the same reference model and checkers. The testbench top
``tsd_tb_top`` takes the build as its ``Build`` parameter, and each build has its own file list
and four tops: ``dv/tb/tsd_tb.f`` with ``tsd_tb_c2``, ``tsd_tb_c3``, ``tsd_tb_c5`` and
``tsd_tb_c8`` for the bus-only build, and ``dv/tb/tsd_tb_l2.f`` with ``tsd_tb_l2_c2``,
``tsd_tb_l2_c3``, ``tsd_tb_l2_c5`` and ``tsd_tb_l2_c8`` for the L2 build. An
L2-build test carries ``_l2`` before its core count (``top_random_l2_c2_s1``) and runs at the
core counts of its bus-only twin. Unit benches exist for the
library, the fabric, the memory port, the register block, the pipeline, the bus side of the L1
and the whole L1. The protocol models run with ``make model``.

Every test starts the design under test from random state. In the top-level benches this is
``tsd_top``, and in a unit bench the unit under test, whose modules are named for each bench in
``dv/run_tests.sh``. Each register and RAM word of the design takes a value drawn from the
test's seed, and the design runs in two states while the bench, the BFMs, the reference model
and the monitors stay four-state. The design must therefore reach a known state through its own
reset and initialization. ``make test SIM_START=x`` runs the same tests with every register of
the design unknown, and each bench must pass in both modes. The two reset benches of
``dv/gate`` always start their design unknown.

To follow one line through a top-level run, add ``+trace_line=LINE`` (the line address in
hex, ``+trace_line=4002``) to the test's arguments. Every L1 then prints each S2 pass on the
line with its outcome, the state writes and victims on its set, its grants, snoop answers and
performs, and the testbench prints the line's commits, data beats and AXI writes, each line of
output beginning with ``trace`` and the cycle.

Seeds and replay
----------------

The benches draw their stimulus from generators of their own in ``tsd_stim_pkg``, not from
``$urandom``. The runner and ``dv/coverage.sh`` pass the seed of a test's line as
``+seed=N``, and every agent draws from its own stream, which starts from that seed and the
stream's number. There is one stream per thread BFM, one for the AXI slave, one for the test
body, and in the unit benches one per agent, lane or process that draws. A stream is a 64-bit
splitmix64 sequence, so it does not depend on the simulator or on the order in which agents
run in a cycle, and a seed gives the same requests in the simulator and under Verilator. A
bench run without ``+seed`` draws on seed 1 and prints a note.

Two runs of one seed can still part, because each simulator draws the design's start state
in its own way. Draws that depend on timing then follow the run: the AXI slave's choice among
ready bursts, the lock loops of the thread BFMs, which wait for their answers, and the hit
mix, which counts the misses of the whole core.

Add ``+stim_log`` to a test's arguments to print every request as it is taken, one line each
beginning with ``stim``. The thread BFMs print the core, thread, request number, cycle and the
request's fields, the L1 unit bench prints its core port requests, the fabric bench each new
request of an agent, the memory-port bench each transaction it starts, and the coherence bench
each random pass. Sort the ``stim`` lines of two logs and compare them. Leave out the cycle
field to compare requests alone.

The ``stim`` lines, cycles included, and the check counts were the same in both simulators for
the eight two-core random mixes of the bus-only build, ``top_random_c2_s1`` on seeds 201 to 203,
and the L1 unit bench on seeds 1 to 23. The L2 build, the eight-core benches and the other unit
benches were not compared.

Timing-dependent faults show up only when the timing moves, and the seeds of ``make test`` hold
it still. ``make test-seeds`` runs every top-level line whose test is the random mix alone
(``random`` and ``bad_be``) again on further seeds, 101 to 110 by default, in both builds. A run
that fails is added to ``dv/tests.list`` under its seed (``top_random_atomics_errors_c2_seed107``).
Such a line no longer replays its failure once the stimulus changes, but still runs as a further
random mix. The results of the latest sweep are in the README ("Measured results").

Core counts
-----------

Most top-level tests run at 2 and 8 cores. Three tests also run at 3 and at 5 cores in each
build, so that counts that are odd and not a power of two reach the fabric's arbitration, the
ID pool, the snoop combine and the bound checkers. The bench, the reference model, the
monitors and the cover modules take the count from the bench top's ``NumCores``, and the
response-time bound is computed for it (``response_bound`` takes ``N``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - tests
     - what they run and count
   * - ``top_random_c3_s1``, ``top_random_c5_s1``, ``top_random_l2_c3_s1``,
       ``top_random_l2_c5_s1``
     - the random mix, 600 operations per thread at 3 cores and 400 at 5. Every load is
       checked against the witness order and every response against the bound. The checker
       prints the responses, loads checked, stores performed, commits, kills and beats, and
       the longest response time against the bound
   * - ``top_bound_retry_c3``, ``top_bound_retry_c5``, ``top_bound_retry_l2_c3``,
       ``top_bound_retry_l2_c5``
     - 90 percent of the traffic on four shared lines. Each L1 prints its install waits, own
       kills, retries behind other grants and MSHR waits against their bounds. The own kills
       and the retries behind other grants, summed over the L1s, must be non-zero
   * - ``top_maint_c3``, ``top_maint_c5``, ``top_maint_l2_c3``, ``top_maint_l2_c5``
     - the sequence of ``top_maint_c2`` (see "Maintenance"), which targets a random L1 of the
       build and ends with a clean and a flush of everything, each L1 in turn in the bus-only
       build. All of AXI memory must then equal the model

All twelve pass in the simulator. In ``top_bound_retry_c3`` every L1 saw 393 to 506 own kills
and 167 to 233 retries behind other grants, and the longest response took 456 cycles.

Cover points
------------

Each cover point is collected in the top-level and L1 benches and must be hit by the test
suite. The points are cover properties and covergroups in ``dv/coverage/``, bound into the RTL
by ``dv/coverage/tsd_cover_binds.sv``, and the file lists of the top-level and L1 benches
include them through ``dv/coverage/cover.f``. The simulator compiles and runs them with the
rest of the bench, and ``make coverage`` counts them with Verilator's ``--coverage-user``.
The coverage report lists every point with its hit count, under the name
``module.label`` for a cover property (``tsd_mshr_file_cover.all_mshrs_busy``) and
``file.group.point.bin`` for a covergroup bin
(``tsd_tag_pipe_cover.cg_processor_event.state_x_event.ls_s_x_store``). Counts are summed over
every instance and every run. Verilator writes the bins of only one instance of a covergroup
declared in a module, so each cover module samples its covergroups through one collector object
in a package of its own (``tsd_tag_pipe_cover_pkg::collect``), which every instance calls.
The bin lists that several covergroups share (line states and snoop commands) are macros of
``dv/coverage/tsd_cover_bins.svh``, so a bin keeps one name in every group.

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

The groups are written in these modules:

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - group
     - module, bound into
     - what is sampled
   * - line state x processor event
     - ``tsd_tag_pipe_cover``, ``tsd_tag_pipe_decide``
     - the state and event of every S2 pass that is not replayed by rule 2 or held by its
       queue, crossed (90 cells), and the victim state of every allocation
   * - line state x snoop command
     - ``tsd_snoop_pipe_cover``, ``tsd_snoop_pipe``
     - the stage 1 state of another agent's broadcast crossed with its command (70 cells), and
       the state at an unkilled commit crossed with its command (42 cells)
   * - kill reasons
     - ``tsd_snoop_pipe_cover``, ``tsd_bus_fabric_cover``, ``tsd_l1_cover``
     - each stage 1 kill condition alone, the supply-busy kill alone, two conditions in one
       answer, a memory-side kill and a killed commit, and a window kill or an MSHR kill
       latched at T+1 whose window closes or whose MSHR installs before T+4
   * - MSHR
     - ``tsd_mshr_file_cover``, ``tsd_mshr_file``
     - each phase, the request change in ``MPH_WAIT``, the Upgrade after an S fill, all 8
       busy, four targets from four threads, each target kind at allocation and at merge, snarf
       with and without a later store, an errored snarf
   * - writeback buffer
     - ``tsd_wb_buffer_cover``, ``tsd_wb_buffer``
     - all victims busy, each of seven commands committed on a victim in ``VPH_WAIT``, an own
       WriteBack killed, an ordered victim killing another agent's and its own request
   * - pipeline hazards
     - ``tsd_tag_pipe_cover``, ``tsd_l1_cover``
     - rules 1 to 5 firing, rule 5 on the AMO stages, a fill and a pass writing one set, a
       pass that changes a line while a latched-killed snoop to it is in the window, and a
       pass replayed by a snoop killed only for a busy supply entry
   * - atomics
     - ``tsd_core_port_cover``, ``tsd_atomics_cover``
     - every AMO function at 4 and 8 bytes, LR, SC success, failure and through an Upgrade,
       window opened, timed out, closed by SC and by another request, window block after a
       kill, a reservation lost, and the window kill of each of the seven commands of
       another agent (``tsd_snoop_pipe_cover``)
   * - ordering
     - ``tsd_core_port_cover``
     - fence, aq, rl, an aq request behind an rl request of its thread (RCsc), aq while a
       release is pending, a store held by an older same-line
       request, an AMO after a buffered store, a load kept off the acceptance-cycle bypass
       by an older request to its line, and a load that has both an older and a younger
       buffered store of its thread on its word (``tsd_l1_cover``)
   * - bus
     - ``tsd_bus_fabric_cover``, ``tsd_bus_fabric``
     - all IDs busy, an aged winner, a BackInvalidate winner, a beat from every source in one
       cycle, completions in three cycles running
   * - errors
     - ``tsd_mshr_file_cover``, ``tsd_axi_cover``, ``tsd_core_port_cover``, ``tsd_l1_cover``
     - an errored fill with 1 to 4 targets, SLVERR and DECERR reads, a write error, poison read
       and written on AXI, sticky errors, corrected and uncorrectable load hits, a malformed
       request of each kind. The response channel carries one error bit per beat, so the L1
       counts an errored fill by its targets only, and the kind is counted at the AXI port.
   * - reset
     - ``tsd_mshr_file_cover``, ``tsd_axi_cover``, ``tsd_core_port_cover``,
       ``tsd_bus_fabric_cover``
     - reset in every MSHR phase, a reset in the cycle after a beat was offered on the
       response channel, an APB access during reset, a request accepted in the first cycle
       after reset
   * - starvation
     - ``tsd_l1_cover``
     - each bank wait counter, the line-buffer response counter and the maintenance counter
       at 8

Requirement corner cases
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - case
     - test
     - procedure and check
   * - a snoop that hits a line whose copyback is on the bus
     - ``top_copyback_snoop_c2``, ``top_copyback_snoop_c8`` and their L2-build twins
     - Core 0 evicts a dirty line while core 1 reads or writes it at 32 delays (every second
       cycle from 0 to 62). The L2 acknowledges a WriteBack 8 cycles after its commit, so the
       L2 build runs 64 rounds instead, a load and a store at every delay from 0 to 31. Shown by the
       bus: core 1's transaction broadcast between the WriteBack's commit and its memory
       acknowledgment is killed and commits only after the acknowledgment. At eight cores,
       core 0 also writes X and core 1 reads it (core 0 goes to ``LS_COPY_O``, its copy-out
       held by core 0's own hits on the low bank) while core 2 loads or stores X at 32 delays.
       A request broadcast between the supplying commit and its last beat is killed and
       commits later. At least one round of each kind must meet the copyback.
   * - a load merged into another thread's pending write miss
     - ``top_load_merge_c2``
     - Thread 0 stores to a missing line, and thread 1 loads the same line 0 to 23 cycles
       later. A round counts only when the perform record shows the store and then the load
       served from the line buffer of the MSHR whose ReadUnique committed. In such a round the
       ReadUnique is the line's only transaction, memory is read once, and the load returns
       the store's bytes over the fill. The test fails when no round merges.
   * - an SC whose upgrade loses to a snoop invalidation
     - ``top_sc_upgrade_loses_c2``
     - Core 0 runs LR on a line, closes the window with a load elsewhere, and core 1 reads
       the line, so both hold it S. Core 1 then stores to the line and core 0's SC follows 4
       to 19 cycles later over 32 rounds, because the store's drain reaches the bus about ten
       cycles later than the SC's Upgrade. A round counts when core 0 presented an Upgrade
       after the SC was accepted, core 1's invalidation committed after that, core 0's
       Upgrade never committed and the SC answered 1. The SC must leave no perform event and
       a later load must not see its data. At least one round must count; the test also
       reports how many of those Upgrades core 0 killed itself on the bus.
   * - an AMO, an LR and an SC merged into another thread's pending MSHR
     - ``top_atomics_merge_c2``, ``top_atomics_merge_l2_c2``
     - Thread 2 of core 0 holds a reservation on a line that both cores share. Thread 0's LR
       starts an Upgrade, and thread 2's SC, thread 1's ``amoadd.d`` and thread 3's LR of the
       SC's word follow 1 to 12 cycles later over 24 rounds. Every round checks the answers
       (the old words, SC success, and the SC's data for the second LR) and reads the AMO's
       and SC's words back from core 1. A target counts as merged when its perform record
       comes from the line buffer of the MSHR whose Upgrade committed. In a round where all
       three merged, that Upgrade is core 0's only transaction on the line and the targets
       perform after its commit in the order they were sent. Each kind must merge in at least
       one round.
   * - a victim whose copyback is killed and reissued
     - ``top_victim_kill_c2``
     - The eviction rounds of ``top_copyback_snoop_c2``. Shown by the bus: a WriteBack of core
       0 is killed and the same line's WriteBack commits later. Every killed WriteBack must be
       ordered in the end, and the reference model checks that memory holds the latest data.
   * - an AXI error on a fill with four merged targets
     - ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``
     - Four loads of threads 0 to 3 (or 0, 1, 2 and 0) of core 0 miss on one line of the
       SLVERR (DECERR) region, and two loads of core 1 follow one to four cycles later. Each of
       the eight rounds checks: all six loads answered ``RSP_ERROR``, core 0's four loads served
       by at most one transaction, one AXI read per committed read, one read only when core 1
       snarfed, ``ERR_COUNT`` equal to the failing reads with the line's address captured, and
       a later load of each core reading the line again on the bus and at AXI (nothing was
       installed). A round shows four merged targets when core 0 is the requester of the only
       read of its loads, and a snarf when core 1 asked with its own ReadShared, answered
       shared and committed nothing. At least one round must show both.

MSHR merging and loads in transition
------------------------------------

These tests show each merge case through the perform record (an event whose ``src`` is
``PERF_SRC_LBUF`` is an MSHR target), the L1's bus request and answer (``tsd_merge_mon``,
bound to every L1)
and the bus commits. An MSHR is named by its line and by the source tag of its transaction.
Each sweeps the arrival time of the second request and must see its case
in at least one round.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - procedure and check
   * - ``top_merge_full_c2``
     - Four threads load one missing line and one thread loads it again. The MSHR serves
       four targets, the fifth load is no target, and the line is read once.
   * - ``top_merge_stores_c2``
     - A store merges into another thread's ReadUnique, or into a ReadShared before its grant,
       which must turn into a ReadUnique of the same MSHR on the bus. One transaction only.
   * - ``top_merge_store_granted_c2``
     - Core 1 shares the line. A store meets core 0's granted ReadShared: no ReadUnique, the
       same MSHR commits an Upgrade after the S install, and the store performs after it.
   * - ``top_merge_order_c2``
     - Two loads of thread 0 and one of thread 1 on one missing line, then a store and a load
       of thread 0 to the same word. The three loads are targets of one MSHR, thread 0's
       targets perform in its order, its last load returns its own store, and the reference
       model checks per-thread per-line response order.
   * - ``top_merge_snarf_c2``
     - Core 1's loads merge into an MSHR that snarfs core 0's fill. Two or more targets
       complete from the snarfed beats and memory is read once.
   * - ``top_random_merge_c2_s1``, ``top_random_merge_c2_s2``, ``top_random_merge_c8``
     - Random mixes on a few hot lines. The run reports MSHRs by target count, requests turned
       unique and snarfs, and fails if no MSHR served two targets (and, at eight cores, if no
       L1 snarfed). Every run of the top-level bench fails if an MSHR serves more than four
       targets.
   * - ``l1_random_merge_s1``, ``l1_random_merge_s2``
     - The L1 bench on four lines with slow memory and remote traffic. Some operations must
       perform from a line buffer and some ReadShared must turn unique.
   * - ``top_transit_hit_c2``
     - An idle thread's load to a line waiting for its Upgrade from S or from O, or to a line
       whose supply copy is held by bank traffic, answers in exactly 3 cycles. A round counts
       as in transition when the load's S1 cycle lies between the Upgrade request and its
       commit, or between two cycles after the supplying commit and three cycles before its
       first beat.
   * - ``pipe_transit``
     - The pipeline bench holds an Upgrade in its MSHR model, and a load to that line answers
       in 3 cycles while the Upgrade still waits. It then holds a dirty victim's copy-out in
       its writeback model for six cycles and loads the victim line. The load must find the
       line in the writeback buffer at its S1 lookup, answer only after the victim entry is
       freed, and see the entry freed within the copy-out's starvation bound (13 cycles with
       the side read) plus the model's 7 cycles of WriteBack after the release. It must then
       answer within a reference miss of the same run plus 4 cycles, with the victim's data.

The L1 bench accepts a kill for a busy supply entry only where the specification allows it:
the line is O or M in the cache, and the entry is busy from an owner answer of such a line
until that transaction is killed or its last beat is taken (with four cycles of slack for
the bench's view of the beat). A victim's supply and a WriteBack never make the entry busy.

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
       issues LR and a store to X. A round counts when core 0 answered kill to core 1 between
       its MakeUnique commit and its zero perform event; at least one must. No transaction of
       core 1 may commit in that interval.
   * - ``top_amo_after_store_c2``
     - DR-02
     - Thread 0 stores 5 to X, then ``amoadd.d X,1`` without aq or rl on an M line. The AMO
       returns 5 and X ends as 6. Repeat with LR/SC and cbo.zero. Each operation must perform
       after the store, and in at least one round of eight each was accepted while the store
       had not yet performed.
   * - ``top_release_after_miss_c2``
     - DR-03
     - Thread 0's load to X misses; ``amoswap.w.rl L,0`` follows. Core 1 spins on L, then
       stores X=1. Thread 0's load must return the old X, and the release must perform no
       earlier than the load's response. At least one round must take the release while the
       load is outstanding.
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
       window; thread 1 of core 0 stores X. All are held until the SC, which succeeds, and
       every store to X performs after the SC. Core 0 must answer kill to core 1's ReadShared
       in at least one round. Then all 32 threads take one lock four times each (test with a
       load, LR.aq, SC, bump a counter on another line, release with an rl store or
       ``amoswap.rl``). Every request must respond within the specification's bound, which
       holds one window at most, the lock must be taken 128 times and the counter must have
       grown by 128.
   * - ``top_load_store_load_miss_c2``
     - DR-06
     - Load X misses, store X=5, load X: the first returns the old value, the second 5.
   * - ``top_amo_vs_snoop_c2``
     - DR-07
     - Core 0 holds X in M and streams six AMOs to X while core 1 issues ReadUnique to X.
       Every AMO result must be in the value core 1 sees (a later load returns 6). At least one
       round must broadcast core 1's request while an AMO of core 0 is accepted and not yet
       performed.
   * - ``top_store_vs_clean_c2``
     - DR-07, protocol model trace
     - Core 0 streams stores to its M line X while core 1 runs cbo.clean on X. No store is
       lost, memory holds the value of the commit point when the clean responds, and in at
       least one round stores of core 0 perform on both sides of the clean's commit. The
       eight stores are spread over about 40 cycles and the clean is swept over 0 to 14.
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
       on its own M line once four WriteBacks are committed and not acknowledged. The clean
       must commit while writes are held with those four waiting, respond only after writes resume, and find memory
       holding the line at its response; nothing hangs.
   * - ``coh_unit``
     - DR-09, DR-01, DR-04
     - Supply entry busy kill, kill from commit to install, victim given to a unique request.
       A store merges after the grant of a ReadShared and into a snarfing entry. The granted
       ReadShared is not killed and its E install performs the store (M). The snarfed S install
       serves the load ahead of the store, writes ``LS_UPG_S`` and presents an Upgrade with the
       same source tag, and the store and the load behind it are served only after that
       Upgrade commits (M).
   * - ``top_poison_c2``, ``top_poison_c8``
     - DR-10
     - Poisoned words written back and read again answer ``RSP_POISON``. An LR of a poisoned
       word answers ``RSP_POISON`` and sets no reservation, so the SC right behind it must
       answer 1.
   * - ``l1_accept_rate``, ``top_perf_accept_c2``, ``top_perf_accept_c8``
     - DR-11
     - Four threads, hit-dominated mix with 8 misses outstanding: 0.9 accepted per cycle or
       more.
   * - ``top_perf_stream_c8``
     - DR-14
     - Eight cores stream read misses to distinct lines against a 60-cycle memory: the
       response channel is busy 85 percent of cycles or more. Every thread keeps more misses
       outstanding than its L1 has MSHRs, so each response within the response-time bound
       also shows that a freed MSHR goes to the oldest waiting miss.
   * - ``fabric``
     - DR-13, SR-3
     - Arbitration phases, aging, ID exhaustion, BackInvalidate priority and the grant bounds.
   * - ``fabric_mem_queue``
     - DR-14
     - The memory side alone keeps its two-entry queue full of BackInvalidates on lines of
       their own for 4,000 cycles. The phase counts the memory-side grants and those in the
       cycle after another, and requires at least one such pair, no run longer than
       ``MemGrantRun``, at most ``MemGrantRun`` grants in every ``MemGrantSpan`` cycles over the
       window, and at least that rate over the cycles in which the queue was full (within ten
       grants). Seed 5 measures 2,496 grants in 4,000 cycles, 1,144 of them right after
       another.
   * - ``fabric_mem_collide``
     - MQ-1
     - BackInvalidates from a full memory-side queue and L1 requests share four lines, with
       kills, owners and shared answers, for 20,000 cycles. The phase counts the memory-side
       grants made while an L1 request to the same line was beside them in A2, and those among
       them that came right after another memory-side grant, and requires both to happen. The
       window and bound checks of the testbench and the fabric checker judge the outcome. The
       phase then resets the fabric in a cycle in which the memory side's head grant is seen
       and its next request is queued, and checks that a request presented in the first cycle
       after the reset is granted within three cycles and that traffic drains.
   * - ``fabric_fairness``
     - DF-1
     - Agent 3 requests lines of its own while the other seven L1s contend for 12 lines and
       six in ten of their broadcasts are killed. Every held request of agent 3 is granted
       within the held bound, and the run counts the grants to aged requesters while it
       waited, so the case is shown to happen.
   * - ``top_cbo_l2_c2`` (L2 build), ``top_cbo_dma_c2``
     - SR-1
     - cbo.clean, cbo.flush and cbo.inval, issued by the core holding the line and by the
       other, on lines dirty in an L1 and on lines pushed out to the memory side (the L2 in
       the L2 build). After a clean or flush the AXI memory must hold the line's latest value
       in witness order, and the BRESP of the line's write must come before the CBO's
       response. After a flush or inval the testbench writes the line in AXI memory as a DMA
       master would, and the next loads must read memory and return the new data, so no stale
       copy is left in an L1 or the L2.
   * - ``top_lr_spin_c2``
     - SR-2
     - Thread 0 spins LR/SC on X; core 1 stores X. Core 0 must kill core 1's request at least
       once, and core 1 must then commit within ``LRSC_WINDOW`` + 2 (7 + 5 (NumCores - 1)) + 8
       cycles of the first kill: the rest of one window and two retry walks of the fabric,
       because no new window opens before the killed request completes. The spin must go on
       after core 1's commit in at least one round.
   * - ``top_amo_row_c2``
     - SR-4, pipeline model trace
     - Thread 0 runs AMOs on word 0 of a row while thread 1 stores to word 1 of the same row
       back to back. Word 0 ends eight higher and word 1 holds the last store. At least once, a
       store accepted before an AMO performed must perform within eight cycles after it, so a
       store waited in the store buffer while the AMO held the row.
   * - ``top_rcsc_order_c2``
     - SR-5
     - Store buffering across two cores on two lines held S by both: each core writes its
       line with rl (a store or ``amoswap.rl``) and reads the other line with aq (a load, an
       LR or ``amoor``). Both reads returning the old values is forbidden, and every operation
       must answer OKAY. 32 rounds over four variants and four threads.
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
     - Core 0 makes X dirty and core 1 reads it (O and S); core 0 evicts X while core 1 runs
       LR X. Its Upgrade cancels the unordered victim and must install M; core 1 later
       evicts X and core 0's read returns the latest data. The LR is swept over 16 delays
       against the eviction, and at least one round must see core 0 request the WriteBack,
       core 1's Upgrade commit after it and no WriteBack of core 0 commit.
   * - ``l1_clean_refetch``
     - kill rule 1 of a CBO waiting for its completion
     - The L1 holds X in M and a remote CleanInvalid of X commits with the L1 as owner. The
       bench holds the L1's beats, so memory stays stale, and a store to X then misses. The
       remote requester kills every request to X until its completion, so at least one
       ReadUnique of the L1 must be counted as killed, none may take data from memory before
       the supply has reached it, and loads of X must return the stored data. ``l1_random_s8`` also reaches the case and fails
       without the bench's kill.
   * - ``l1_local_order``
     - oldest-first local responses within a thread
     - Two stores of thread 0 wait behind a miss in its high queue slots while younger stores
       refill the low slots and the other threads send load hits and error answers. No younger
       store of the thread may be taken ahead of a ready older one, every wait from ready to
       answer must stay within ``LocalRspBound`` (271 cycles), and at least 20 register loads
       must pass over a ready store while a younger one is ready (519 on seed 1, longest wait
       33 cycles).
   * - ``l1_upgrade_hit``
     - load on a line waiting for its Upgrade
     - Eight lines are held S with a remote sharer. Thread 0 stores to each and thread 2 loads
       another word of the same row 0 to 7 cycles later, while the Upgrades are held. Every
       load must answer within 7 cycles and never merge into the Upgrade MSHR or perform from a
       line buffer, and at least one S1 lookup must meet the load's own dropped pass in S2.
   * - ``l1_aq_sticky``
     - sticky store error
     - A store is dropped on a fill error, and the thread's sticky flag must be set. A store
       with aq and no rl must then answer OKAY, and the next fence must answer ERROR and clear
       the flag.
   * - ``l1_supply_ecc_log``
     - ECC error found by a supply
     - One bit of a word of a dirty line is flipped, and a remote ReadShared takes the line
       from the L1. Exactly one corrected copy error must be logged, with the full word
       address.

Cover-point tests
-----------------

These directed tests reach cover points that the random mixes miss. Each runs in both builds
at two cores, counts the rounds in which its case happened as the bus and the event log show
it, prints the count and fails when it is zero. The reference model checks every answer.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - procedure and case counted
   * - ``top_cover_fill_error_targets_c2``
     - One to four threads of core 0 load one SLVERR or DECERR line, two rounds of each count
       and kind. A round counts when core 0 committed one ReadShared for the line and every
       load answered ``RSP_ERROR``. Every count and kind must occur.
   * - ``top_cover_forward_older_c2``
     - One thread stores to a word of a missing line, loads it and stores to it again 0 to 3
       cycles later. The load must return the first store's data. A round counts when the
       second store was accepted before the load answered.
   * - ``top_cover_window_kills_c2``
     - Core 0 makes a line M and runs LR on it, with its SC 2 to 13 cycles later. Core 1
       sends a load, a store, cbo.zero, cbo.clean, cbo.flush or cbo.inval to the line, 12
       rounds each. A round counts when core 0 answered kill to core 1's command between the
       LR and the SC. Every command must be killed, and in at least one round the SC must
       answer within four cycles of such a kill.
   * - ``top_cover_transient_races_c2``
     - Core 0 puts a line into ``LS_COPY_O`` (its own cbo.clean of an M line), ``LS_COPY_I``
       (cbo.flush), ``LS_UPG_S`` or ``LS_UPG_O`` (a store to an S or O line), or runs cbo.clean
       on an E line. Core 1 sends cbo.clean, cbo.flush, cbo.inval or cbo.zero to the line, and
       core 0's thread 1 a CBO of its own, both after 0 to 15 cycles, while core 0's thread 2
       keeps the line's low bank busy. Every transient state meets each of the four commands of
       core 1 and each of core 0's own CBOs in some combination (18 in all). For each
       combination core 1's command must commit or be killed inside core 0's transient span
       (from the commit to the last beat, or from the Upgrade request to its commit), and core
       0's CBO must be accepted inside it, in at least one round. For core 1's cbo.clean on an
       S or O line, eight more rounds send core 0's store 0 to 7 cycles after core 1's command
       and core 0's CBO 24 cycles later. Over all 24 rounds, core 1's CleanShared must commit
       unkilled after core 0's Upgrade request and before its commit at least once, which is
       the commit of a CleanShared on ``LS_UPG_S`` or ``LS_UPG_O``.
   * - ``top_cover_reset_snarf_c2``
     - Core 1 loads a line and core 0 loads it 1 to 3 cycles later, so core 0 snarfs. The
       block is reset 4 to 11 cycles after core 1's commit. A round counts when core 0 had
       snarfed and no beat of the read had been sent at the reset.
   * - ``top_cover_bypass_same_line_c2``
     - One thread sends an AMO, or a load and a store, to a line and then a load of the
       stored word 0 or 1 cycles later, on a missing or an M line. The load must answer after
       the older request and return its data. A round counts when the load was accepted
       while the older request was still open.

Atomics and cache-block operations
----------------------------------

The reference model follows every LR from its perform event to the SC that uses it. An SC
must fail when its thread has no LR before it, the last LR was to another line, an older SC
of the thread to the line came in between, or another thread wrote the line or another agent
committed an invalidating command on it after the LR performed. An SC must succeed when it
directly follows its LR at the same address, was accepted within half the window after the
LR's response, and no window block can have been in force (no other local thread's write to
the line pending at the LR's perform, and no kill of another agent on the line that no commit
of another agent followed). Every other SC may go either way, because evictions of clean lines
are not visible at the ports. A failed SC answers 1 and leaves no perform event. An SC that
must fail, or whose reservation was cleared before it was accepted, must also fail without a
bus request: while no other request of its core on the line is outstanding, buffered or
accepted, its core must commit or be killed on no ReadShared, ReadUnique, Upgrade or
MakeUnique of the line between the SC's acceptance and its answer. The checker reports how
many failed SCs it held to this.

An AMO is one read and one write at its perform event: the read is checked against the latest
store in witness order and the written word against the AMO function. A clean or flush must
answer only after a CleanShared or CleanInvalid of its core committed, and memory must then
hold the line as it stood at that commit, unless a later write of the line committed. A
clean, flush or inval must not commit while an older store of its thread to the line is still
buffered, and a cbo.zero must not perform before one. After a MakeInvalid the line holds what
memory holds. No request of a thread may be accepted while an
older fence, aq or rl operation of the thread waits for its response, and an aq or rl operation
performs only after the thread's older rl stores.

In ``tsd_atomics_chk`` a thread's reservation is on the line of its last LR or gone
(``a_resv_last_lr``), and a window block clears in the cycle after another agent's commit on its
line (``a_block_commit``) or after the reported end of its replayed request
(``a_block_replay_end``). The unit tests ``amo_lr_replace`` and ``amo_block_end`` count the LRs
that set no reservation while an older one stood (9) and the blocks cleared by an MSHR target
that ended without a write (3).

The merges of atomics carry assertions in every simulation. In ``tsd_mshr_file_chk`` an atomic
joins only a ReadShared, ReadUnique or Upgrade entry (``a_atomic_merge_read``), turns a waiting
ReadShared into a ReadUnique (``a_atomic_merge_turns``), runs only on a line buffer that installs
writable (``a_atomic_writable``), and runs one at a time (``a_one_atomic_target``,
``a_result_expected``). An entry that stops for an Upgrade must hold a store or atomic target
(``a_rearm_upgrade``), and an S install none (``a_no_write_in_s``). In ``tsd_atomics_chk`` an
atomic target answers from A2 two cycles after it enters A1 (``a_mshr_answers``). A window
opens only for the thread's last accepted request other than an SC or a fence, which must be
the answering LR (``a_window_youngest``). The checker finds this from the requests accepted at the
core port and their tags, not from the flag that the design keeps. On one-line faults in
``top_random_atomics_contend_c8``, ``a_atomic_writable`` fires when a chained atomic is handed
to the atomics unit, and ``a_atomic_merge_turns`` when only a store turns a waiting ReadShared
unique. The other assertions have not been shown to fire on a fault.

The thread BFMs add to the random mix AMOs of all nine functions at 4 and 8 bytes with random
aq and rl, LR and SC in random pairs, LR followed at once by its SC, each CBO, rl stores and aq
loads. AMOs and LRs also go to failing lines, where they must answer ``RSP_ERROR``. With
``+lock_pct``, a share of the mix runs lock loops on lines of their own, and the final check
compares each lock's counter with the number of acquisitions.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - mix
   * - ``top_random_atomics_c2``, ``top_random_atomics_c8``
     - random mix with atomics and lock loops, random AXI latency and backpressure
   * - ``top_random_amo_lrsc_c2``, ``top_random_amo_lrsc_c8``
     - the same mix without CBOs (``+cbo=0``, their share goes to AMOs)
   * - ``top_random_atomics_errors_c2``
     - the same with 5 percent of requests on failing lines
   * - ``top_random_atomics_errors_c2_seed107``
     - the same on seed 107, where two LRs of one thread on different lines are both MSHR
       targets. The second reaches A1 in the cycle the first one's window kills a snoop. It
       must set its reservation without a window, and no block may stay on the old line
       under a new window (atomics checker).
   * - ``top_random_atomics_errors_c2_seed109``, ``top_random_atomics_errors_c2_seed111``
     - the same on seeds 109 and 111, which end with a store after another core's cbo.clean of
       a line held E. The holder answers shared, keeps E and may then write the line.
   * - ``top_random_atomics_c8_seed114``, ``top_random_atomics_contend_c8_seed112``,
       ``top_random_atomics_contend_c8_seed114``, ``top_random_atomics_contend_c8_seed115``
     - the eight-core atomics mix and its contended form on seeds 112 to 115, where a CBO on a
       line that every L1 contends for replays without a wait under other L1s' snoops. The
       bound monitor fails it past 56 installs if the replay ends its claim.
   * - ``top_random_atomics_c2_seed102``
     - the atomics mix on seed 102, where another core's CleanShared commits on a line held E
       and the holder then stores to it
   * - ``top_random_c8_s2_seed101``, ``top_random_c8_s2_seed103``
     - the interleaved eight-core mix on seeds 101 and 103, where a read-slot reservation
       must end when its MSHR completes from another L1's read (specification, "Memory side")
   * - ``top_reset_mid_atomics_c2``
     - three resets under the mix with lock loops; lock words are cleared in memory at each
       reset and the counters are not checked after one
   * - ``top_random_atomics_contend_c8``
     - 80 percent of requests on four shared lines, with lock loops. The longest response
       takes 2,258 cycles against the bound of 3,426 for the run's AXI latency of 84
       (``make test-one TEST=top_random_atomics_contend_c8``).
   * - ``top_amo_functions_c2``
     - each of the nine AMO functions on a doubleword and on each word half, with three
       operand pairs that differ in sign and unsigned order, on a line held M by the issuing
       core and on one held by the other core, plain, with rl and with aq. Every AMO must
       answer the old word and leave a perform event, and the model checks each result.
   * - ``top_lrsc_timeout_c2``
     - ``LRSC_WINDOW`` set to 16, 64 and 128 cycles; core 0 runs LR, core 1 stores to the line
       and core 0's SC comes after the window. Core 1 must commit no earlier than the window
       length after the LR's response (less 2 cycles) and no later than that plus two retry
       walks and 8 cycles, a window of 64 or more must have killed it first, and the SC must
       fail.
   * - ``top_lr_passed_c2``
     - in four rounds, core 0 thread 0 runs an LR that misses and a load to the next line, which
       is accepted while the LR waits for its fill. Core 1 then stores to the LR's line, and
       the SC comes last. At least four LRs must be counted as answered from an MSHR after a
       younger request of their thread with their reservation set and no window, none of them
       may open one, core 1's store must not be killed after the LR's answer in any round,
       and every SC must fail.
   * - ``top_cbo_c2``
     - cbo.clean keeps the line (no new read) and memory holds the store; cbo.flush writes
       back and the next load reads memory; cbo.inval drops a dirty copy and the next load
       returns memory's older value; cbo.zero issues MakeUnique, reads nothing and every
       core then reads zero. Each clean and flush must answer after the BRESP of its line.
   * - ``top_own_cbo_resv_c2``, ``top_own_cbo_resv_l2_c2``
     - one thread runs LR, a CBO and an SC on one line, on a clean or a dirty line, in twelve
       rounds over both cores and all threads. The CBO must commit after the LR's answer and
       answer before the SC. After cbo.flush or cbo.inval the SC must answer 1, leave no
       perform event and go to the bus no more, and the other core must not read its data.
       After cbo.clean the SC must succeed and the other core must read its data. All eight
       failures and all four successes are required.
   * - ``top_clean_stays_clean_c2``, ``top_clean_stays_clean_l2_c2``
     - a core cleans its own line held M, held O with a sharer left, and held O after the
       sharer dropped its copy. The CleanShared must commit with owner set and shared set only
       in the second case, and the line must reach AXI exactly once. Six rounds then evict the
       line with no store: no WriteBack of the core may commit and no further AXI write may
       reach the line. Six rounds store first: the store to the E line must not go to the bus
       (the S line must upgrade), and the eviction must commit a WriteBack (and one AXI write
       in the bus-only build). Every round must then refetch the line over the bus.
   * - ``top_release_after_error_c2``, ``top_release_after_error_l2_c2``
     - a store to a DECERR line is dropped, and an rl store of the same thread to another line
       follows. The rl store must answer ``RSP_ERROR``, leave a perform event, and the other
       core must load its data. The next fence must answer ``RSP_OKAY``. All eight rounds must
       write.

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
     - ``top_perf_accept_c2``, ``top_perf_accept_c8``, ``top_perf_accept_l2_c2``,
       ``top_perf_accept_l2_c8`` (seed 1), ``top_perf_accept_l2_c8_s2`` (seed 2)
     - 0.9 per cycle or more on every L1
   * - response channel busy
     - ``top_perf_stream_c8``
     - 85 percent or more
   * - response channel busy, L2 build, cold L2
     - ``top_perf_stream_l2_c8``
     - 85 percent or more. Each thread's stream starts 1024 / threads lines after the
       previous thread's, so the streams fall in different L2 sets
   * - response channel busy, L2 build, every miss evicting a line an L1 may hold
     - ``top_perf_stream_binv_l2_c8``
     - 85 percent or more, after 17,408 lines (every L2 set full and more) have been streamed
       in. The test also shows the case: at least 0.9 BackInvalidate commits per AXI read in
       the measured window. The L2 monitors print the memory-side grants of the window, those
       right after another, and per bank the MSHRs busy, their mean life and the kills by cause
   * - L2 hit latency (L2 build)
     - ``top_hit_latency_l2_c2``
     - 20 cycles or fewer from request to response, unloaded, for a line pushed out of its L1
       and still in the L2 (no AXI read of the line during the load). Measured 15 cycles for
       every thread (``make test-one TEST=top_hit_latency_l2_c2``)
   * - response-time bound
     - every top-level test, ``top_contend_c8`` with 32 threads on four lines
     - every response within the bound of the specification, computed by
       ``tsd_bus_fabric_bound_pkg::response_bound`` from the number of L1s, the slowest AXI
       answer of the run, the window length and the build
   * - memory-side kills and their reservations
     - ``top_mem_wait_c8``, ``top_mem_wait_l2_c8``, ``top_mem_wait_write_c8``,
       ``top_mem_wait_shared_c8``, ``top_mem_wait_shared_l2_c8``, ``top_mem_wait_store_c8``,
       ``top_mem_wait_store_l2_c8``, ``mem_port_s1``, ``mem_port_s7``, ``slot_rsv``
     - Every thread streams read misses against a 300-cycle memory, so the read slots or the
       L2 MSHRs run out. The test prints the kills for want of a slot, the kills that keep a
       slot for a held reservation, the reservations made, taken and ended because their
       request was served without a slot, and the longest wait of each. It requires at least
       one kill, hold and take, and the monitor fails a reservation that takes longer than
       ``R`` plus the ``N`` kill rounds of its request and the commit. The write test stores
       to 8 private lines in every thread and then cleans all 256 at once while write
       responses take 300 cycles, and requires the same of the write slots. The memory port's
       unit test retries every killed read in its ``slot_reservation`` phase and requires the
       same, with ``R`` for its own retry gap. The shared variants stream the same lines from
       the same thread of every core, so that reserved reads snarf and end without a commit.
       They print the reservations ended for that at a later broadcast of their L1 and the
       kills of another request of an L1 while it held a reservation, and require at least one
       of each. The monitor fails such an end that comes more than two kill rounds and the
       commit after the first kill it held off. The unit test's ``slot_reservation_left``
       phase drops a fifth of the killed reads instead of retrying them, starts no new request
       of an agent while one of its reads waits for its retry, and requires a reservation
       ended this way. Every memory-wait test prints the reservations handed on to an older
       killed request and the most reservations of the own L1 that passed one waiting request,
       and the monitor fails a count above 11. It also fails a reservation taken by a request
       while an older killed request of the same L1 is recorded. A request stays recorded
       until it commits unkilled or its entry is broadcast on other business, also while it
       holds a slot taken without the reservation. ``top_mem_wait_c8`` and
       ``top_mem_wait_l2_c8`` require at least one reservation handed on, and at least one held
       request killed with a slot or MSHR free because older held reservations of other L1s
       still needed every free one. The store variants
       stream stores in place of the shared loads, so that the L1s kill each other's
       ReadUniques at their commits on the shared lines. They print the requests killed again
       for want of a slot after they took one while recorded, and those of them that still had
       a later kill of their L1 waiting behind them, and require at least one of the latter.
       ``slot_rsv`` drives the reservations alone: a reserved request comes back in the last
       cycle before its reservation would expire while an older killed request of its L1 is
       recorded. It counts that return, requires the reservation to stay with it, the recorded
       request not to be held back for it, and the reservation to pass to the recorded request
       at its commit.
   * - waits for a transaction ID
     - ``fabric`` (``exhaust`` phase), ``top_id_wait_c8``, ``top_id_full_c8``, every top-level
       test
     - The fabric test holds every beat until all 64 IDs are busy and requires a request to
       wait with the pool empty. Every top-level test fails a stretch without a free ID longer
       than ``H + 1`` cycles and a request whose wait holds more than ``F`` such cycles, and
       prints both figures and the most IDs in use in ``top_mem_wait_c8``,
       ``top_mem_wait_l2_c8`` and ``top_id_wait_c8``. ``top_id_wait_c8`` stores 48 lines of one
       set in every thread against a 300-cycle memory and requires more IDs in use at once
       than the 32 read slots. It fences every thread before its report, because a store is
       answered from the store buffer before its miss reaches the bus, and the report lists
       every reservation still held.

       ``top_id_full_c8`` tries to take all 64 IDs. The memory model holds the write
       responses of 32 cleans, so every write slot stays busy, and then the data of 32 store
       misses, so every read slot does. The misses evict dirty lines, whose WriteBacks are
       killed for want of a write slot and wait in all 32 victim entries. The test then
       returns the write responses one a cycle, with more cleans queued in threads 0 and 1,
       and returns the reads 400 cycles later. It prints the most IDs busy at once, the cycle
       of that peak and the IDs in use 16, 32 and 48 cycles before it, which show the rise of
       one ID every two cycles while lines wait for the response channel, and the cycles and
       stretches with no free ID. It requires all 64 busy in at least one cycle. It reached
       58 on seeds 1 to 4, after 42 and 50 in use 32 and 16 cycles before the peak, and is a
       known failure (see :doc:`known_issues`, "Cover points not hit").
   * - L1 waits of the bound
     - ``top_bound_install_c8``, ``top_bound_retry_c8``, ``top_bound_mshr_c8`` and their
       ``_l2_c8`` forms, ``top_bound_chain_c2``, ``top_bound_chain_c8`` and their ``_l2``
       forms, every top-level test
     - each wait happens and stays within its own bound: install waits, re-waits, claims and
       passes held off a claimed line, own kills and retries behind other grants (at most 11
       grants ahead of a waiting entry), MSHR waits (at most 24 MSHRs taken ahead of a
       waiter). Each count named must be non-zero. The waiters passed over are printed but not
       required, since no test holds a waiter back on purpose. Every top-level test fails a
       request that waits for more than 56 installs or joins the MSHR waiter order twice,
       counted over the request's whole life. The chain tests stream read misses in two
       threads of every core while the other two load and store one hot line at a time, and
       require refusals of an MSHR after an install wait and install waits after a refusal.
       The claims kept and the kept holders woken by an allocation are printed but not
       required, because they are rare
   * - kill rounds on a hot line
     - ``top_hot_line_c8``, ``top_hot_line_l2_c8``
     - Every thread of eight cores runs 40 stores and AMOs on one line, while the last thread
       of every odd core loads it. A monitor on the fabric follows each request from its first
       kill by another L1 (or by the fabric's line order) to its own commit, and counts as a
       round the transaction that held the line at that kill and every later commit of another
       L1 on the line. A ReadShared that answers shared to another L1's ReadShared of its line
       has snarfed it and is no longer followed. The test prints how many requests lost each
       number of rounds, the worst request with the L1s that passed it and the kills made by the
       line order. It requires a followed request that committed and a round lost after a first
       kill, and fails a request that lost more than the bound's ``2 (N - 1)`` rounds

L2 bank
-------

``dv/unit/l2/tb_l2_bank.sv`` tests one ``tsd_l2_bank`` (bank 1) alone, written from the
specification's L2 section and the interface's L2 bank table. The bench plays the fabric (one
broadcast a cycle, no two transactions to one line in the window, IDs reused two cycles after
they free, beats from T+6), four L1s that keep their own holder, owner and dirty-data state and
answer shared, owner and kill, and an AXI memory with random latency, backpressure and
per-line read and write errors and RUSER poison. Expected data comes from the bench's own record
of the latest value of every line. A probe transaction, which its own L1 kills, shows the bank's
kill bit without side effects.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - procedure and check
   * - ``l2_bank_directed``
     - The sweep output stays high for 256 cycles after reset and the bank's lines are killed
       meanwhile, other banks' lines never; after the sweep, from random initial state, every
       read misses. An unloaded hit presents beat 0 at T+5. Nine misses with AXI reads held:
       eight AXI reads, the ninth killed, and a read of a line being filled killed. Sixteen
       L1-held lines fill a set and each further miss requests a BackInvalidate within 40
       cycles, overlapping its AXI read. WriteBack with its completion, a clean of an L2-dirty
       line killed and written to memory first, CBOs with an owner completing only after BRESP
       with memory updated, MakeInvalid reading memory again, MakeUnique and Upgrade. Fill
       errors on both beats and not installed; RUSER poison kept; a write error flagged in the
       completion. The bank logs no AXI error itself, because the AXI port logs them. A
       CleanShared with an owner, after which the owner drops the line without a WriteBack (a
       cancelled victim): the next read must hit and return the supplied data.
   * - ``l2_bank_random_s1``, ``l2_bank_random_s2``
     - Four L1s issue 300 random transactions each on three crowded sets and a few lines of
       other banks, with 20 percent of BackInvalidates and 5 percent of reads killed by an L1.
       Every hit and fill beat is checked, the bank must never read a line from memory that an
       L1 held before the read's commit (inclusion), and never send beats for a read with an
       owner.
   * - ``l2_bank_reset``
     - Random traffic reset three times; after each sweep every read misses.
   * - ``l2_bank_walk_s1``, ``l2_bank_walk_s2``
     - Maintenance walks, each expected outcome taken from the bench's record and the
       specification's walk table. One set holds a clean line an L1 holds, a clean line its L1
       dropped silently, an L2-dirty line and a line an L1 owns dirty. ``CLEAN`` sends no
       BackInvalidate and writes exactly the L2-dirty line, after which the clean lines hit.
       ``FLUSH`` sends one BackInvalidate per line, writes the L2-dirty line and the owner's
       data once each and no clean line, leaves every line of the bank's memory equal to the
       record, and each line then misses. ``INVALIDATE`` sends one BackInvalidate per line and
       makes no AXI write, and each line then reads the old memory. A flush of an empty bank
       sends nothing. Each walk must give one done pulse, no sooner than 4,096 cycles, with no
       AXI write open. Misses with their AXI reads held for 400 cycles: the walk must retry
       on the ways they hold, then remove each filled line with one BackInvalidate. Reads of
       lines a flush holds while their BackInvalidates are not granted must be killed, and
       must read memory afterwards. A cbo.clean and a ``CLEAN`` walk of an L2-dirty line with
       one injected flipped bit must log the corrected word once over that read and two later
       hits, and memory must receive the corrected line. Flush and clean walks run under
       random traffic. Two resets in mid-walk, after which no done pulse may come and a clean
       walk runs to its end.

Every test ends by writing back every dirty L1 line and cleaning every line out of the bank,
after which AXI memory must equal the bench's record. A clean or flush from the L1 that holds
the line dirty carries owner in its commit, as the interface's commit structure says.

The walk checker (``rtl/checkers/tsd_l2_walk_chk.sv``, bound into every bank) asserts that the
walk issues only into free tag-read slots and never during the sweep, that positions are
decided in order and each once, that a position is decided in every 8,192 cycles with a free
tag-read slot, and that the done pulse comes once, after all 4,096 positions, with no MSHR of
the walk busy and no AXI write of one open. Each was seen to fire on a one-line fault applied
to a copy of the RTL and run with ``l2_bank_walk_s1``:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - fault
     - what fired
   * - the done pulse no longer waits for the walk's MSHRs
     - ``a_walk_done_writes``, and the bench's write count and memory check
   * - a retry no longer sends the walk back to its position
     - ``a_walk_monotonic``
   * - the walk issues also in slots a broadcast uses
     - ``a_walk_slot``
   * - the pass at set 200, way 7 always retries
     - ``a_walk_progress`` at cycle 13,214, where the bench's own time-out for the done pulse
       came at 61,812

The first fault is caught only because the tests put an L2-dirty line in the last set, whose MSHR
is still busy when the last position is decided.

Registers
---------

The register tests take every offset, field, reset value and access type from
``sw/tsd_regs.h``. A small C file, ``dv/tb/tsd_regs_dpi.c``, includes the header, builds the
list of registers of the build from the header's ``TSD_REGS_TABLE`` and ``TSD_LOG_TABLE`` and
its ``tsd_log_present``, and hands rows and named constants to the testbench through DPI-C
(``dv/tb/tsd_regs_dpi_pkg.sv``). A constant the C table lacks stops the run, and a macro the
header drops stops the build, so header and test cannot drift apart.

``top_register_map_c2`` and ``top_register_map_c8``, and their L2-build twins, check:

* the reset value of every register of the build, with ``HWCFG`` from the build;
* a slave error and zero read data at every other byte offset of the 4 KiB window, for reads,
  and for writes at every unlisted word offset and every unaligned offset of a register, with
  every register still at its reset value afterwards;
* each register's access types, by writing four patterns with six strobe patterns and reading
  back the value the RW, W1C, WC and W1S masks give, reserved bits reading zero, and
  ``PRDATA`` zero on every write. The walk never writes a W1S bit or ``INJ_CTRL.ARM`` as one;
* the slave errors of ``INJ_CTRL`` (arming a target the build lacks, arming twice) and of
  ``MAINT_CTRL`` (``OP`` 3, a target the build lacks, the L2 scope in the bus-only build, and
  writes while ``BUSY``), with an idle invalidate of L1 0 ending in ``DONE``, the
  ``MAINT_DONE`` class and the interrupt, cleared by one write.

``top_registers_c2`` and ``top_registers_c8`` check the error capture of fill errors, a dropped
store and write errors through the summary registers. The DECERR on a write comes from a line
of the DECERR region that cbo.zero takes without a read and an eviction writes back.

ECC and error logs
------------------

Errors are injected only through ``INJ_CTRL``, never by reaching into a RAM model.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - procedure and check
   * - ``top_ecc_c2``, ``top_ecc_c8``, ``top_ecc_l2_c2``, ``top_ecc_l2_c8``
     - Single-bit flips at data and check-bit positions, armed for an L1 and caught by the
       fill: ``INJ_STATUS`` names the target and set, the next load is corrected in line and
       logged (kind, origin ``PIPE``, non-zero syndrome, word address, counts, summary and
       first-error capture), later loads find no error because the corrected row was written
       back, and the line leaves the cache with memory equal to the model and no WUSER
       poison. Double-bit flips: the load answers ``RSP_POISON`` and is logged, the write-back
       carries WUSER, a reload from memory answers ``RSP_POISON`` through RUSER, and a store
       of the whole word clears it. In the L2 build the same for each L2 bank: a flip in a
       fill corrected on an L2 hit (origin ``PIPE``), a flip in a WriteBack corrected when the
       line is evicted to memory (origin ``COPY``), and a double-bit flip reaching the core
       as poison and AXI as WUSER. The interrupt of each class is checked raised with its
       enable and cleared by the status write.
   * - ``top_err_saturate_c2``, ``top_err_saturate_c8`` and their L2-build twins
     - 65,596 loads of a word stored poisoned: ``LOG_COUNT.UNCORR`` stops at 0xFFFF,
       ``OVERFLOW`` is set, the capture keeps the first error (syndrome 0xFF) and
       ``ERR_COUNT`` counts on. ``OVERFLOW`` clears alone, each count clears by a write with a
       strobe in its half, and a cleared capture takes the next error. ``ERR_COUNT`` cannot
       be brought to 2^32 errors in simulation, so its saturation is not tested.
   * - ``top_cbo_poison_c2``, ``top_cbo_poison_l2_c2``
     - A CBO never answers ``RSP_POISON``, because it has no enabled bytes. Each of 12 rounds
       loads a poisoned line and then sends a cbo.clean, cbo.flush or cbo.inval of a line that
       no cache holds, which reads nothing into its MSHR's line buffer. A round counts when the
       CBO's commit names the MSHR of the poisoned fill, and each CBO kind must count once.
       Four more rounds clean or flush a dirty line with a poisoned word, whose copy-out reads
       the poison into the line buffer. A round counts when data moved with the CBO's
       transaction. Every CBO must answer ``RSP_OKAY``, and in the bus-only build the word
       must reach memory with WUSER set.

Maintenance
-----------

``top_maint_c2`` and ``top_maint_c8`` (and the L2-build twins) start every operation of the
build under random traffic: clean and flush of one L1, of one line, of everything, and in the
L2 build of the L2, then invalidate at each scope under load-only traffic, with the model
told before each start that every word not yet in memory may be lost. Each operation must end
within 50,000 cycles with ``DONE``, the ``MAINT_DONE`` class and the interrupt. With the
traffic stopped, a clean and then a flush of everything (every L1 in turn in the bus-only
build, ``SCOPE`` ALL in the L2 build) must leave every word of AXI memory equal to the
model's, and after the flush each load of a sample of lines must read memory.
``top_maint_traffic_c2`` and ``top_maint_traffic_c8`` (and the L2-build twins) run the same
sequence and also check memory after the clean and the flush of everything under traffic.
From the start of the operation the bench records every value the model gives each word, and
at ``DONE`` every byte of AXI memory must hold its value at the start or a later one. A line
whose dirty data may have moved to another L1 during the operation (a committed ReadUnique
with an owner, or any committed Upgrade) is left out and counted, because the walks can miss
it (specification, maintenance section). A line
clean or flush under traffic must have committed CleanShared or CleanInvalid from its target
L1 after the start, and memory must hold the line as it stood at that commit unless a later
write-back superseded it, as for a thread's CBO.

``top_maint_reset_c2`` and ``top_maint_reset_c8`` (and the L2-build twins) reset the block
three times during a flush, read ``MAINT_STATUS`` from the first cycle after the release (zero,
no interrupt) and run a clean to its end.

``top_maint_ops_c2`` and ``top_maint_ops_c8`` (and the L2-build twins) run clean, flush and
invalidate at every scope of the build without traffic, the L1 and line scopes first. Before
each operation two lines are made dirty in the target L1, two in another L1 and, in the L2
build, two in the L2 alone. A line operation is sent through the other L1. Afterwards each
line's memory is compared with the model or with its value before the stores, and the
holder's next load must stay in its L1 (no bus transaction), hit the L2 (a bus transaction
and no AXI read) or read memory, as the operation and scope require. After an invalidate
that reached the line, the load must return the value memory held before the discarded
stores.

``l1_walk_rate`` runs whole-L1 walks on an idle L1 bench: a clean of the empty cache, then a
clean and an invalidate of 128 clean lines that fill every way of 32 sets. Each walk must
issue its 512 positions without a gap and end within 516 cycles of the start, and every line
must miss again after the invalidate. A walk that issues two positions every three cycles
(771 cycles) fails it.

``l1_walk_dropped_intent`` fills ways 0 to 2 of set 5 with clean lines, opens an LR/SC window on
the way-0 line and runs a whole-L1 ``FLUSH`` and then an ``INVALIDATE`` while the window is
open, so the pass of way 0 replays and drops its intended write until the window closes. The
bench counts the walk passes that reach S2 behind a dropped intent and the walk's rewinds. The
test fails unless some walk pass decided behind a dropped intent (35 in each walk, none
replayed), each walk ends within ``LRSC_WINDOW + 516`` cycles of its start (620 with the window
at 128), and every line of the three ways is invalid afterwards and misses again.

``top_maint_stream_c2`` and ``top_maint_stream_c8`` dirty 64 lines in L1 0 (two ways of the
first 32 sets), start a read-miss stream on every thread of every core, and clean L1 0 while
it runs. The streams start at set 64, so the walk reaches the dirty lines before a stream
evicts them. A monitor bound to each L1 (``tsd_walk_mon``) times every stay of the walker in
the MSHR waiter order and counts the MSHRs that other passes take meanwhile. The test fails
unless the walk waited in the order at least once, some other pass took an MSHR during a
stay, no stay saw more than 24 such MSHRs, no stay lasted longer than the specification's
bound ``P`` for the run's AXI latency, and memory equals the model after the stream stops.

.. list-table:: Walk under a miss stream (seed of the test list)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - test
     - walk cycles
     - MSHR waits
     - longest wait
     - most MSHRs taken by others in one wait
   * - ``top_maint_stream_c2``
     - 8,633
     - 43
     - 164
     - 14
   * - ``top_maint_stream_c8``
     - 16,292
     - 47
     - 322
     - 13

Under the stream a pass of the walk waited for an MSHR in every cycle of the walk. The walk
took about 17 and 32 cycles a position, more than the 9 cycles a pass, because positions
replay for an MSHR and for fills to their set. If a walk pass takes an MSHR only while no pass
waits for one, ``top_maint_stream_c2`` fails, because the walk then takes no MSHR at all.

The walker checker (``rtl/checkers/tsd_l1_maint_chk.sv``) also asserts that a walk pass hands
on only the line of its own way (``a_walk_own_way``), and that with no core pass offered at
S0 the walk finishes a position or sees one of its CBOs end within 8,192 cycles
(``a_walk_progress``). Both were seen to fire in ``top_maint_l2_c8`` on faults applied to a
copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - fault
     - what fired
   * - walk passes are published as pending row writes and hit any way of their set that
       holds their tag (both faults together)
     - ``a_walk_progress`` in L1 2 at cycle 20,219. The test's own time-out came at 59,127,
       in the clean of everything under traffic.
   * - walk passes hit any way of their set that holds their tag
     - ``a_walk_own_way`` 22 times, first in L1 4 at cycle 9,161. The test itself passes.
   * - walk passes are published as pending row writes
     - nothing, and the test passes

With both faults the walk replayed on a line that its own CleanShared was copying out. The
walk passes to that row, at its own position and at an invalid way whose old tag named the
same line, held off the copy-out's row read in every cycle. With only the first fault, one
position in three reads the row, and the copy-out finds a free cycle.

Reset
-----

``top_reset_mid_c2``, ``top_reset_mid_c8``, ``l1_reset_s1``, ``l1_reset_s2`` and
``pipe_reset_s1`` reset the block under traffic with requests in every phase, check that no
port accepts a transfer during reset, and issue an access in the first cycle after reset. In
``make test`` the design starts from random state, as in the Verilator runs of
``make coverage``.

``top_reset_sweep_c2`` and ``top_reset_sweep_c8``, and their L2-build twins, reset the block
three times under random traffic and offer a load on every thread from the cycle after the
reset is asserted. The readies must rise exactly in cycle 1 after the two-stage synchronizer
(bus-only build) or in cycle 256 at the end of the L2 sweep, each core must take its first
load in that cycle, and an APB read offered from the release must end no earlier. Because every
line is I after a reset, the perform record must show each thread's first load served from an
MSHR line buffer.

``top_reset_binv_l2_c8`` resets the L2 build while BackInvalidates wait in the memory-side
queue of ``tsd_l2``. In each of three rounds all 32 threads load and store 768 new lines in
eight L2 sets (two in every bank), so that the sets fill with lines the L1s hold and each
further miss evicts one by a BackInvalidate. The L2 load monitor counts the BackInvalidates
shown on the ``mem_bus_req_o`` and ``mem_bus_next_o`` ports of ``tsd_l2`` whose grant is not
yet seen. From a random delay of 200 to 600 cycles on, the test asserts the reset at the first
falling edge at which both entries hold one, or after 1,500 more cycles at one with a single
entry. It fails if no BackInvalidate is queued within 20,000 cycles. It then checks as
``top_reset_mid`` does (an access offered on every thread from the release, an APB read of
``ID``), and after the rounds crowds the sets again and requires new BackInvalidates to be
broadcast. The run prints, for each reset, the BackInvalidates queued and those broadcast in
the 100 cycles before it.

The top-level bench checks the ports in every cycle of every reset from the first clock edge
on, in the simulator and under Verilator: no thread ready, core response, AXI valid, R or B
ready, or APB ready may be high. The tests wait for the edges of the reset and never for its
level, because a level wait on the reset made Verilator miss the synchronizer's asynchronous
clear in that step.

Requirement audit of the register, ECC, maintenance and reset tests
-------------------------------------------------------------------

Each top-level test below runs in both builds at two and eight cores unless the table names
fewer. The last column says what the test checks against the specification and how it shows
that the case took place, not only that the data came out right.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - requirement
     - tests
     - what is checked, and how the case is shown
   * - single-bit error in an L1 array
     - ``top_ecc_*``
     - ``INJ_STATUS`` names the target and set, so the flip is shown. The next load is
       corrected (model), logged with kind, origin ``PIPE``, word address and counts, and two
       more loads log nothing, which shows the row written back. The line leaves the cache
       equal to the model and without WUSER poison.
   * - single-bit error in an L2 array
     - ``top_ecc_l2_c2``, ``top_ecc_l2_c8``
     - As for an L1 on an L2 hit (origin ``PIPE``), and on a flipped WriteBack corrected when
       the L2 evicts it (origin ``COPY``), with memory equal to the model and no WUSER poison.
   * - double-bit error, WUSER and RUSER poison
     - ``top_ecc_*``, ``top_poison_*``
     - The load answers ``RSP_POISON`` (model) and is logged, the write-back carries WUSER, a
       reload from memory answers poison through RUSER, and a store of the whole word clears
       it. ``top_poison_*`` reads words that memory returns with RUSER set. It does not read
       the logs.
   * - counter saturation and overflow
     - ``top_err_saturate_*``
     - ``LOG_COUNT.UNCORR`` of L1 0 stops at 0xFFFF with ``OVERFLOW`` set and the first
       capture kept, and each field clears alone. ``CORR`` saturation, an L2 bank's log
       and ``ERR_COUNT`` saturation are not tested (see the known issues).
   * - interrupt asserted and cleared
     - ``top_ecc_*``, ``top_registers_*``, ``top_register_map_*``, ``top_maint_*``
     - ``irq_o`` is read at the port while a class is pending with its enable set and after
       the status write clears it, for ``ECC_CORR``, ``ECC_UNCORR``, the four AXI classes,
       ``STORE_DROP`` and ``MAINT_DONE``. For the two ECC classes, checked also pending with
       the enable clear, ``irq_o`` must change exactly one cycle after the edge that takes the
       enable or clear write. The other classes are sampled two cycles after each change.
   * - maintenance under random traffic
     - ``top_maint_*``, ``top_maint_traffic_*``
     - Clean and flush at every scope of the build under traffic, then invalidate under
       loads, each ending with ``DONE``, the class and the interrupt. After a clean and a
       flush of everything without traffic, every word of AXI memory equals the model and
       each sampled line is read from memory again. ``top_maint_traffic_*`` also check that
       at ``DONE`` of a clean or flush of everything under traffic no byte of memory is
       older than at the start, and that a line clean or flush left memory as the line stood at
       its commit. The one-L1 operations under traffic are checked only for their end.
   * - effect of each maintenance operation
     - ``top_maint_ops_*``
     - Clean, flush and invalidate at every scope, each on lines dirty in the target L1, in
       another L1 and (L2 build) in the L2 alone. Memory is compared per line, and the
       holder's next load shows on the bus and at AXI whether the line stayed in its L1,
       stayed in the L2 or was dropped. After an invalidate it must read the value memory
       held before the discarded stores.
   * - reset in mid-operation
     - ``top_reset_mid_*``, ``top_reset_sweep_*``, ``top_maint_reset_*``
     - Three resets under traffic or during a flush. The bench checks every cycle of reset
       that no core is ready or answers, the AXI master drives no valid and is not ready,
       and the APB is not ready. ``MAINT_STATUS``, ``ERR_STATUS`` and ``irq_o`` are zero
       after a reset during a flush, and a clean then runs to its end.
   * - access in the first cycle after reset
     - ``top_reset_sweep_*``, ``top_reset_mid_*``
     - Loads are offered on every thread through the reset. The readies must rise in the
       cycle the specification gives (cycle 1, or 256 after the L2 sweep) and each core must
       take its first load in that cycle, served from an MSHR line buffer because every line
       is I. An APB read of ``ID`` offered from the release ends no earlier, and reads
       ``ID``.
   * - register reset values, access types and ``PSLVERR``
     - ``top_register_map_*``, ``top_registers_*``
     - Offsets, fields, reset values and access masks come from ``sw/tsd_regs.h`` through
       DPI-C. Every other byte offset of the window answers ``PSLVERR`` with zero data, each
       register is written with four patterns and six strobe patterns, and every
       ``PSLVERR`` case of ``INJ_CTRL`` and ``MAINT_CTRL`` is tried, with writes of
       ``MAINT_CTRL`` and both ``MAINT_ADDR`` registers while ``BUSY``.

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
     - a pass whose S1 read falls in the cycle a snoop state write is decided no longer
       replays, so it writes in the cycle that write lands
     - ``pipe_random_s1``
     - ``a_rule2_changed``, then ``a_rule1_snoop_wins``
   * - 2
     - a fill state write in a pass's S1 cycle no longer replays the pass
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

Because the snoop state write lands one cycle after it is decided, rule 1 rests on the replay
of a pass whose S1 read falls in the decision cycle. In the rule 1 and rule 2 runs only the
assertions failed, and the bench's data checks passed. ``a_rule1_snoop_wins`` checks in every
run that a pass write and a snoop write never meet on one line, because the line-state unit
would apply the pass write last. The copy-out half of rule 5 was not faulted.

Port-level fault cases
----------------------

Each of these tests drives at the ports of ``tsd_top`` a case in which the design once broke a
rule of the interface, in both builds at two cores (``_c2`` and ``_l2_c2``). Each counts the
rounds in which its case happened and fails when there are none. Each failed on the design
before its mend, on seeds 1 and 2, in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - case and check
   * - ``top_walk_idle_c2``, ``top_walk_idle_inval_c2``
     - A FLUSH or INVALIDATE of an idle L1 whose walked set holds three shared lines, while
       core 1 stores to or reads the fourth line at 24 delays around the walk's arrival. Every
       operation must end within 2,000 cycles, and at least one snoop must commit while the
       walk is at the set.
   * - ``top_lr_lost_c2``
     - Thread 0 reserves line A, then sends an LR of line B while thread 1 stores to B, at
       offsets from 6 cycles before to 9 after. The SC of line A must answer 1 and write
       nothing in every round. At least one store must perform within three cycles of the
       LR's entry.
   * - ``top_window_cbo_c2``
     - A window replays another thread's cbo.clean, cbo.flush or cbo.inval. Later LR/SC pairs
       of the window's thread on other lines, against a store of core 1, must succeed after the
       CBO has answered and after core 1 has read the line. A pair before the CBO shows that
       the window kills the store.
   * - ``top_supply_log_c2``
     - Single and double flips in a word of a line that L1 0 owns, read by core 1. The load
       answers the corrected word or ``RSP_POISON``, and L1 0's log holds origin ``COPY`` and
       the full word address.
   * - ``top_aq_sticky_c2``
     - After a store dropped on a failed fill, aq operations, plain operations and cbo.clean
       answer OKAY and leave the error to the fence, and rl operations answer ERROR.
   * - ``top_upgrade_load_c2``
     - A store upgrades a line shared by L1 0 and L1 1, and a load of another thread follows 0
       to 11 cycles later. A load whose S2 comes before the Upgrade commits must answer within
       7 cycles.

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

``top_maint_miss_behind_c2`` aims a core miss at the cycle in which a walk pass of its set
takes an MSHR for a dirty line. Only a walk pass can have a pass right behind it in S1, since
nothing follows a thread's CBO directly. Each of 14 rounds dirties the four ways of set 4,
cleans L1 0 once to learn each line's way from the walk monitor, stores to the four lines
again (the clean left them clean), touches the lines so that the last one is the pseudo-LRU
victim, and cleans again with a miss to the set offered at one walk
position of a sweep. The test fails unless a core pass was in S1 while a walk pass of its set
took an MSHR. In seed 1 that happened 4 times. In round 10 the miss was behind the walk pass
of the victim line itself, and it found every way of the set held by a CBO, because the MSHR
file shows the CBO that S2 allocates to the S1 lookup in the same cycle, so it waited (seen in
a trace of that round). The tag-pipeline checker asserts the outcome in every run
(``a_cbo_line_kept``: a miss never evicts the line of a CBO that took an MSHR in the cycle
before).

``top_maint_stale_tag_c2`` and ``top_maint_stale_tag_l2_c2`` clean L1 0 while a line sits in
way 1 of set 1 and way 3 of the same set is invalid but still holds that line's tag. Core 0
fills the four ways in order, core 1's stores invalidate ways 1 and 3, and core 0 loads the
line of way 3 again, which lands in way 1. An LR with a 1,000-cycle window on that line holds
the walk at way 1 from the start, so every rewind brings the pass of way 3 into S2 as the pass
of way 1 enters S1. The walk monitor counts those meetings and the test fails without one
(330 in seed 1 in both builds). Without the own-way rule the clean does not end within its
limit of 4,000 cycles.

The walk hold checker ``tsd_l1_walk_hold_chk``, bound to every L1, asserts in every run that no
walk pass in S2 holds the way of a walk pass in S1 (``a_walk_held_by_walk``), and that no walk
pass replays on a held way without an MSHR of its line once ``LRSC_WINDOW + 16`` cycles have
passed with no core pass offered at S0, no window opened and no protected line changed
(``a_walk_held_idle``). With the own-way rule taken out, ``top_maint_stale_tag_c2`` fires both
before its own time-out. ``+walk_streak`` reports every walk that replays on one position 300
times in a row. The checker also asserts that a walk pass replays for a lost line only behind a
core pass (``a_walk_lost_behind_core``).

``tsd_l1_write_chk``, bound to every L1, checks that an L1 orders no second WriteBack, or
CleanShared or CleanInvalid that carries data, of a line until the memory side has
acknowledged the first (``a_one_write_per_line``). Without the two guards of the known issues
("Two data transactions to one line at the memory side") it fires in ``top_maint_reset_c2`` at
the commit of the second write.

The inclusion checker, ``tsd_inclusion_l1_chk`` bound to every L1 and ``tsd_inclusion_l2_chk``
bound to every L2 bank, runs in every L2-build test. It follows both tag arrays through their
write ports and asserts three things. When an L1 line enters a state that holds data (S, E, O,
M, ``LS_UPG_S``, ``LS_UPG_O`` or ``LS_COPY_O``), the line's bank holds it valid with in-L1 set,
or one of the bank's MSHRs holds it as its line (``a_taken_present``). Two cycles after the bank
invalidates a line with in-L1 set, or clears in-L1, no L1 holds it (``a_dropped_absent``). When
an MSHR lets go of its line, the bank marks the line if an L1 holds it (``a_released_present``).
At the end of each run the checker prints how many lines it checked. It fires in
``top_random_l2_c2_s1`` when the lookup clears in-L1 at a read hit instead of setting it.

The L2 build also binds two monitors (``tsd_l2_load_mon``, ``tsd_l2_bank_mon``) that print, at
the end of every run, the BackInvalidates committed and killed, those that took a line an L1
still held, the reads of a line that a BackInvalidate took from the same L1, the memory-side
grants, the grants in adjacent cycles and the cycles a memory-side request waited, and per bank
the lookups, the kills, the kills for want of an MSHR, the misses and the misses whose victim
was marked in an L1.

The end-of-test check for requests that never got a response was not reached by any of these
faults, because an earlier check or the watchdog ended the run first. One fault, removing the
same-line condition from the acceptance-cycle bypass of a load, was caught by no test. That
condition is redundant for function, because S2 replays such a load by its queue slot's block
(see :doc:`known_issues`), and ``top_cover_bypass_same_line_c2`` shows that the case occurs.

Continuous integration and release runs
---------------------------------------

``make ci`` runs lint, test, elab, mutants, formal and coverage-ci in that order. Each step runs
``JOBS`` jobs at a time, ``nproc`` by default, and ``make formal`` and ``make mutants`` take
``FORMAL_JOBS`` and ``MUTANT_JOBS``, which default to ``JOBS``. ``make test`` runs every line of
``dv/tests.list`` except the tests named in ``dv/release_tests.list``, and ``make test-full``
runs them all for a release. The release tests are the sweep seeds of the random mixes, whose mixes also run in
``make test`` on their own seeds, the eight-core L2 repeats of tests that ``make test`` runs at
two cores in the L2 build and at eight in the bus-only build, and the tests at three and five
cores apart from ``top_random_c3_s1`` and ``top_random_l2_c5_s1``. The tests of the three
targets, the corner cases of the requirements and the bound tests of both builds stay in
``make test``. ``formal/run.sh`` runs each task as its own SymbiYosys run. The tasks that take
two minutes or more start first (the fabric's ``retry_three_ci``, ``line_order`` and
``line_order_reach``, the memory port's ``bmc`` and ``reach``), then the fabric's. In ``make
mutants`` the simulator ends each run at its first error, because one failed check already
kills the fault, and ``make test`` keeps the limit of 100 errors.

The processor time of a step is the figure to plan with, because its wall time depends on the
cores and on the other work of the machine. The table gives both for every step of ``make ci``
on tree 4d866f0, run one step at a time with ``JOBS=3`` on an eight-core machine shared with
other work.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - step
     - processor time
     - wall time
   * - ``make lint``
     - 1.7 min
     - 0.8 min
   * - ``make test``
     - 28.1 min
     - 9.6 min
   * - ``make elab``
     - 0.2 min
     - 0.1 min
   * - ``make mutants``
     - 3.6 min
     - 1.1 min
   * - ``make formal``
     - 15.7 min
     - 6.3 min
   * - ``make coverage-ci``
     - 33.8 min
     - 15.3 min
   * - ``make ci``
     - 83.0 min
     - 33.2 min

On two cores a step takes at least half its processor time, so ``make ci`` needs at least 42
minutes there. The largest parts are the compilation of the coverage models and the
simulation of the eight-core tests of ``make test``. Under Verilator the test body of each
top-level bench becomes one coroutine of 580,000 lines of C++, which takes two minutes and
4.8 GB of memory to compile.

Coverage
--------

``make coverage`` builds every bench of ``dv/tests.list`` under Verilator with line and branch
coverage of ``rtl/`` (the macro models and the checkers are left out) and with the cover
points, runs each test with its seed, and merges the passing runs with a census of each build.
A census is ``tsd_top`` built once per build and never clocked, so code that no test reaches
still counts against the figures. Every variable starts from a random value drawn from the
test's seed (``+verilator+rand+reset+2``), where ``make test`` draws only the design's. A reset that
is already low at time zero gives the flops no edge, so they keep their random values until
the first clock edge. The benches that check their ports in that cycle (top level, L1, fabric,
memory port, register block and pipeline) therefore drive the reset high and then low before
the first edge. Verilator's error limit lets a run go past a failed assertion, so a run whose
log holds an error line fails even when its summary is clean. A
known failure of ``dv/known_failures.list`` that fails is named in the log and left out of the
merge. The report, ``build/cov/report.txt``, gives lines and branches per file, per directory
and in total, the exclusions of ``dv/coverage_exclusions.txt`` with their reasons, and every
cover point with its hit count. It ends with a summary of the line and branch counts and their
margin over the minimum, the number of cover points hit, and by name every unhit point that
is not listed and every listed point that was hit, so that a list shifted by a change of the
RTL can be mended from it. The unhit lines and branches are listed in
``build/cov/uncovered.txt``.

The run fails on any of these:

* a bench that does not build, a census that does not run, or a test that fails and is not a
  known failure,
* a test of ``dv/coverage/known_failures.list`` (tests that fail under Verilator only) that
  passes, or whose first error line lacks the check that the list expects,
* a report without its files, units, exclusions, cover points or summary section, or an
  exclusion whose text is no longer on its line,
* a cover point never hit that ``dv/coverage/known_uncovered.list`` does not name, or a named
  point that was hit,
* line or branch coverage under 90 percent. While the "Targets not met" section of
  :doc:`known_issues` names ``make coverage``, such a shortfall is printed and the run goes
  on, so the other checks still fail the run.

``make coverage-ci`` runs the tests of ``dv/coverage/ci_tests.list`` under Verilator, and
``make ci`` runs it last. They were chosen from the coverage files of one run so that they hit
every line, branch and cover point that the two-core and unit tests of ``make test`` hit, most
cover points in two tests. A cover point that only other tests reach is listed in
``dv/coverage/ci_uncovered.list`` with its reason, and a run that hits a listed point fails.
After a change of the RTL, a cover point that the run no longer hits is mended by adding a test
to ``ci_tests.list`` or by listing the point. ``make coverage`` runs every test of every bench. No line is excluded. Tests that fail under Verilator
only are listed with their expected first failing check in
``dv/coverage/known_failures.list``, and their coverage is left out.

In the final check of tree 5bf28c7 (``.ci/run`` in a clean clone on eight idle cores), ``make
coverage-ci`` passed over its 275 tests in 3,540 s, with 4,937 of 4,952 lines (99.7%), 1,840 of
1,850 branches (99.5%) and 412 of 423 cover points hit. The other 11 points are listed in
``dv/coverage/known_uncovered.list`` and in :doc:`known_issues`, and no listed point was hit.
No line is excluded.

A test that passes in the simulator and fails under Verilator is a fault until it is explained.

Verilator places coverage points only on procedural statements and on the arms of ``if``,
``case`` and ``?:``, so continuous assignments are not counted and the figures cover about
4,200 of the 13,800 lines of RTL.

Formal verification
-------------------

SymbiYosys proves properties of the bus fabric, the memory port, the L1 bus port and the slot
reservations. Each
design is wrapped in a
harness under ``formal/`` that drives its inputs freely within the bus rules and the AXI4 slave
rules, and checks immediate assertions. The fabric runs with two L1s and the memory side,
narrowed to 3-bit line addresses and 8-bit data, and its grant bounds also with three L1s and
the memory side, narrowed to 2-bit lines and 1-bit data. The memory side is assumed to follow
its queue rules: next only behind a head, both held until the head's grant, and next shown as
the head in the cycle after. A grant-bound task watches one
requester, chosen freely at reset, holds its request until the grant and lets every other
agent request, answer and kill freely. It checks only the bound, and leaves the other
assertions to the safety task, so that it reaches a useful depth. The memory port runs with at
most eight transactions in flight. The L1 bus port runs at its full size of 8 MSHRs and 4
victim entries. Its requests rise and fall freely, also a presented request before its grant,
and a grant takes the request presented two cycles before, at most once every three cycles,
as the fabric grants. Commits are free. One entry, chosen freely at reset, is watched while
it asks. The proof needs the invariants that an entry granted while the watched entry asks
stays behind it and off the port, or has not asked since, and that a granted entry stays off
the port until it asks again. They are asserted with the property, and the ones on the
port's own registers are also concurrent assertions of ``tsd_l1_bus_port_chk``
(``a_served_behind``, ``a_waiter_asked``, ``a_retry_off_port``, ``a_present_current``). The
ones on the harness's two-cycle grant delay exist only in the harness. Reset is applied in the
first cycle only. Every property
also exists as a concurrent assertion in the design's bound checker, which runs in every
simulation (the grant bounds as ``a_held_bound`` and ``a_retry_bound``, and the one-line
property as ``a_one_data_txn_per_line``, in the fabric checker, and the L1 request order as
``a_served_once`` in ``tsd_l1_bus_port_chk``).

The task ``idle`` runs two copies of ``tsd_mshr_claims`` on the same inputs, except that the
second gets other MSHR index and line bits while no install is valid, and proves their
registers and outputs equal by induction at depth 2. Taking the install's valid out of the
holder hand-out or out of the kept-flag clear fails it at steps 2 and 3. ``a_idle_install`` of
``tsd_mshr_claims_chk`` checks the holder side in every simulation.

The install claim proof wraps the L1's install claims (``tsd_mshr_claims``) and MSHR waiter
order (``tsd_mshr_waiters``) in one harness. The harness stands in for the tag pipeline and
the MSHR file. It decides each pass's outcome as the pipeline does, with the claim override
last, and keeps the MSHRs as a table of line, targets, serving and CBO flags. Its
environment rests on five assumptions, each a rule that the neighbours keep:

* A1, a request keeps its line until its pass merges, allocates or finishes, because a queue
  slot or store-buffer entry holds one request to one word until then (specification, "Core
  port" and "Store buffer");
* A2, a line has at most one live MSHR, because a pass that finds one in S1 joins it or waits
  for its install and never allocates (specification, "MSHR file");
* A3, a pass merges only into an MSHR that is not a CBO's, has not reached ``MPH_SERVE`` and has
  a free target (specification, "MSHR file");
* A4, a pass allocates only a free MSHR, and only while no waiter is recorded or as the oldest
  one (specification, "MSHR file"), and the file may withhold its ready flag at any time;
* A5, an MSHR installs only once it serves, and installs a second time only as the Upgrade
  after an ``LS_UPG_S`` fill (specification, "MSHR file").

Every other result, a hold behind an older request of the thread, an early wake and a finish
can come at any time. The tasks ``returns`` and ``reach`` add one assumption that no unit
keeps, H1: every holder comes back within its claim with a result that needs the line and is
never held behind an older request, and a second install comes at least 8 cycles after the
first. The reduced size has 6 requests (queue slots 0 to 4 and store-buffer entry 0), two of
the 8 MSHRs, two lines, a claim of 6 cycles instead of 32 and a pass-over time of 4 cycles
instead of 64, and no walk. With 6 requests on a line the argument of the specification allows
``2 * 6 = 12`` installs before a claim and ``2 * 4 = 8`` as a holder. ``waiters_full`` runs the
waiter order with all 16 queue slots and 8 store-buffer entries and no walk. One request,
chosen freely at reset, is watched over its whole life and its install waits are counted as
the bound monitor counts them. The invariants that the induction needs (the install order and
the waiter order strict and total among their members, no member gaining an elder, the holders
of one MSHR at most 4, no holder also kept, the watched request's MSHR waits against the
waiters older than it) are asserted with the counts. For the install counts the harness also
counts, while the watched request waits for its claim, the MSHRs allocated on its line and the
requests older than it that leave the install order. It asserts that the holders of the line
are older than the watched request, that each allocation is paid for by such a departure,
that a line with no holder and no MSHR has an unpaid departure, and that the installs waited
for, with those the live MSHR of the line can still add (two for an MSHR that has not
installed), are at most two for each allocation and one more. As a kept holder, the installs
waited for, those the live MSHR can add and two for each other holder of the line are at most
8, and a holder that has not come back has waited for none. A request whose claim ends
without its own merge, allocation or finish is not checked from then on, because the
specification does not count it. The install order, the claim hand-out
and ``a_kept_apart`` are also concurrent assertions of ``tsd_mshr_claims_chk``
(``a_order_total``, ``a_install_oldest``), and the counts are checked by the bound monitor, in
every top-level simulation. The checker also asserts that a holder whose pass replays is kept
in the next cycle unless it is held behind an older request of its thread or waits for the
store buffer (``a_replay_kept``), because the bound monitor's limit of 56 installs no longer
catches a holder that drops its claim at a replay (mutant ``m50``). ``a_install_oldest`` fails
in every ``top_bound_*`` test and ``claims`` fails on ``a_kept_apart`` at step 5 with the rules
of design review DF-12, and ``free`` and ``returns`` fail on ``a_install_before`` at steps 10
and 11 with the counts of DF-15. With the present RTL and counts both are proved by induction at
depth 4.

The slot reservation proof wraps ``tsd_slot_rsv`` alone. The harness stands in for its client
with a pool of two slots (three with three L1s) and the memory port's take rule: a request is
killed while an older killed request of its L1 waits, a held requester takes a slot while more
are free than the older held reservations it is shown, and any other request while more are
free than are held. For the L2 bank's use (``order_l2``) a command may need no MSHR, the bank
may kill for other reasons before or after the MSHR decision, and the commit comes two cycles
after the bank sees the request, as at its T+2 and T+4. Broadcasts of every modelled L1 and
tag are free within three rules: a requester tag is broadcast at most once in its window,
because an L1 retries only after the commit, no broadcast goes to a line in the window, which
the fabric's ``safety`` task proves, and another agent may kill any commit. The reduced size
has two L1s with three requester tags each, a hold after 2 cycles and an idle limit of 7. The
harness keeps its own record of the kill order and of the hold order, built from the kills,
broadcasts and commits as the reservation wait monitor builds them, and checks the design
against it:

* a reservation is handed on only to a waiting request with no older waiting one of its L1, and
  made anew only for a request with no older one waiting;
* a waiting request is passed at most as often as requests of its L1 waited when it was first
  killed, which is at most the other tags of the L1 (11 with the 12 entries of an L1), because
  the passes and the older requests still waiting together never exceed that count;
* a held requester is killed for want of a slot only while no more slots are free than older
  held reservations whose requesters have not yet taken one, every take but one by such an
  older requester leaves a slot for each held reservation, and a held reservation has no more
  older ones than it had at its hold, fewer than the L1s.

The induction needs the invariants that the harness's record and hold order equal the design's,
that both orders are strict and total among their members and the hold order transitive, that
the head is the oldest recorded request, that a requester marked as holding a slot has its
commit still to come, and that the lines in the window differ. The bounded wait (``live``)
watches one request, chosen freely at reset, with a hold after 1 cycle, every busy slot free
within 3 cycles, every waiting or reserved request broadcast again within 5 cycles of its last
broadcast, reads only and no kill by another agent. A recorded request must then be handed
the reservation within ``2 * 15 = 30`` cycles, one reservation life for each of the two tags of
its L1, where a life is the hold, one turnover, a retry and the commit (``1 + 1 + 3 + 5 + 4 + 1``).
``live_left`` lets every request but the watched one end without a commit at any time, so the
reservations ahead of it include ones left by such requests, each of which ends by the second
retry of the watched request (``2 * 5 + 1`` cycles). The rule before design review DF-14 fails ``order`` at step 15 from reset.
In simulation the kill order and the pass count are checked by the reservation wait monitor
of every memory-wait test, the hand-on by ``a_hand_taken`` and ``a_hand_not_seen`` of
``tsd_slot_rsv_chk``, and a held requester's kill by ``a_rsv_rd_ahead`` and ``a_rsv_wr_ahead``
of ``tsd_mem_port_chk``, against the older held reservations that the design counts. The
harness's own hold order and its check that other takes leave a slot for each held
reservation exist only in the proof. Induction was not tried for the bounded wait. A trace of
40 cycles holds a whole wait of 30 cycles only when the request is first killed within the first
10 cycles, and the first kill comes at step 2, so every state that the covers reach by step 8
starts such a wait inside the depth.

``make formal`` is part of ``make ci``. It runs the tasks of the first table below,
the tasks of each design in parallel (``FORMAL_JOBS``, 4 by default), and ``make formal-full``
runs the tasks of the second table outside CI. Both use ``formal/run.sh``, which judges each
task from its own log: a proof passes only on a k-induction proof, a bounded task only when
the log shows its stated depth reached without a failure, and a cover task only when every
cover is reached. A failed or undecided proof, a missing solver, a task error, a missing log
and a task still running after ``FORMAL_TIMEOUT`` (1,800 seconds for each design by default, 5,400 for
``make formal-full``) fail the run.

The memory port's harness sizes the reservations to its two sources (``RsvAgents``), since no
other agent can take one there, and its ``reach`` task writes no VCD, to keep the run time of
the kill order down. In the final check of tree 5bf28c7 ``make formal`` passed all 26 tasks in
282 s. ``make formal-full`` reached 30 cycles in ``progress_two_mem`` and ``retry_three``, and
was stopped with ``progress_three_mem`` at 27 of its 29 cycles.

.. list-table:: ``make formal``
   :header-rows: 1
   :widths: 46 12 20 22

   * - property
     - design
     - task
     - result
   * - commits four cycles after their broadcast, in broadcast order
     - fabric
     - ``safety``
     - proved (k-induction)
   * - no two transactions to one line in the window T to T+4
     - fabric
     - ``safety``
     - proved (k-induction)
   * - at most one grant a cycle, only to a requester that asked, with its request; an L1 not
       in the two cycles after its grant, and the memory side its head, at most twice in a row
     - fabric
     - ``safety``
     - proved (k-induction)
   * - a transaction ID granted only while free and freed exactly once
     - fabric
     - ``safety``
     - proved (k-induction)
   * - a line's two beats back to back from one source
     - fabric
     - ``safety``
     - proved (k-induction)
   * - no data transaction commits to a line while another one on that line is in progress,
       whoever requests it
     - fabric
     - ``one_line``
     - proved (k-induction)
   * - a killed requester is broadcast within K + 7 + 5 (NumCores - 1 + B) + F
     - fabric
     - ``retry``, ``retry_three_ci``
     - bounded: 30 cycles with two L1s, 27 with three
   * - a held request is broadcast within P + 6 + 5 (NumCores - 1 + B) + F, and a memory-side
       request within P + 6 + 5 NumCores + F
     - fabric
     - ``progress_two``, ``progress_two_mem_ci``, ``progress_three_mem_ci``
     - bounded: 30 cycles with two L1s and no memory-side requests, 20 with two L1s and the
       memory side, 20 with three L1s and the memory side
   * - reach a commit, a killed retry, both beats of a line, an aged grant, two memory-side
       grants in adjacent cycles, a memory-side grant beside an L1 request to its line,
       alone and as the second of two, and a commit while the line order holds a record
     - fabric
     - ``reach``
     - reached within 14 cycles
   * - no other L1 commits a request other than a WriteBack twice on the line of a recorded
       request while the record lasts
     - fabric
     - ``line_order``
     - bounded: 30 cycles with three L1s and two lines, in 73 s
   * - reach a kill by the line order and a commit of another L1 on a recorded line
     - fabric
     - ``line_order_reach``
     - reached within 17 cycles
   * - AXI requests and write data held until ready with a stable payload, burst shape
     - memory port
     - ``safety``
     - proved (k-induction)
   * - snoop answers at T+3, never shared or owner
     - memory port
     - ``safety``
     - proved (k-induction)
   * - no AXI ID in use twice, two beats per accepted read, one completion per write
     - memory port
     - ``bmc``
     - bounded, 15 cycles
   * - AXI responses refused for at most three cycles in a row, beat reservations equal to the
       beats on their way, and a queued line started whenever two output entries are free
     - memory port
     - ``progress``
     - proved (k-induction)
   * - slots kept for held reservations go only to their requesters, a held requester is never
       killed while more slots are free than older held reservations need, it never counts
       itself among them, and no more slots are held than there are reservations
     - memory port
     - ``reserve``
     - proved (k-induction)
   * - reach a whole read, a whole write and its acknowledgment
     - memory port
     - ``reach``
     - reached within 18 cycles
   * - no other entry of the L1 granted twice while an entry asks, the grant of a request its
       entry gave up included
     - L1 bus port
     - ``order``
     - proved (k-induction, depth 4) in 51 s
   * - reach a second grant of the L1 while an entry waits
     - L1 bus port
     - ``reach``
     - reached within 7 cycles
   * - the install order strict and total, no member gaining an elder, at most 4 holders per
       MSHR, each with a running limit, and no holder also kept
     - install claims
     - ``claims``
     - proved (k-induction, depth 8)
   * - a request joins the MSHR waiter order at most once, and while it waits and is not
       passed over, the MSHRs that others allocate and the waiters older than it together
       number at most the other waiters
     - install claims
     - ``waiters``, ``waiters_full``
     - proved (k-induction, depth 8 with 6 requests, depth 4 with 24)
   * - a request that keeps its claim waits for at most 12 installs before it and 8 as a
       holder, 6 requests
     - install claims
     - ``free``
     - proved (k-induction, depth 4)
   * - the same with H1
     - install claims
     - ``returns``
     - proved (k-induction, depth 4)
   * - reach a claim after 3 installs, an install wait as a holder, and a waiter overtaken
       twice
     - install claims
     - ``reach``
     - reached within 12 cycles
   * - no term of an install that is not valid reaches a register or an output of the install
       claims
     - install claims
     - ``idle``
     - proved (k-induction, depth 2)
   * - a reservation handed on only to the oldest waiting request of its L1 and made only with
       none older waiting, each waiting request passed at most once per request of its L1 that
       waited when it was killed, and a held requester killed only while the older held ones
       need every free slot, the memory port's use and the L2 bank's
     - slot reservation
     - ``order``, ``order_l2``
     - proved (k-induction, depth 6), two L1s and three tags
   * - reach a take by a request that nothing passed, a hand-on to the second oldest after the
       oldest committed without it, a record and a reservation ended without a commit, a held
       request killed with a slot free, and a requester back in the last idle cycle with a
       request recorded
     - slot reservation
     - ``reach``
     - reached within 17 cycles

.. list-table:: ``make formal-full``
   :header-rows: 1
   :widths: 46 12 20 22

   * - property
     - design
     - task
     - result
   * - a killed requester is broadcast within its bound, three L1s
     - fabric
     - ``retry_three``
     - bounded, 30 cycles
   * - a held request is broadcast within its bound, two L1s and the memory side
     - fabric
     - ``progress_two_mem``
     - bounded, 30 cycles
   * - a held request is broadcast within its bound, three L1s and the memory side
     - fabric
     - ``progress_three_mem``
     - bounded, 29 cycles
   * - the hold order of ``order`` with three L1s, two tags and three slots
     - slot reservation
     - ``hold_three``
     - proved (k-induction, depth 6)
   * - a recorded request handed the reservation within 30 cycles, and the same with every other
       request free to end without a commit
     - slot reservation
     - ``live``, ``live_left``
     - bounded, 40 cycles
   * - reach a wait of 10 cycles and a hand-on to a request that was passed
     - slot reservation
     - ``live_reach``
     - reached within 24 cycles

The memory port's progress is proved stage by stage: every stage that holds a read or a write
moves it on within a fixed number of cycles whenever the next stage can take it, and the end
of the read path (``progress``) and the slot reservation (``reserve``) are proved by
induction. Each also runs as a concurrent assertion of ``tsd_mem_port_chk`` (``a_r_stall``,
``a_b_stall``, ``a_rsv_rd_kept``, ``a_rsv_wr_kept``, ``a_rsv_rd_served``, ``a_rsv_wr_served``,
``a_rsv_rd_ahead``, ``a_rsv_wr_ahead``), ``tsd_slot_rsv_chk`` (``a_before_self``)
or ``tsd_mem_send_chk`` (``a_send_used``) in every simulation of the bus-only build. In the
L2 build ``tsd_axi_ready_chk`` asserts the same three-cycle limit on the AXI side's readies
(``a_l2_r_stall``, ``a_l2_b_stall``). With the take rule changed to
ignore the held slots, ``mem_port_s1`` fails on ``a_rsv_rd_kept`` and the ``reserve`` proof
fails in its induction step.

A bounded result holds only for traces of that many cycles from reset, so a trace of D cycles
holds a whole violating wait only if the watched request starts within the first D - W - 2
cycles, where W is its bound. With two L1s the held bound is 11 cycles for an L1 and 16 for the
memory side, and with three L1s 16 and 21. The CI depths therefore cover L1 requests that start
within the first 7 cycles with two L1s and within the first 2 cycles with three, and
memory-side requests that start within the first 2 cycles with two L1s. The memory side with
three L1s is checked only by ``make formal-full``, whose depths cover requests that start in
the first 11 cycles for an L1 and the first 6 for the memory side. The retry bound with three
L1s is 17 cycles from the kill, and the first kill comes at cycle 7, so ``retry_three_ci``
covers only the kills of cycles 7 and 8, and ``retry_three`` those up to cycle 11. With the arbiter of design review DF-1 before its fix, ``progress_three_mem`` fails at step 18.

The one-line task adds one rule for the agents to the harness: while an agent's own data
transaction on a line is in progress, it answers kill to every broadcast of that line, its own
later requests included, as an ordered MSHR or WriteBack must. A transaction is in progress
from its commit to its last beat, or for a WriteBack and a CleanShared or CleanInvalid with an
owner, to the acknowledgment that reaches its requester. The task then proves that the fabric
turns those answers and its window into the property for every requester, the agent that holds
the line included. Whether the L1s keep the rule is checked only by the concurrent assertion in
simulation. The agents of the fabric bench keep the same rule, so the assertion holds in the
``fabric`` tests as well. Without the requester's own kill answer at the commit, a bounded run of the task fails at step
12. With an
MSHR's own-request kill and the rule that keeps a way with a CBO in an MSHR from eviction both
taken out of the L1, ``top_maint_c2`` and ``top_random_atomics_c2`` fail on the
assertion, in the same cycle as the memory port's ``a_one_per_line``. With only one of the L1's
own-request kills taken out (the MSHR's or the writeback buffer's), both tests pass (see
:doc:`known_issues`).

At the memory port, 15 cycles reach one complete read and one write acknowledgment, so its
end-to-end properties rest on simulation.

Mutation testing
----------------

``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn with ``shuf`` from a fixed random
source by ``dv/mutants/draw.sh``, each with the operator that made it and the test that must
catch it. ``make mutants`` applies each to a copy of the tree and runs its test. A fault counts
as caught only when the test fails on a check or on the cycle watchdog, never on a build error
or a wall-clock time-out. The atomics unit's row runs against ``top_lr_spin_c2``, since atomics
run at the top level. Rows ``m41`` to ``m50`` were written by hand with the operator of the draw
that fits their line: ``m41`` on the end of a reservation left by a request that ended without a
commit, ``m42`` to ``m45`` on the lines that keep an install claim through a refusal and a
waiter's place through every replay, ``m46`` to ``m48`` on the memory side's kill order and hold
order (age record, a recorded request dropped at a slot taken without the reservation, no older
held reservation counted), ``m49`` on the age compare of the fabric's line order and ``m50``
on the line that keeps a claim through a replay without a wait.

In the final check of tree 5bf28c7 ``make mutants`` killed 46 of 46 faults.
