Test plan
=========

The testbench is module-based SystemVerilog. One thread BFM per hardware thread issues constrained
mixes of loads, stores, atomics, CBOs and fences on fixed seeds. The AXI4 slave BFM adds random
latency, backpressure and SLVERR or DECERR injection. A transaction-level reference model of
memory, written from "Tsodilo-L1D specification" and "Interface", gives the expected values, and a
witness-order checker builds the order of the reference document (section 3.4) from the bus commits
and each L1's perform events and checks every load against it. A response monitor checks that every
request gets exactly one response within the specification's response-time bound. The top-level
bench checks in every cycle that each core's response fields are zero in reset and while the valid
is low, that APB read data is zero in reset, outside the access cycle of a read, for an unmapped
offset and with ``PSLVERR``, and that ``PSLVERR`` rises only in an access cycle. Bound checker
modules carry the concurrent assertions of each unit.

Tests are listed in ``dv/tests.list``. Every top-level test runs in both builds with the same
reference model and checkers. The testbench top ``tsd_tb_top`` takes the build as its ``Build``
parameter, and each build has its own file list and four tops: ``dv/tb/tsd_tb.f`` with
``tsd_tb_c2``, ``tsd_tb_c3``, ``tsd_tb_c5`` and ``tsd_tb_c8``, and ``dv/tb/tsd_tb_l2.f`` with
``tsd_tb_l2_c2`` to ``tsd_tb_l2_c8``. An L2-build test carries ``_l2`` before its core count
(``top_random_l2_c2_s1``) and runs at the core counts of its bus-only twin, and "the L2-build
twins" below means these. Unit benches exist for the library, the fabric, the memory port, the
register block, the pipeline, the bus side of the L1, the whole L1 and the L2 bank.

Every test starts the design under test from random state: each register and RAM word takes a value
drawn from the test's seed, and the design runs in two states while the bench, the BFMs, the
reference model and the monitors stay four-state. ``make test SIM_START=x`` runs the same tests
with every register of the design unknown, and each bench must pass in both modes. The two reset
benches of ``dv/gate`` always start their design unknown.

To follow one line through a top-level run, add ``+trace_line=LINE`` (the line address in hex).
Every L1 then prints each S2 pass on the line, the state writes and victims on its set, its grants,
snoop answers and performs, and the testbench prints the line's commits, beats and AXI writes, each
output line beginning with ``trace`` and the cycle.

Seeds and replay
----------------

The benches draw their stimulus from their own generators in ``tsd_stim_pkg``. The runner and
``dv/coverage.sh`` pass the seed of a test's line as ``+seed=N``, and every agent draws from its
own 64-bit splitmix64 stream, started from that seed and the stream's number. There is one stream
per thread BFM, one for the AXI slave, one for the test body, and in the unit benches one per
agent, lane or process that draws. A seed therefore gives the same requests in the simulator and
under Verilator. A bench run without ``+seed`` uses seed 1 and prints a note. Two runs of one seed
can still part, because each simulator draws the design's start state its own way, and the draws
that depend on timing then follow the run (the AXI slave's choice among ready bursts, the lock
loops, and the hit mix, which counts the misses of the whole core).

``+stim_log`` prints every request as it is taken, one line each beginning with ``stim``. Sort the
``stim`` lines of two logs and compare them, leaving out the cycle field to compare requests alone.
The ``stim`` lines, cycles included, and the check counts were the same in both simulators for the
eight two-core random mixes of the bus-only build, ``top_random_c2_s1`` on seeds 201 to 203, and
the L1 unit bench on seeds 1 to 23. The L2 build, the eight-core benches and the other unit benches
were not compared.

``make test-seeds`` runs every top-level line whose test is the random mix alone (``random`` and
``bad_be``) on further seeds, 101 to 110 by default, in both builds. A run that fails is added to
``dv/tests.list`` under its seed (``top_random_atomics_errors_c2_seed107``). Such a line no longer
replays its failure once the stimulus changes, but still runs as a further random mix. The results
of the latest sweep are in the README ("Measured results").

Core counts
-----------

Most top-level tests run at 2 and 8 cores. These also run at 3 and 5 cores in each build, so that
counts that are odd and not a power of two reach the arbitration, the ID pool, the snoop combine
and the bound checkers. The bench, the model, the monitors and the cover modules take the count
from the bench top, and ``response_bound`` is computed for it.

====================== =======================================================================================
tests                  what they run
====================== =======================================================================================
``top_random_c3_s1``   With ``top_random_c5_s1``, ``top_random_l2_c3_s1`` and ``top_random_l2_c5_s1``. The
                       random mix, 600 operations per thread at 3 cores and 400 at 5, with the witness and
                       bound checks, printing the counts of responses, loads, stores, commits, kills and beats
``top_bound_retry_c3`` With ``top_bound_retry_c5``, ``top_bound_retry_l2_c3`` and ``top_bound_retry_l2_c5``.
                       90 percent of the traffic on four shared lines. Each L1 prints its waits against their
                       bounds, and the own kills and retries behind other grants must be non-zero
``top_maint_c3``       With ``top_maint_c5``, ``top_maint_l2_c3`` and ``top_maint_l2_c5``. The sequence of
                       ``top_maint_c2`` on a random L1 of the build, ending with a clean and a flush of
                       everything, after which AXI memory must equal the model
====================== =======================================================================================

All twelve pass in the simulator. In ``top_bound_retry_c3`` every L1 saw 393 to 506 own kills and
167 to 233 retries behind other grants, and the longest response took 456 cycles.

Cover points
------------

Each cover point must be hit by the suite. The points are cover properties and covergroups in
``dv/coverage/``, bound into the RTL by ``tsd_cover_binds.sv`` and included in the top-level and L1
benches through ``dv/coverage/cover.f``. ``make coverage`` counts them with Verilator's
``--coverage-user`` and reports each as ``module.label`` for a property
(``tsd_mshr_file_cover.all_mshrs_busy``) or ``file.group.point.bin`` for a covergroup bin, summed
over instances and runs. Verilator writes the bins of only one instance of a covergroup declared in
a module, so each cover module samples through one collector object in a package of its own
(``tsd_tag_pipe_cover_pkg::collect``). Bin lists that several groups share are macros of
``tsd_cover_bins.svh``, so a bin keeps one name in every group.

======================== =============================== =====================================================
group                    module, bound into              points
======================== =============================== =====================================================
state x processor event  ``tsd_tag_pipe_cover``,         every cell of the processor-event table of "Coherence
                         ``tsd_tag_pipe_decide``         protocol" (90 cells, state and event of every S2 pass
                                                         not replayed by rule 2 or held by its queue), and the
                                                         victim state of every allocation
state x snoop command    ``tsd_snoop_pipe_cover``,       the state at T+1 crossed with the command (70 cells),
                         ``tsd_snoop_pipe``              and the state at an unkilled commit (42 cells)
kill reasons             ``tsd_snoop_pipe_cover``,       each kill condition alone, the supply-busy kill
                         ``tsd_bus_fabric_cover``,       alone, two in one answer, a memory-side kill, a
                         ``tsd_l1_cover``                killed commit, and a window or MSHR kill latched at
                                                         T+1 whose cause ends before T+4
MSHR                     ``tsd_mshr_file_cover``         each phase, a request change in ``MPH_WAIT``, the
                                                         Upgrade after an S fill, all 8 busy, four targets
                                                         from four threads, each target kind at allocation and
                                                         merge, snarf with and without a later store, an
                                                         errored snarf
writeback buffer         ``tsd_wb_buffer_cover``         all victims busy, each of seven commands on a victim
                                                         in ``VPH_WAIT``, an own WriteBack killed, an ordered
                                                         victim killing another agent's and its own request
pipeline hazards         ``tsd_tag_pipe_cover``,         rules 1 to 5, rule 5 on the AMO stages, a fill and a
                         ``tsd_l1_cover``                pass writing one set, rule 3 with a latched kill
                                                         ignored and with a supply-busy kill not ignored
atomics                  ``tsd_core_port_cover``,        every AMO function at 4 and 8 bytes, LR, SC success,
                         ``tsd_atomics_cover``,          failure and through an Upgrade, window opened, timed
                         ``tsd_snoop_pipe_cover``        out, closed by SC and by another request, window
                                                         block after a kill, a reservation lost, the window
                                                         kill of each of the seven commands
ordering                 ``tsd_core_port_cover``,        fence, aq, rl, aq behind rl (RCsc), aq while a
                         ``tsd_l1_cover``                release is pending, a store held by an older
                                                         same-line request, an AMO after a buffered store, a
                                                         load kept off the bypass by an older request, a load
                                                         with an older and a younger buffered store on its
                                                         word
bus                      ``tsd_bus_fabric_cover``        all IDs busy, an aged winner, a BackInvalidate
                                                         winner, a beat from every source in one cycle,
                                                         completions in three cycles running
errors                   ``tsd_mshr_file_cover``,        an errored fill with 1 to 4 targets, SLVERR and
                         ``tsd_axi_cover``,              DECERR reads (counted at the AXI port, because the
                         ``tsd_core_port_cover``,        channel carries one error bit), a write error, poison
                         ``tsd_l1_cover``                read and written on AXI, sticky errors, corrected and
                                                         uncorrectable hits, each malformed request
reset                    ``tsd_mshr_file_cover``,        reset in every MSHR phase and after a beat was
                         ``tsd_axi_cover``,              offered, an APB access during reset, a request
                         ``tsd_core_port_cover``,        accepted in the first cycle after reset
                         ``tsd_bus_fabric_cover``
starvation               ``tsd_l1_cover``                each wait counter at its limit of 8
======================== =============================== =====================================================

Requirement corner cases
------------------------

============================ =================================================================================
test                         what it shows
============================ =================================================================================
``top_copyback_snoop_c2``    With ``top_copyback_snoop_c8`` and their L2-build twins. A snoop that hits a line
                             whose copyback is on the bus. Core 0 evicts a dirty line while core 1 reads or
                             writes it at 32 delays (every second cycle from 0 to 62, or every cycle from 0 to
                             31 with a load and a store in the L2 build, where the WriteBack is acknowledged 8
                             cycles after its commit). Core 1's transaction broadcast between the WriteBack's
                             commit and its acknowledgment must be killed and commit only after it. At eight
                             cores core 0 also supplies X to core 1 (``LS_COPY_O``, the copy held by core 0's
                             own hits on the bank) while core 2 loads or stores X, and a request broadcast
                             between the supplying commit and its last beat must be killed. At least one round
                             of each kind must meet the copyback.
``top_load_merge_c2``        A load merged into another thread's pending write miss. Thread 0 stores to a
                             missing line and thread 1 loads it 0 to 23 cycles later. A round counts when the
                             perform record shows the store and then the load served from the line buffer of
                             the MSHR whose ReadUnique committed. Then the ReadUnique is the line's only
                             transaction, memory is read once and the load returns the store's bytes. At least
                             one round must merge.
``top_sc_upgrade_loses_c2``  An SC whose Upgrade loses to a snoop invalidation. Both cores hold a line S, core
                             0 holds a reservation without a window, core 1 stores and core 0's SC follows 4
                             to 19 cycles later over 32 rounds. A round counts when core 0 presented an
                             Upgrade after the SC, core 1's invalidation committed after that, the Upgrade
                             never committed and the SC answered 1. The SC must leave no perform event and no
                             visible data. The test reports how many of those Upgrades core 0 killed itself.
``top_atomics_merge_c2``     With ``top_atomics_merge_l2_c2``. An AMO, an LR and an SC merged into another
                             thread's Upgrade MSHR, 1 to 12 cycles after the LR that started it, over 24
                             rounds. Every round checks the answers and reads the words back from core 1, and
                             in a round where all three merged the Upgrade is the only transaction and the
                             targets perform in order after its commit. Each kind must merge once.
``top_victim_kill_c2``       A victim whose copyback is killed and reissued: in the eviction rounds of
                             ``top_copyback_snoop_c2`` a WriteBack of core 0 is killed and the same line's
                             WriteBack commits later. Every killed WriteBack must be ordered in the end, with
                             memory holding the latest data.
``top_fill_error_slverr_c2`` With ``top_fill_error_decerr_c2``. An AXI error on a fill with four merged
                             targets. Four loads of core 0 (threads 0 to 3, or 0, 1, 2 and 0) miss on one
                             failing line and two loads of core 1 follow 1 to 4 cycles later. In each of eight
                             rounds all six loads answer ``RSP_ERROR``, core 0's loads take at most one
                             transaction, there is one AXI read per committed read, ``ERR_COUNT`` equals the
                             failing reads with the line captured, and a later load reads the line again. At
                             least one round must show four merged targets and a snarf by core 1 together.
============================ =================================================================================

Design-review and model cases
-----------------------------

Each case of "Design review" has a directed test:

================================ ============= ===============================================================
test                             case          what it shows
================================ ============= ===============================================================
``l1_dr01``                      DR-01         A ReadUnique fill with its beats held from installing answers
                                               kill to a snoop until its install.
``top_dr01_zero_then_unique_c2`` DR-01, model  While core 0's MakeUnique is committed and not installed, core
                                               1's LR and store to the line are killed, and none commits in
                                               that interval.
``top_amo_after_store_c2``       DR-02         An AMO, LR/SC and cbo.zero after a buffered store of the thread
                                               perform after it (the AMO returns 5 and leaves 6), accepted
                                               before the store performed in at least one round of eight.
``top_release_after_miss_c2``    DR-03         An ``amoswap.w.rl`` behind a missing load performs no earlier
                                               than the load's response, and the load returns the old value.
``top_store_after_grant_c2``     DR-04, models A store merges into a granted ReadShared and core 0 snarfs.
                                               Core 1 installs S and then upgrades, and no two caches hold the
                                               line with one writable.
``l1_store_after_grant``         DR-04, model  The same in the L1 bench, the other agent keeping an O copy.
``top_lrsc_window_c8``           DR-05, MF-3   A window holds off a ReadShared (killed at least once), two
                                               remote stores and a local store until the SC, which succeeds.
                                               Then all 32 threads take one lock four times each, within the
                                               bound, 128 acquisitions in all.
``top_load_store_load_miss_c2``  DR-06         Load miss, store 5, load: the loads return the old value and 5.
``top_amo_vs_snoop_c2``          DR-07         Six AMOs on an M line against a remote ReadUnique broadcast
                                               while one is in flight: every result is visible to core 1 (a
                                               later load returns 6).
``top_store_vs_clean_c2``        DR-07, model  Stores stream to an M line while another core cleans it (swept
                                               over 0 to 14). No store is lost, memory holds the commit-point
                                               value, and stores perform on both sides of the commit.
``l1_store_vs_snoop_window``     DR-07, model  A store in S2 at T+3 of a ReadShared replays and performs after
                                               the commit.
``top_store_error_fence_c2``     DR-08         A dropped store's next fence answers ``RSP_ERROR`` and the one
                                               after ``RSP_OKAY``.
``top_self_clean_full_wb_c2``    DR-09, model  A cbo.clean of an own M line while four WriteBacks wait for
                                               held AXI writes commits, responds after the writes resume, and
                                               memory then holds the line.
``coh_unit``                     DR-09, DR-01, Supply-busy kill, kill from commit to install, victim given to
                                 DR-04         a unique request, and a store merged after the grant or into a
                                               snarfing entry (E install performs it, S install goes on as an
                                               Upgrade with the same source tag).
``top_poison_c2``                DR-10         With ``top_poison_c8``. Poisoned words written back and read
                                               again answer ``RSP_POISON``. A poisoned LR sets no reservation,
                                               so its SC answers 1.
``l1_accept_rate``               DR-11         With ``top_perf_accept_c2`` and ``top_perf_accept_c8``. 0.9
                                               accesses a cycle or more (see "Targets").
``top_perf_stream_c8``           DR-14         The response channel busy target, with every thread keeping
                                               more misses than MSHRs, so the bound also shows freed MSHRs
                                               going to the oldest waiting miss.
``fabric``                       DR-13, SR-3   Arbitration phases, aging, ID exhaustion, BackInvalidate
                                               priority and the grant bounds.
``fabric_mem_queue``             DR-14         A full memory-side queue of BackInvalidates for 4,000 cycles:
                                               at least one pair of adjacent grants, none longer than
                                               ``MemGrantRun``, at most ``MemGrantRun`` in every
                                               ``MemGrantSpan`` cycles and at least that rate while the queue
                                               is full (seed 5: 2,496 grants, 1,144 adjacent).
``fabric_mem_collide``           MQ-1          BackInvalidates and L1 requests on four lines for 20,000
                                               cycles, with memory-side grants beside an L1 request to their
                                               line, then a reset while a head's grant is seen and next is
                                               queued, after which a request is granted within three cycles.
``fabric_fairness``              DF-1          Agent 3 is granted within the held bound while seven L1s
                                               contend for 12 lines with six in ten broadcasts killed.
``top_cbo_l2_c2``                SR-1          With ``top_cbo_dma_c2``. Clean, flush and inval by the holder
                                               and the other core on lines dirty in an L1 or the memory side.
                                               Memory holds the latest value with BRESP before the response,
                                               and after a DMA write the next loads return the new data.
``top_lr_spin_c2``               SR-2          A core spinning on LR/SC kills a remote store, which commits
                                               within ``LRSC_WINDOW + 2 (7 + 5 (NumCores - 1)) + 8`` cycles of
                                               the first kill, and the spin goes on after it.
``top_amo_row_c2``               SR-4, model   AMOs on word 0 and stores to word 1 of one row: word 0 ends
                                               eight higher, and a store waits while an AMO holds the row.
``top_rcsc_order_c2``            SR-5          Store buffering with rl writes and aq reads on two lines held S
                                               by both cores never returns both old values, over 32 rounds.
``l1_starvation``                SR-6          Fill, copy-out and line-buffer responses under a stream of load
                                               hits are served within their bounds.
``top_rule3_supply_kill_c2``     MF-1, model   A store under a snoop killed only for a busy supply entry that
                                               frees before T+3 replays, and no store is lost.
``top_upgrade_after_victim_c2``  MF-2, model   An LR's Upgrade cancels the other core's unordered victim and
                                               installs M, and a later read returns the latest data.
``l1_clean_refetch``             kill rule 1   After a remote CleanInvalid takes the L1's M line with its
                                               beats held, a store's ReadUnique is killed until the
                                               completion, and loads return the stored data. ``l1_random_s8``
                                               reaches it too.
``l1_local_order``               local order   Older ready stores of a thread are answered first, every wait
                                               stays within ``LocalRspBound`` (271), and at least 20 register
                                               loads pass a ready store while a younger one is ready (519 on
                                               seed 1, longest wait 33 cycles).
``l1_upgrade_hit``               Upgrade hit   Loads to a row of a line waiting for its Upgrade answer within
                                               7 cycles without merging, and an S1 lookup meets the load's own
                                               dropped pass.
``l1_aq_sticky``                 sticky error  After a dropped store an aq store answers OKAY and the next
                                               fence ERROR.
``l1_supply_ecc_log``            supply ECC    A supply of a line with a flipped bit logs one corrected copy
                                               error with the word address.
``l1_amo_drop_rsp``              A2 drop       A remote read swept over the cycles in which AMOs of three
                                               threads reach A2 drops some of them there (8 of 192 on seed 1),
                                               every response field is zero in those cycles, and each AMO
                                               answers once with the word before it. The L1 bench checks the
                                               zero fields in every cycle of its tests, and
                                               ``a_rsp_zero_idle`` of ``tsd_core_port_chk`` in every test.
``l1_amo_drop_sticky``           A2 drop       rl AMOs and rl LRs of a thread with its sticky store error set
                                               are dropped in A2 (6 of each on seed 1) with every field zero,
                                               answer ERROR once with the word they read, and the thread's
                                               next rl AMO answers OKAY.
================================ ============= ===============================================================

Cover-point tests
-----------------

These directed tests reach cover points that the random mixes miss. Each runs in both builds at two
cores, counts the rounds in which its case happened, and fails when there are none. The reference
model checks every answer.

=================================== ==========================================================================
test                                case counted
=================================== ==========================================================================
``top_cover_fill_error_targets_c2`` one to four loads of one failing line, two rounds of each count and kind,
                                    one ReadShared committed and every load ``RSP_ERROR``
``top_cover_forward_older_c2``      a store, a load of its word and a second store 0 to 3 cycles later. The
                                    load returns the first store, and the second store was accepted before the
                                    load answered
``top_cover_window_kills_c2``       each of six commands of core 1 killed by core 0's window, 12 rounds each,
                                    and an SC answering within four cycles of a kill
``top_cover_transient_races_c2``    core 1's cbo.clean, cbo.flush, cbo.inval or cbo.zero and core 0's own CBO
                                    inside core 0's ``LS_COPY_O``, ``LS_COPY_I``, ``LS_UPG_S`` or ``LS_UPG_O``
                                    span (18 combinations), and a CleanShared committing on ``LS_UPG_S`` or
                                    ``LS_UPG_O``
``top_cover_reset_snarf_c2``        a reset 4 to 11 cycles after a read that core 0 snarfed, before any beat
                                    was sent
``top_cover_bypass_same_line_c2``   a load of a stored word 0 or 1 cycles after an AMO or store to its line,
                                    accepted while the older request was open
=================================== ==========================================================================

MSHR merging and loads in transition
------------------------------------

These tests show each merge case through the perform record (``PERF_SRC_LBUF`` marks an MSHR
target), the L1's bus request and answer (``tsd_merge_mon``) and the commits. Each sweeps the
arrival time of the second request and must see its case in at least one round.

============================== ===============================================================================
test                           what it shows
============================== ===============================================================================
``top_merge_full_c2``          four loads of one line are served as four targets, a fifth is no target, and
                               the line is read once
``top_merge_stores_c2``        a store merged into a ReadUnique, or into a ReadShared before its grant, which
                               turns into a ReadUnique of the same MSHR
``top_merge_store_granted_c2`` a store meeting a granted ReadShared on a shared line: the same MSHR commits an
                               Upgrade after the S install, then the store performs
``top_merge_order_c2``         three loads of two threads are targets of one MSHR, thread 0's targets perform
                               in its order, and its last load returns its own store
``top_merge_snarf_c2``         two or more loads complete from snarfed beats, memory read once
``top_random_merge_c2_s1``     With ``top_random_merge_c2_s2`` and ``top_random_merge_c8``. Random mixes on a
                               few hot lines, reporting targets, requests turned unique and snarfs. An MSHR
                               must serve two targets (and an L1 snarf at eight cores). Every top-level run
                               fails an MSHR with more than four targets
``l1_random_merge_s1``         With ``l1_random_merge_s2``. The L1 bench on four lines with slow memory and
                               remote traffic, with line-buffer performs and ReadShared turned unique
``top_transit_hit_c2``         a load to a line waiting for its Upgrade from S or O, or to a line whose supply
                               copy is held by bank traffic, answers in exactly 3 cycles
``pipe_transit``               a load to a line with an Upgrade waiting answers in 3 cycles. A load of a dirty
                               victim being copied out finds it in the writeback buffer, answers only after
                               the entry is freed within the copy-out's starvation bound (13 cycles) plus 7 of
                               WriteBack, and within a reference miss plus 4 cycles, with the victim's data
============================== ===============================================================================

The L1 bench accepts a kill for a busy supply entry only where the specification allows it: the
line is O or M, and the entry is busy from an owner answer until that transaction is killed or its
last beat is taken (with four cycles of slack). A victim's supply and a WriteBack never make the
entry busy.

Atomics and cache-block operations
----------------------------------

The reference model follows every LR from its perform event to the SC that uses it. An SC must fail
when its thread has no LR before it, the last LR was to another line, an older SC of the thread to
the line came between, or another thread wrote the line or another agent committed an invalidating
command on it after the LR. An SC must succeed when it directly follows its LR at the same address,
was accepted within half the window after the LR's response, and no window block can have been in
force. Every other SC may go either way, because evictions of clean lines are not visible at the
ports. A failed SC answers 1 and leaves no perform event. An SC that must fail must also fail
without a bus request: while no other request of its core on the line is outstanding, its core
commits or is killed on no ReadShared, ReadUnique, Upgrade or MakeUnique of the line between the
SC's acceptance and its answer.

An AMO is one read and one write at its perform event, checked against the latest store and the AMO
function. A clean or flush answers only after a CleanShared or CleanInvalid of its core committed,
and memory then holds the line as it stood at that commit unless a later write committed. A clean,
flush or inval does not commit while an older store of its thread to the line is buffered, and a
cbo.zero does not perform before one. After a MakeInvalid the line holds what memory holds. No
request of a thread is accepted while an older fence, aq or rl operation waits, and an aq or rl
operation performs only after the thread's older rl stores.

``tsd_atomics_chk`` asserts that a reservation is on the line of the thread's last LR or gone
(``a_resv_last_lr``), that a window block clears after another agent's commit on its line
(``a_block_commit``) or the end of its replayed request (``a_block_replay_end``), that an atomic
target answers from A2 two cycles after A1 (``a_mshr_answers``), and that a window opens only for
the thread's last accepted request other than an SC or fence, found from the port
(``a_window_youngest``). The unit tests ``amo_lr_replace`` and ``amo_block_end`` count the LRs that
set no reservation while an older one stood (9) and the blocks cleared by a target that ended
without a write (3). ``tsd_mshr_file_chk`` asserts that an atomic joins only a ReadShared,
ReadUnique or Upgrade entry (``a_atomic_merge_read``), turns a waiting ReadShared unique
(``a_atomic_merge_turns``), runs only on a line buffer that installs writable
(``a_atomic_writable``) and one at a time (``a_one_atomic_target``, ``a_result_expected``), that an
entry stopping for an Upgrade holds a store or atomic target (``a_rearm_upgrade``), and that an S
install holds none (``a_no_write_in_s``). Of these, ``a_atomic_writable`` and
``a_atomic_merge_turns`` were seen to fire on one-line faults in ``top_random_atomics_contend_c8``.
The others have not been shown to fire on a fault.

The thread BFMs add AMOs of all nine functions at 4 and 8 bytes with random aq and rl, LR and SC in
random pairs, LR followed at once by its SC, each CBO, rl stores and aq loads, also on failing
lines. With ``+lock_pct`` a share of the mix runs lock loops, and the final check compares each
lock's counter with its acquisitions.

======================================== =====================================================================
test                                     mix or case
======================================== =====================================================================
``top_random_atomics_c2``                With ``top_random_atomics_c8``. Atomics and lock loops with random
                                         AXI latency and backpressure
``top_random_amo_lrsc_c2``               With ``top_random_amo_lrsc_c8``. The same without CBOs (``+cbo=0``)
``top_random_atomics_errors_c2``         the same with 5 percent of requests on failing lines
``top_random_atomics_errors_c2_seed107`` two LRs of one thread as MSHR targets, the second reaching A1 as the
                                         first one's window kills a snoop. It sets its reservation without a
                                         window, and no block stays behind
``top_random_atomics_errors_c2_seed109`` With ``top_random_atomics_errors_c2_seed111`` and
                                         ``top_random_atomics_c2_seed102``. A store after another core's
                                         cbo.clean of a line held E, which answers shared, keeps E and may
                                         then be written
``top_random_atomics_c8_seed114``        With ``top_random_atomics_contend_c8_seed112``,
                                         ``top_random_atomics_contend_c8_seed114`` and
                                         ``top_random_atomics_contend_c8_seed115``. A CBO on a line every L1
                                         contends for replays without a wait under other L1s' snoops. The
                                         bound monitor fails it past 56 installs if the replay ends its claim
``top_random_c8_s2_seed101``             With ``top_random_c8_s2_seed103``. A read-slot reservation ends when
                                         its MSHR completes from another L1's read
``top_reset_mid_atomics_c2``             three resets under the mix with lock loops
``top_random_atomics_contend_c8``        80 percent of requests on four shared lines with lock loops. Longest
                                         response 2,258 cycles for an AXI latency of 84, against a bound of
                                         32,777,879 (``make test-one``)
``top_amo_functions_c2``                 each AMO function on a doubleword and each word half, three operand
                                         pairs, on local and remote lines, plain, rl and aq
``top_amo_drop_rsp_c8``                  With ``top_amo_drop_rsp_l2_c8`` and ``top_amo_drop_rsp_l2_c2``.
                                         Threads 0 to 2 of every core keep an AMOADD of one word outstanding
                                         and thread 3 a load of it, in 16 episodes with random start delays.
                                         A2 passes dropped for a snoop must occur (131, 127 and 15 cycles),
                                         and the word must end 576 higher per core
``top_lrsc_timeout_c2``                  with ``LRSC_WINDOW`` at 16, 64 and 128, a remote store commits no
                                         earlier than the window after the LR (less 2) and no later than two
                                         retry walks and 8 cycles more, a window of 64 or more kills it first,
                                         and the late SC fails
``top_lr_passed_c2``                     an LR passed by a younger load of its thread sets its reservation
                                         without a window, the remote store is not killed after the LR's
                                         answer, and every SC fails
``top_cbo_c2``                           clean keeps the line, flush writes back, inval drops a dirty copy,
                                         zero reads nothing. Clean and flush answer after BRESP
``top_own_cbo_resv_c2``                  With ``top_own_cbo_resv_l2_c2``. LR, CBO, SC on one line: after flush
                                         or inval the SC fails with no bus traffic, after clean it succeeds
                                         (eight failures and four successes required)
``top_clean_stays_clean_c2``             With ``top_clean_stays_clean_l2_c2``. A core cleans its own M or O
                                         line, which reaches AXI once and is not written back at eviction
                                         unless stored again
``top_release_after_error_c2``           With ``top_release_after_error_l2_c2``. An rl store after a dropped
                                         store answers ``RSP_ERROR``, writes its data and leaves the next
                                         fence ``RSP_OKAY``
======================================== =====================================================================

Targets
-------

====================================== =============================================== =======================
target                                 test                                            pass
====================================== =============================================== =======================
L1 hit latency                         ``l1_hit_latency``, ``l1_hit_under_miss``       3 cycles
L1 accept rate                         ``top_perf_accept_c2``, ``top_perf_accept_c8``, 0.9 a cycle or more on
                                       ``top_perf_accept_l2_c2``,                      every L1
                                       ``top_perf_accept_l2_c8`` (seed 1),
                                       ``top_perf_accept_l2_c8_s2`` (seed 2)
response channel busy                  ``top_perf_stream_c8``                          85 percent or more
channel busy, cold L2                  ``top_perf_stream_l2_c8``                       85 percent or more
channel busy, victims held in L1s      ``top_perf_stream_binv_l2_c8``                  85 percent or more
L2 hit latency                         ``top_hit_latency_l2_c2``                       20 cycles or fewer
response-time bound                    every top-level test, ``top_contend_c8``        ``response_bound``
====================================== =============================================== =======================

In ``top_perf_stream_l2_c8`` each thread's stream starts 1024 / threads lines after the previous
one's, so the streams fall in different L2 sets. ``top_perf_stream_binv_l2_c8`` measures after
17,408 lines have been streamed in, so every L2 set is full and every L1 set holds clean stream
lines. It requires at least 0.9 clean-eviction notices per committed L1 read in the window and at
most 0.1 BackInvalidate commits per AXI read. The L1s hold 4,096 lines, four ways of an L2 set on
average, so a miss finds a way without presence unless about a dozen notices of its set were
dropped. The L2 monitors print the memory-side grants, those right after
another, and per bank the MSHRs busy, their mean life and the kills by cause.
``top_hit_latency_l2_c2`` loads a line pushed out of its L1 and still in the L2, with no AXI read
of the line during the load. The results are in the README ("Measured results").

Response-time bound
-------------------

Every top-level test checks every response against ``response_bound`` for the number of L1s, the
slowest AXI answer of the run, the window length and the build, fails a request that waits for more
than 56 installs or joins the MSHR waiter order twice, and fails a stretch without a free ID longer
than ``H + 1`` cycles or a request whose wait holds more than ``F`` of them.

========================== ===================================================================================
tests                      what they show
========================== ===================================================================================
``top_bound_install_c8``   With ``top_bound_retry_c8``, ``top_bound_mshr_c8`` and their ``_l2_c8`` forms. Each
                           L1 wait happens and stays within its own bound: install waits, re-waits, claims and
                           passes held off a claimed line, own kills and retries behind other grants (at most
                           11 grants ahead of a waiting entry), MSHR waits (at most 24 MSHRs ahead of a
                           waiter). Waiters passed over are printed, not required
``top_bound_chain_c2``     With ``top_bound_chain_c8`` and their ``_l2`` forms. Read misses in two threads of
                           every core while the other two work on one hot line at a time. Refusals after an
                           install wait and install waits after a refusal are required, kept claims only
                           printed
``top_hot_line_c8``        With ``top_hot_line_l2_c8``. Every thread runs 40 stores and AMOs on one line. A
                           fabric monitor counts the rounds each request loses from its first kill to its
                           commit, and fails more than ``2 (N - 1)``
``fabric`` (``exhaust``)   With ``top_id_wait_c8`` and ``top_id_full_c8``. The fabric waits with all 64 IDs
                           busy. ``top_id_wait_c8`` stores 48 lines of one set per thread against a 300-cycle
                           memory and needs more IDs in use than the 32 read slots. ``top_id_full_c8``
                           requires all 64 busy at once and reaches 58 on seeds 1 to 4, a known failure
                           ("Known issues")
``top_mem_wait_c8``        With ``top_mem_wait_l2_c8``. Streams of read misses against a 300-cycle memory, so
                           the read slots or L2 MSHRs run out, with at least one kill, hold, take and hand-on,
                           and one held request killed with a slot free for older held reservations
``top_mem_wait_write_c8``  every thread cleans 8 dirty lines at once with 300-cycle write responses, the same
                           for the write slots
``top_mem_wait_shared_c8`` With ``top_mem_wait_shared_l2_c8``. The same lines streamed from the same thread of
                           every core, so reserved reads snarf, with at least one reservation ended at a later
                           broadcast and one kill of another request of an L1 holding a reservation
``top_mem_wait_store_c8``  With ``top_mem_wait_store_l2_c8``. Stores in place of the shared loads, with at
                           least one request killed again after taking a slot while recorded and a later kill
                           of its L1 behind it
``mem_port_s1``            With ``mem_port_s7``. The memory port's ``slot_reservation`` phase with ``R`` for
                           its retry gap, and ``slot_reservation_left``, which drops a fifth of the killed
                           reads and requires a reservation ended that way
``slot_rsv``               a reserved request returning in the last cycle before expiry keeps its reservation,
                           and the recorded request behind it gets it at the commit
========================== ===================================================================================

The memory-wait monitor fails a reservation held longer than ``R`` plus the kill rounds of its
request and the commit, more than 11 reservations of the own L1 passing one request, and a
reservation taken while an older killed request of the L1 is recorded. With the seeds of the test
list (``make test-one``, seed 3 for ``top_bound_retry_c8`` and seed 1 for the others) the L1 waits
of all L1s together were these:

============================== ======= ====== =========== ============ ====== ==============
test                           install claims refusals    install      claims most installs
                               waits          after an    waits after  kept   by one request
                                              install     a refusal
                                              wait
============================== ======= ====== =========== ============ ====== ==============
``top_bound_install_c8``       2,807   2,427  0           0            1,086  4
``top_bound_install_l2_c8``    2,815   2,434  0           0            1,114  3
``top_bound_retry_c8``         2,054   2,019  0           0            894    6
``top_bound_chain_c2``         70      67     6           8            15     2
``top_bound_chain_c8``         361     353    83          12           145    2
``top_bound_chain_l2_c2``      86      76     20          7            30     2
``top_bound_chain_l2_c8``      314     313    66          22           134    2
============================== ======= ====== =========== ============ ====== ==============

No request of these runs joined the MSHR waiter order twice. The memory-side waits (``make
test-one``, seed 1) were these, with ``B`` computed for the run's ``L`` (reservations ended without
a commit in parentheses):

============================== ===== ============ ======== =========== ====== ========= ============
test                           ``L`` reservations handed   longest     ``R``  longest   ``B``
                                     taken        on       reservation        response
============================== ===== ============ ======== =========== ====== ========= ============
``top_mem_wait_c8``            333   388          292      351         711    2,599     35,527,088
``top_mem_wait_shared_c8``     324   256 (144)    152      314         702    1,623     35,427,719
``top_mem_wait_store_c8``      320   464          369      450         698    1,433     35,383,555
``top_mem_wait_l2_c8``         333   671          158      354         3,440  1,583     160,243,052
``top_mem_wait_shared_l2_c8``  324   254 (237)    22       382         3,422  978       160,137,095
``top_mem_wait_store_l2_c8``   319   629          229      654         3,412  1,526     160,078,230
``top_mem_wait_write_c8``      1,271 118 (write)  102      329         1,649  2,680     45,883,546
============================== ===== ============ ======== =========== ====== ========= ============

A reservation handed on is timed from its hand-on. At most 5 reservations of the own L1 passed one
waiting request in the bus-only tests and 2 in the L2 build, against the 11 that ``K`` counts. In
``top_mem_wait_store_c8`` 15 requests were killed for want of a slot again after they had taken one
while recorded, and 14 of them had a later kill of their L1 behind them
(``top_mem_wait_store_l2_c8`` 5 and 1, the write test 1 and 1). Held requests left a free slot or
MSHR to older held reservations of other L1s 96 times in ``top_mem_wait_c8``, 450 times in
``top_mem_wait_l2_c8`` and 19 times in the write test.

L2 bank
-------

``dv/unit/l2/tb_l2_bank.sv`` tests ``tsd_l2_bank`` (bank 1) alone, written from the specification's
"Shared L2" and the interface's L2 bank table. The bench plays the fabric (one broadcast a cycle,
no two transactions to one line in the window, IDs reused two cycles after they free, beats from
T+6), four L1s that keep their own holder, owner and dirty state and answer shared, owner and kill,
and an AXI memory with random latency, backpressure, per-line errors and RUSER poison. Expected
data comes from the bench's own record of every line. A probe transaction, which its own L1 kills,
shows the bank's kill bit without side effects. Every test ends by writing back every dirty L1 line
and cleaning every line out of the bank, after which AXI memory must equal the record.

===================== ========================================================================================
test                  what it shows
===================== ========================================================================================
``l2_bank_directed``  the 256-cycle sweep killing only the bank's lines, beat 0 of an unloaded hit at T+5,
                      eight AXI reads with the ninth miss killed, BackInvalidates within 40 cycles overlapping
                      the read, WriteBack, clean of an L2-dirty line, CBOs with an owner completing after
                      BRESP, MakeInvalid, MakeUnique, Upgrade, fill errors on either beat not installed, RUSER
                      poison kept, a write error in the completion, and a read hit after a CleanShared whose
                      owner then dropped the line
``l2_bank_random_s1`` With ``l2_bank_random_s2``. Four L1s with 300 random transactions each on three crowded
                      sets, 20 percent BackInvalidates and 5 percent of reads killed by an L1. Inclusion holds
                      and no beats are sent for a read with an owner
``l2_bank_reset``     random traffic reset three times, every read missing after each sweep
``l2_bank_walk_s1``   With ``l2_bank_walk_s2``. Clean, flush and invalidate walks against the walk table:
                      BackInvalidates and AXI writes exactly as the table says, one done pulse no sooner than
                      4,096 cycles with no write open, retries on ways held by misses, kills of reads of lines
                      held by a flush, one corrected-word log for a flipped bit over a clean, walks under
                      random traffic, and two resets in mid-walk
===================== ========================================================================================

The walk checker (``tsd_l2_walk_chk``) asserts that the walk issues only into free tag-read slots
and never during the sweep, that positions are decided in order and each once, that a position is
decided in every 8,192 cycles with a free slot, and that the done pulse comes once, after all 4,096
positions, with no walk MSHR busy and no AXI write open. Each was seen to fire on a one-line fault
in ``l2_bank_walk_s1``: ``a_walk_done_writes`` when the done pulse no longer waits for the walk's
MSHRs (because the tests leave an L2-dirty line in the last set), ``a_walk_monotonic`` when a retry
no longer rewinds, ``a_walk_slot`` when the walk issues into used slots, and ``a_walk_progress`` at
cycle 13,214 when one pass always retries, long before the bench's own time-out at 61,812.

L2 presence
-----------

Each test below shows its case on the bus (the commit's notice and snarf fields, the
BackInvalidate broadcasts and their cycles) and fails when the case is not reached, besides
checking data. A line that leaves the L2 with no BackInvalidate while an L1 holds it fails the
round, because a check load of the line then reads AXI. The inclusion checker
(``tsd_inclusion_l2_chk``) checks in every L2-build test that no presence bit is clear for an L1
that holds the line, and ``tsd_l1_notice_chk`` checks the notice and the snarf wire in every test.

================================ ============================================================================
test                             what it shows
================================ ============================================================================
``fabric_notice``                every commit, killed or not, carries the granted request's notice and the
                                 snarf answer of every L1 but the requester
``l1_notice``                    a clean eviction's notice on three killed grants and on the commit, and no
                                 notice for a dirty victim
``l1_notice_clear``              a new miss on the notice line before the grant clears the notice
``l1_notice_window``             a new miss on the notice line replays while the notice's request is in the
                                 window and commits after it (PR-1)
``l1_notice_cbo``                a cbo.inval, a cbo.clean and a cbo.flush of the notice line each take an
                                 MSHR of their own and finish while the miss, killed at every commit, still
                                 carries the notice, which then commits once with the miss. The test ends
                                 with the three CBOs of a dirty line
``l1_snarf_wire``                the snarf wire set on a killed and on a committed ReadShared, with exactly
                                 one snarf
``l2_bank_presence_s1``          With ``l2_bank_presence_s2``. Every row of the event table, the incoming
                                 presence kept in the MSHR until the fill, a queued clear cancelled by the
                                 L1's own read and by its snarf (PR-2), one notice of five dropped on a full
                                 queue with its bit left set, a notice on an MSHR's victim and on a line
                                 being filled (PR-3), the victim preference, a miss behind an older hit in
                                 its set leaving the only empty way alone (PR-4), and a flush walk with no
                                 BackInvalidate for a line without presence
``top_presence_notice_l2_c2``    With ``top_presence_notice_l2_c8``. A clean line pushed out of an L1 is
                                 later evicted from the L2 with no BackInvalidate, and a line still held is
                                 back-invalidated. Four rounds
``top_pr1_refetch_l2_c2``        L1 c misses X again 0 to 11 cycles after the first kill of Y, whose commit
                                 carries the notice of X, both before Y's grant and in its window. No notice
                                 of X commits after c took X again, c still hits X, and misses into X's L2
                                 set back-invalidate X in c. 24 rounds
``top_pr2_snarf_l2_c2``          With ``top_pr2_snarf_l2_c8``. c misses X again 5 to 11 cycles after its miss
                                 on Y, whose commit carries the notice of X, and d reads X 6 to 13 cycles
                                 after that, so d's ReadShared of X commits with c's snarf bit set. After d
                                 drops X, misses into X's set back-invalidate X in c. 32 rounds, 16 of which
                                 count on seed 1. The bus does not show whether c's clear was still queued
                                 at the snarf, so the cancel itself is shown only by
                                 ``l2_bank_presence_s1``
``top_pr3_fill_l2_c2``           c's ReadShared of M misses in a full L2 set, the BackInvalidate of a line
                                 of d commits between M's commit and its last beat, and a later eviction of
                                 M back-invalidates c. Four rounds
``top_pr4_pipeline_l2_c2``       e's ReadShared of V hits one to three commits before c's miss in the same
                                 set. The miss back-invalidates a line of c, never V, and a later eviction
                                 of V back-invalidates e. 16 rounds
``top_cbo_notice_c8``            a cbo.inval completes on the notice of a miss killed while a cbo.flush waits
``top_cbo_notice_l2_c8``         the same in the L2 build, the cases counted by ``tsd_cbo_notice_mon``
``top_cbo_notice_l2_c2``         the same in the L2 build at two cores
``top_perf_stream_binv_l2_c8``   the response channel target with every L1 set full of clean lines (see
                                 "Targets")
================================ ============================================================================

Registers
---------

The register tests take every offset, field, reset value and access type from ``sw/tsd_regs.h``.
``dv/tb/tsd_regs_dpi.c`` includes the header, builds the list of registers of the build from
``TSD_REGS_TABLE``, ``TSD_LOG_TABLE`` and ``tsd_log_present``, and hands rows and constants to the
testbench through DPI-C (``dv/tb/tsd_regs_dpi_pkg.sv``). A constant the table lacks stops the run
and a macro the header drops stops the build.

``top_register_map_c2`` and ``top_register_map_c8`` and their L2-build twins check the reset value
of every register (``HWCFG`` from the build), ``PSLVERR`` and zero data at every other byte offset
of the window for reads and for writes at every unlisted or unaligned offset, each register's
access types with four data patterns and six strobe patterns (never writing a W1S bit or
``INJ_CTRL.ARM`` as one), reserved bits, ``PRDATA`` zero on writes, and every ``PSLVERR`` case of
``INJ_CTRL`` and ``MAINT_CTRL``, with an idle invalidate of L1 0 ending in ``DONE``, the class and
the interrupt. ``top_registers_c2`` and ``top_registers_c8`` check the capture of fill errors, a
dropped store and write errors (a DECERR line that cbo.zero takes and an eviction writes back)
through the summary registers.

ECC and error logs
------------------

Errors are injected only through ``INJ_CTRL``, never by reaching into a RAM model.

======================= ======================================================================================
test                    what it shows
======================= ======================================================================================
``top_ecc_c2``          With ``top_ecc_c8``, ``top_ecc_l2_c2`` and ``top_ecc_l2_c8``. Single flips at data and
                        check-bit positions of an L1: ``INJ_STATUS`` names target and set, the next load is
                        corrected and logged (kind, ``PIPE``, syndrome, word address, counts, summary), two
                        more loads log nothing, and the line leaves equal to the model without WUSER. Double
                        flips answer ``RSP_POISON``, are logged, go out with WUSER, come back through RUSER,
                        and a whole-word store clears them. In the L2 build the same per bank, on an L2 hit
                        (``PIPE``) and on a flipped WriteBack evicted to memory (``COPY``)
``top_err_saturate_c2`` With ``top_err_saturate_c8`` and twins. 65,596 loads of a poisoned word: ``UNCORR`` of
                        L1 0 stops at 0xFFFF, ``OVERFLOW`` set, first capture kept (syndrome 0xFF),
                        ``ERR_COUNT`` counting on, each field clearing alone
``top_cbo_poison_c2``   With ``top_cbo_poison_l2_c2``. A CBO never answers ``RSP_POISON``: 12 rounds with a
                        CBO whose MSHR held a poisoned fill, four cleaning a line with a poisoned word (WUSER
                        set at memory in the bus-only build)
======================= ======================================================================================

``irq_o`` is read at the port with each class pending and enabled and after the status write, for
every class (``top_ecc_*``, ``top_registers_*``, ``top_register_map_*``, ``top_maint_*``). For the
two ECC classes, also checked with the enable clear, ``irq_o`` must change exactly one cycle after
the enable or clear write. ``top_poison_*`` does not read the logs. ``CORR`` saturation, the L2
logs' saturation and ``ERR_COUNT`` saturation (2^32 errors) are not tested.

Maintenance
-----------

============================ =================================================================================
test                         what it shows
============================ =================================================================================
``top_maint_c2``             With ``top_maint_c8`` and their L2-build twins. Every operation of the build
                             under random traffic (clean and flush of one L1, one line, everything and the L2,
                             then invalidate at each scope under loads, the model told of the possible loss),
                             each ending within 50,000 cycles with ``DONE``, the class and the interrupt. With
                             traffic stopped, a clean and a flush of everything leave AXI memory equal to the
                             model, and sampled lines then read memory
``top_maint_traffic_c2``     With ``top_maint_traffic_c8`` and twins. The same, and at ``DONE`` of a clean or
                             flush of everything under traffic no byte of memory older than at the start,
                             leaving out and counting lines whose dirty data may have moved between L1s. A
                             line operation under traffic leaves memory as the line stood at its commit
``top_maint_reset_c2``       With ``top_maint_reset_c8`` and twins. Three resets during a flush,
                             ``MAINT_STATUS`` and ``irq_o`` zero from the first cycle after, then a clean runs
                             to its end
``top_maint_ops_c2``         With ``top_maint_ops_c8`` and twins. Clean, flush and invalidate at every scope
                             without traffic on lines dirty in the target L1, another L1 and the L2 alone. The
                             holder's next load stays in its L1, hits the L2 or reads memory as required, and
                             after an invalidate reads the value memory held before the discarded stores
``l1_walk_rate``             whole-L1 walks of an idle L1 issue 512 positions without a gap and end within 516
                             cycles of the start
``l1_walk_dropped_intent``   a flush and an invalidate walk past a way held by a window: walk passes decide
                             behind a dropped intent (35 in each walk, none replayed), each walk ends within
                             ``LRSC_WINDOW + 516`` cycles (644 with the window at 128), and the lines miss
                             after
``top_maint_stream_c2``      With ``top_maint_stream_c8``. A clean of L1 0 with 64 dirty lines under a
                             read-miss stream on every thread. ``tsd_walk_mon`` requires a stay of the walk in
                             the MSHR waiter order with another pass taking an MSHR meanwhile, at most 24 such
                             MSHRs per stay, no stay longer than ``P``, and memory equal to the model
``top_maint_miss_behind_c2`` a core miss in S1 while a walk pass of its set takes an MSHR (4 times on seed 1).
                             ``a_cbo_line_kept`` asserts in every run that a miss never evicts the line of a
                             CBO that took an MSHR in the cycle before
``top_maint_stale_tag_c2``   With ``top_maint_stale_tag_l2_c2``. A clean of L1 0 held at way 1 by a window
                             while invalid way 3 still names the same line, so every rewind meets both passes
                             (330 meetings on seed 1). Without the own-way rule the clean does not end within
                             4,000 cycles
``top_walk_idle_c2``         With ``top_walk_idle_inval_c2``. A flush or invalidate of an idle L1 whose walked
                             set holds three shared lines while core 1 touches the fourth at 24 delays, each
                             ending within 2,000 cycles with a snoop committing meanwhile
============================ =================================================================================

Under the stream the walks took 8,633 and 16,292 cycles, with 43 and 47 MSHR waits, the longest 164
and 322 cycles and at most 14 and 13 MSHRs taken by others in one wait (``top_maint_stream_c2`` and
``_c8``, seeds of the test list). A pass of the walk waited for an MSHR in every cycle, and
positions took about 17 and 32 cycles because they replay for an MSHR and for fills to their set.

The walker checker (``tsd_l1_maint_chk``) asserts that a walk pass hands on only the line of its
own way (``a_walk_own_way``) and the walk's progress (``a_walk_progress``), and
``tsd_l1_walk_hold_chk`` the hold rules of the specification's "Maintenance" section. With walk
passes published as pending row writes and hitting any way of their set that holds their tag,
``a_walk_progress`` fired in ``top_maint_l2_c8`` at cycle 20,219, before the test's own time-out at
59,127. The second fault alone fired ``a_walk_own_way`` 22 times while the test passed, and the
first alone fired nothing. With the own-way rule taken out, ``top_maint_stale_tag_c2`` fires
``a_walk_held_by_walk`` and ``a_walk_held_idle`` before its time-out. ``+walk_streak`` reports
every walk that replays on one position 300 times in a row.

Reset
-----

``top_reset_mid_c2``, ``top_reset_mid_c8``, ``l1_reset_s1``, ``l1_reset_s2`` and ``pipe_reset_s1``
reset the design under traffic with requests in every phase, check that no port accepts a transfer
during reset, and issue an access in the first cycle after reset.

``top_reset_sweep_c2`` and ``top_reset_sweep_c8`` and their L2-build twins reset three times under
traffic and offer a load on every thread from the cycle after the reset is asserted. The readies
must rise exactly in cycle 1 (bus-only build) or 256 (L2 build), each core must take its first load
then, served from an MSHR line buffer because every line is I, and an APB read of ``ID`` offered
from the release must end no earlier.

``top_reset_binv_l2_c8`` resets the L2 build while BackInvalidates wait in the memory-side queue.
In each of three rounds all threads load and store 768 new lines in eight L2 sets, so every further
miss evicts by BackInvalidate, and the reset comes at the first falling edge at which both queue
entries hold one (after 200 to 600 cycles, or after 1,500 more with one entry). It fails if nothing
is queued within 20,000 cycles, checks as ``top_reset_mid_c2`` does, and requires new BackInvalidates
after the rounds.

The top-level bench checks in every cycle of every reset, in the simulator and under Verilator,
that no thread ready, core response, AXI valid, R or B ready, or APB ready is high. The tests wait
for the edges of the reset and never its level, because a level wait made Verilator miss the
synchronizer's asynchronous clear.

Assertions against RTL faults
-----------------------------

Each hazard rule has a concurrent assertion in ``tsd_tag_pipe_chk``, seen to fire on a one-line
fault that removes the rule:

==== ======================================================== ============================ ==================================
rule fault                                                    test                         fired
==== ======================================================== ============================ ==================================
1    a pass whose S1 read falls in a snoop write's decision   ``pipe_random_s1``           ``a_rule2_changed``, then
     cycle no longer replays                                                               ``a_rule1_snoop_wins``
2    a fill state write in a pass's S1 cycle no longer        ``pipe_random_s1``           ``a_rule2_changed``
     replays the pass
3    the snoop window no longer replays a changing pass       ``l1_store_vs_snoop_window`` ``a_rule3_window``, data check
4    the S2 to S1 bypass removed                              ``l1_same_set``              ``a_rule4_state_bypass``,
                                                                                           ``a_rule4_tag_bypass``
5    S0 no longer blocks a row with a drain write in S1       ``pipe_hot_s1``              ``a_rule5_pending_row``, data
                                                                                           checks
==== ======================================================== ============================ ==================================

In the rule 1 and 2 runs only the assertions failed. ``a_rule1_snoop_wins`` checks in every run
that a pass write and a snoop write never meet on one line. The copy-out half of rule 5 was not
faulted.

Each top-level checker fired on a one-line fault in ``top_random_c2_s1``: the load-value check when
one bit of the S2 load word is flipped, the single-writer check when an E line survives an
invalidating snoop, the same-line order check when the core port ignores same-line dependencies,
the one-response check when a responded queue entry is never freed, and the response bound and then
the watchdog when the bus port never presents an MSHR request. The end-of-test check for requests
that never got a response was not reached by any of these faults, because an earlier check ended
the run first. Removing the same-line condition from the acceptance-cycle bypass was caught by no
test, because S2 replays such a load anyway, and ``top_cover_bypass_same_line_c2`` shows that the
case occurs.

``tsd_l1_write_chk`` asserts that an L1 orders no second WriteBack, or CleanShared or CleanInvalid
with data, of a line until the first is acknowledged (``a_one_write_per_line``). It fires in
``top_maint_reset_c2`` without the two guards named in "Known issues". The inclusion checkers
(``tsd_inclusion_l1_chk``, ``tsd_inclusion_l2_chk``) run in every L2-build test and assert that an
L1 line entering a data state is valid with in-L1 set in its bank or held by a bank MSHR
(``a_taken_present``), that no L1 holds a line two cycles after the bank drops it or clears in-L1
(``a_dropped_absent``), and that a released MSHR line is marked if an L1 holds it
(``a_released_present``). They fire in ``top_random_l2_c2_s1`` when the lookup clears in-L1 at a
read hit. ``tsd_l2_load_mon`` and ``tsd_l2_bank_mon`` print the BackInvalidates and memory-side
grants and, per bank, the lookups, kills, misses and misses whose victim was marked in an L1.

These port-level tests, in both builds at two cores, count the rounds of their case and fail when
there are none:

======================= ======================================================================================
test                    what it shows
======================= ======================================================================================
``top_lr_lost_c2``      an LR of line B while thread 1 stores to B leaves the SC of line A failing
``top_window_cbo_c2``   a window replays another thread's CBO, and later LR/SC pairs still succeed
``top_supply_log_c2``   a flipped word supplied to core 1 is corrected or poisoned and logged with origin
                        ``COPY`` and the full word address
``top_aq_sticky_c2``    after a dropped store, aq, plain and cbo.clean operations answer OKAY and rl
                        operations ERROR
``top_upgrade_load_c2`` a load behind a store's Upgrade answers within 7 cycles
======================= ======================================================================================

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

``make coverage`` builds every bench under Verilator with line and branch coverage of ``rtl/`` (the
macro models and checkers left out) and the cover points, runs each test with its seed, and merges
the passing runs with a census of each build, ``tsd_top`` built once and never clocked, so code
that no test reaches still counts. Every variable starts from a random value
(``+verilator+rand+reset+2``). A reset already low at time zero gives the flops no edge, so the
benches that check their ports in that cycle drive the reset high and then low before the first
edge. A run whose log holds an error line fails even when its summary is clean. The report
(``build/cov/report.txt``) gives lines and branches per file, unit and in total, the exclusions of
``dv/coverage_exclusions.txt`` with their reasons (none is excluded), every cover point with its
count, and a summary naming every unhit point not listed and every listed point hit. The unhit
lines and branches are in ``build/cov/uncovered.txt``.

The run fails on a bench that does not build, a census that does not run, a failing test that is
not a known failure, a test of ``dv/coverage/known_failures.list`` (Verilator-only failures) that
passes or fails on another check, a report missing a section, an exclusion whose text is gone, a
cover point never hit that ``dv/coverage/known_uncovered.list`` does not name or a named point that
was hit, and line or branch coverage under 90 percent. While "Known issues" names ``make coverage``
under "Targets not met", such a shortfall is printed and the run goes on.

``make coverage-ci`` runs the 47 tests of ``dv/coverage/ci_tests.list``, chosen to hit every line,
branch and cover point that the two-core and unit tests hit, most points in two tests. A point that
only other tests reach is listed with its reason in ``dv/coverage/ci_uncovered.list``, and a run
that hits a listed point fails. After an RTL change a point no longer hit is mended by adding a
test to the list or by listing the point. The figures are in the README ("Measured results"). A
test that passes in the simulator and fails under Verilator is a fault until it is explained.
Verilator places coverage points only on procedural statements and on the arms of ``if``, ``case``
and ``?:``, so the figures cover about 4,200 of the 13,800 lines of RTL.

Elaboration
-----------

``make elab`` elaborates both builds at five and eight cores and fails on a latch, a combinational
loop, an undriven or multiply driven net, and on every warning that an unknown value may reach an
``if``, a two-state type or a write index, unless the tools folder's list of accepted warnings
names it by code, file and line with its reason here. The list is empty: every such warning in
the install claims was mended at its source, where the install's valid now qualifies the line
compares, and ``a_idle_install`` with the formal task ``idle`` checks that an invalid install
changes no claim.

Formal verification
-------------------

SymbiYosys proves properties of the bus fabric, the memory port, the L1 bus port, the install
claims and the slot reservations, each wrapped in a harness under ``formal/`` that drives its
inputs freely within the bus and AXI4 rules. Every property also exists as a concurrent assertion
in the design's bound checker, which runs in every simulation. ``make formal`` runs the 27 tasks of
the first table, the tasks of each design in parallel (``FORMAL_JOBS``), and ``make formal-full``
those of the second outside CI. ``formal/run.sh`` passes a proof only on a k-induction proof, a
bounded task only at its stated depth without a failure, and a cover task only when every cover is
reached. A failed or undecided proof, a missing solver, a task error, a missing log and a task
still running after ``FORMAL_TIMEOUT`` (1,800 s, or 5,400 s for the full set) fail the run.

The fabric runs with two L1s and the memory side (3-bit lines, 8-bit data), its grant bounds also
with three L1s (2-bit lines, 1-bit data), and the memory side follows its queue rules. A
grant-bound task watches one requester, chosen at reset, that holds its request until the grant,
lets every other agent act freely, and checks only the bound. The one-line task adds the rule that
an agent kills every broadcast of a line while its own data transaction on it is in progress.
Whether the L1s keep that rule is checked only by ``a_one_data_txn_per_line`` in simulation: with
the MSHR's own-request kill and the CBO way rule both taken out of the L1, ``top_maint_c2`` and
``top_random_atomics_c2`` fail on it, and with either alone they pass. The memory port runs with at
most eight transactions in flight, and its progress is proved stage by stage (``tsd_mem_port_chk``,
``tsd_slot_rsv_chk``, ``tsd_mem_send_chk``, and ``tsd_axi_ready_chk`` in the L2 build). With the
take rule changed to ignore held slots, ``mem_port_s1`` fails on ``a_rsv_rd_kept`` and ``reserve``
in its induction step. The L1 bus port runs at full size with free requests and a grant of the
request presented two cycles before, at most once every three cycles, and its register invariants
are also assertions of ``tsd_l1_bus_port_chk``.

The install claim harness (claims) wraps ``tsd_mshr_claims`` and ``tsd_mshr_waiters`` and stands in
for the pipeline and MSHR file under five assumptions that the neighbours keep: a request keeps its
line until it merges, allocates or finishes (A1), a line has at most one live MSHR (A2), a pass
merges only into an MSHR that is not a CBO's, not serving and not full (A3), a pass allocates only
a free MSHR and only with no waiter recorded or as the oldest (A4), and an MSHR installs only once
serving, a second time only as the Upgrade after an ``LS_UPG_S`` fill (A5). ``returns`` and
``reach`` add H1, which no unit keeps: every holder comes back within its claim with a result that
needs the line, and a second install comes at least 8 cycles after the first. The reduced size has
6 requests, two MSHRs, two lines, a 6-cycle claim and a 4-cycle pass-over, without the walk, so the
argument allows 12 installs before a claim and 8 as a holder. ``waiters_full`` runs the waiter
order with all 24 requests. A request whose claim ends early is not checked from then on.
``tsd_mshr_claims_chk`` asserts the install order and hand-out in every simulation
(``a_order_total``, ``a_install_oldest``, ``a_kept_apart``), and that a replaying holder is kept
unless held behind an older request or waiting for the store buffer (``a_replay_kept``). ``idle``
proves two copies of ``tsd_mshr_claims`` equal while no install is valid.

The slot reservation harness (slots) wraps ``tsd_slot_rsv`` with a pool of two slots (three with
three L1s), the memory port's take rule or the L2 bank's (``order_l2``), two L1s with three tags
each, a hold after 2 cycles and an idle limit of 7, and checks the design against its own kill and
hold orders. ``live`` watches one request with a hold after 1 cycle, slots freed within 3 cycles
and retries within 5, and requires the hand-on within 30 cycles. A trace of 40 cycles holds such a
wait only when the request is first killed within 10 cycles, which the covers reach by step 8.
Induction was not tried for ``live``.

============================== =========== ================== ================================================
task                           design      result             property
============================== =========== ================== ================================================
``safety``                     fabric      proved             commits four cycles after their broadcast, in
                                           (k-induction)      broadcast order; no two transactions to one line
                                                              in the window; at most one grant a cycle, no L1
                                                              in the two cycles after its grant, the memory
                                                              side at most twice in a row; an ID granted only
                                                              while free and freed once; a line's beats back
                                                              to back
``one_line``                   fabric      proved             no data transaction to a line while another is
                                           (k-induction)      in progress
``retry``, ``retry_three_ci``  fabric      bounded: 30 cycles a killed requester broadcast within K + 7 + 5
                                           with two L1s, 27   (NumCores - 1 + B) + F
                                           with three
``progress_two``               fabric      bounded: 30 cycles (with ``progress_two_mem_ci``,
                                           with two L1s, 20   ``progress_three_mem_ci``) a held request
                                           with the memory    broadcast within P + 6 + 5 (NumCores - 1 + B) +
                                           side, 20 with      F, a memory-side request within P + 6 + 5
                                           three L1s and the  NumCores + F
                                           memory side
``reach``                      fabric      reached within 14  commit, killed retry, both beats, aged grant,
                                           cycles             adjacent memory-side grants, a grant beside an
                                                              L1 request to its line, a commit under a
                                                              line-order record
``line_order``                 fabric      bounded: 30        no other L1 commits twice on a recorded line
                                           cycles, three L1s, while the record lasts
                                           two lines
``line_order_reach``           fabric      reached within 17  a kill by the line order and a commit on a
                                           cycles             recorded line
``safety``                     memory port proved             AXI requests held with stable payload, burst
                                           (k-induction)      shape, snoop answers at T+3 without shared or
                                                              owner
``bmc``                        memory port bounded, 15 cycles no AXI ID used twice, two beats per read, one
                                                              completion per write
``progress``                   memory port proved             responses refused at most three cycles running,
                                           (k-induction)      beat reservations equal to beats on their way, a
                                                              queued line started whenever two output entries
                                                              are free
``reserve``                    memory port proved             held slots only for their requesters, a held
                                           (k-induction)      requester not killed while older ones leave a
                                                              slot, no more slots held than reservations
``reach``                      memory port reached within 18  a whole read, a whole write and its
                                           cycles             acknowledgment
``order``                      L1 bus port proved             no other entry of the L1 granted twice while an
                                           (k-induction,      entry asks
                                           depth 4)
``reach``                      L1 bus port reached within 7   a second grant of the L1 while an entry waits
                                           cycles
``claims``                     claims      proved             install order strict and total, at most 4
                                           (k-induction,      holders per MSHR with running limits, no holder
                                           depth 8)           also kept
``waiters``, ``waiters_full``  claims      proved             one stay in the MSHR waiter order, and the MSHRs
                                           (k-induction,      others take with the older waiters at most the
                                           depth 8 with 6     other waiters
                                           requests, depth 4
                                           with 24)
``free``, ``returns`` (H1)     claims      proved             a request keeping its claim waits for at most 12
                                           (k-induction,      installs before it and 8 as a holder, 6 requests
                                           depth 4)
``reach``                      claims      reached within 12  a claim after 3 installs, an install wait as a
                                           cycles             holder, a waiter overtaken twice
``idle``                       claims      proved             no term of an invalid install reaches a register
                                           (k-induction,      or output
                                           depth 2)
``order``, ``order_l2``        slots       proved             hand-on only to the oldest waiting request, each
                                           (k-induction,      passed at most once per older request, a held
                                           depth 6), two L1s  requester killed only while older held ones need
                                           and three tags     every free slot
``reach``                      slots       reached within 17  a take with nothing passed, a hand-on to the
                                           cycles             second oldest, a reservation ended without a
                                                              commit, a held request killed with a slot free,
                                                              a requester back in its last idle cycle
============================== =========== ================== ================================================

============================== =========== ================== ================================================
task (``make formal-full``)    design      result             property
============================== =========== ================== ================================================
``retry_three``                fabric      bounded, 30 cycles a killed requester within its bound, three L1s
``progress_two_mem``           fabric      bounded, 30 cycles a held request within its bound, two L1s and the
                                                              memory side
``progress_three_mem``         fabric      stated depth 29,   a held request within its bound, three L1s and
                                           the last run       the memory side
                                           stopped at 27
``hold_three``                 slots       proved             the hold order with three L1s, two tags and
                                           (k-induction,      three slots
                                           depth 6)
``live``, ``live_left``        slots       bounded, 40 cycles a recorded request handed the reservation within
                                                              30 cycles, also with every other request free to
                                                              end without a commit
``live_reach``                 slots       reached within its a wait of 10 cycles and a hand-on to a request
                                           depth of 20        that was passed
============================== =========== ================== ================================================

A bounded result holds only for traces of that many cycles from reset, so a trace of D cycles holds
a whole violating wait only if the watched request starts within the first D - W - 2 cycles, where
W is its bound. With two L1s the held bound is 11 cycles for an L1 and 16 for the memory side, and
with three L1s 16 and 21. The CI depths therefore cover L1 requests that start within the first 7
cycles with two L1s and the first 2 with three, and memory-side requests within the first 2 cycles
with two L1s. The memory side with three L1s is covered only by ``make formal-full``, whose stated
depth of 29 covers the first 11 cycles for an L1 and 6 for the memory side (9 and 4 at the 27
cycles reached). The retry bound with three L1s is 17 cycles from the kill, and the first kill
comes at cycle 7, so ``retry_three_ci`` covers the kills of cycles 7 and 8 and ``retry_three``
those up to cycle 11. At the memory port, 15 cycles reach one complete read and one write
acknowledgment, so its end-to-end properties rest on simulation.

Mutation testing
----------------

``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn with ``shuf`` from a fixed random source
by ``dv/mutants/draw.sh``, each with the operator that made it and the test that must catch it.
``make mutants`` applies each to a copy of the tree and runs its test. A fault counts as caught
only when the test fails on a check or the cycle watchdog, never on a build error or a wall-clock
time-out. The atomics unit's row runs against ``top_lr_spin_c2``. Rows ``m41`` to ``m51`` were
written by hand with the operator of the draw that fits their line: ``m41`` on the end of a
reservation left without a commit, ``m42`` to ``m45`` on the lines that keep an install claim
through a refusal and a waiter's place through every replay, ``m46`` to ``m48`` on the memory
side's kill and hold orders, ``m49`` on the age compare of the fabric's line order, ``m50`` on
the line that keeps a claim through a replay without a wait and ``m51`` on the clearing of the
core response fields while their valid is low. ``m52`` removes the reset-level gate of those
fields at the top. The result is in the README ("Measured results").

