Design review
=============

The plan was reviewed before design work by reviewers who had not written it. They worked
concrete cases through it and reported only faults they could show. A second review checked
the fixed plan, and the protocol models then found three more faults. Every accepted finding
is fixed in the specification and covered by a test or a model run. Tests marked "planned" are
in :doc:`test_plan` but not yet in the suite, and stand in the known-issues list until they
pass.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A's ReadUnique has its beats but not its install when B's retried ReadShared is
       broadcast. A answers neither owner nor kill, memory supplies stale data, and B installs
       a copy beside A's M.
     - critical
     - An MSHR kills every request to its line from its commit, or the commit it snarfs, until
       its install. Rule 3 ignores snoops the cache kills itself.
     - ``l1_dr01``, ``coh_unit``, both models with ``FIX_DR01`` off
   * - DR-02
     - A buffered store to X drains after a younger AMO to X of the same thread and
       overwrites its result. Same for LR, SC and cbo.zero.
     - critical
     - AMO, LR, SC and CBO wait for the thread's older store-buffer entries on their line.
     - ``top_amo_after_store_c2``
   * - DR-03
     - A release AMO performs while an older load of its thread still misses, so another core
       can acquire and write before that load binds.
     - critical
     - An rl operation waits for every older request's response and every older store's
       perform.
     - ``top_release_after_miss_c2``
   * - DR-04
     - A store merges into a granted ReadShared and turns it unique. The ReadShared commits
       with an owner that keeps O, and the MSHR installs M: two owners. A snarfing MSHR has the
       same hole.
     - critical
     - The request changes only before the grant. A later store, AMO, LR or SC joins the MSHR
       as a target and waits for the fill. If the fill installs S, the MSHR installs
       ``LS_UPG_S`` and goes on as an Upgrade, which performs that target and the ones behind.
     - ``l1_merge``, ``top_store_after_grant_c2``, ``top_merge_store_granted_c2`` (failing, see
       the known issues), both models with ``FIX_DR04`` off
   * - DR-05
     - During an LR window a plain ReadShared is not killed, the line drops to S, aged
       ReadUniques beat the SC's Upgrade, and the SC fails every time.
     - serious
     - The window kills every snoop that would change the line's state, ReadShared included.
     - ``top_lrsc_window_c8``, both models with ``FIX_DR05`` off
   * - DR-06
     - Two loads of one thread around a buffered store merge into one pending MSHR and read
       the same value; one is wrong.
     - critical
     - A load that matches its own buffered bytes on a missing or pending line replays until
       those entries have merged. Forwarding takes only older bytes.
     - ``pipe_directed``, ``top_load_store_load_miss_c2``
   * - DR-07
     - An AMO on an M line is in S2 when a ReadUnique is in the window. The commit copies the
       line out and invalidates, and the AMO's write lands in a line no longer held.
     - critical
     - A data-writing pass counts as a change under rule 3 until its write lands, and a
       copy-out or supply waits for writes pending to its line.
     - ``top_amo_vs_snoop_c2``, both models with ``FIX_DR07`` off
   * - DR-08
     - A store to a DECERR region is acknowledged, its fill fails, and the store is lost
       silently or retried for ever, so the next fence never responds.
     - serious
     - The store target is dropped and logged, and a sticky per-thread flag makes the next
       fence or release answer ERROR.
     - ``l1_fill_error``, ``top_store_error_fence_c2``
   * - DR-09
     - Every ID is held by a committed ReadUnique whose owner must supply, and every writeback
       buffer is full of unordered victims that need IDs. Nothing moves.
     - critical
     - A fifth writeback entry serves supplies only. A cache that would supply while it is
       busy kills.
     - ``coh_unit`` (supply entry busy), protocol model with ``FIX_DR09`` off at one ID
   * - DR-10
     - A poisoned word is written back over AXI, which has no poison signal, and read back as
       OKAY.
     - serious
     - Poison travels on WUSER and RUSER, one bit per 64-bit word.
     - ``top_poison_c2``, ``top_poison_c8``
   * - DR-11
     - With fills and copy-outs taking S0 slots, acceptance tops out near 0.86 per cycle.
     - serious
     - Target service, fill writes, copy-outs and supplies take no S0 slot; a miss without an
       MSHR waits for a wakeup.
     - ``l1_accept_rate``, ``top_perf_accept_c2``, ``top_perf_accept_c8``
   * - DR-12
     - The S2 store path (select, syndrome, correct, merge, encode) is about 3.1 ns against
       2.5 ns.
     - serious
     - S1 selects the way, S2 corrects and forwards, S3 merges, encodes and writes.
     - synthesis timing run
   * - DR-13
     - One arbitration cycle at the ordering point is about 2.7 ns.
     - serious
     - Two registered cycles: match matrix in A1, masked aged round robin in A2.
     - synthesis timing run, ``fabric``
   * - DR-14
     - If dataless transactions and write acknowledgments take beats, read data is at most two
       thirds of the channel in the L2 build.
     - serious
     - Dataless transactions complete at the commit; acknowledgments use the completion
       channel; BackInvalidate overlaps the AXI read.
     - ``top_perf_stream_c8``
   * - DR-15
     - A 128 x 108 tag copy would become a single-port macro and lose the snoop read port.
     - not accepted
     - The wrapper maps each copy onto two 1R1W 128 x 64 register-file macros, so both ports
       remain.
     - ``lib_ram``

Tests named here that need LR, SC, AMO or cache-block operations exist and fail until those
features are wired into the L1, and the known-issues list names them.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - In the L2 build a cbo.clean or cbo.flush completes while dirty data still sits in the
       L2, and a flush or inval leaves the L2 copy.
     - serious
     - Clean and flush write dirty L1 or L2 data to AXI and complete after BRESP; flush and
       inval remove the L2 copy first.
     - ``top_cbo_l2_c2`` (planned, L2 build)
   * - SR-2
     - A thread spinning on LR opens a new window every time, so a snoop the window killed
       never gets through.
     - serious
     - After a window has killed a snoop or replayed a write, no new window opens on the line
       until that request or write has completed.
     - ``top_lr_spin_c2``
   * - SR-3
     - Aged L1 requests win over the L2's BackInvalidate, which holds an L2 miss and its MSHR.
     - serious
     - BackInvalidate wins arbitration over every L1 request.
     - ``fabric`` (BackInvalidate bound)
   * - SR-4
     - A pass to another word of an AMO's row reads the row before the AMO's write, which
       lands after S3, and merges the old AMO word back.
     - critical
     - Rule 5 holds the AMO's whole row until its write has landed.
     - ``top_amo_row_c2``, pipeline model with ``FIX_AMO_ROW`` off
   * - SR-5
     - Two aq or rl operations of one thread perform out of order, which breaks RCsc order.
     - serious
     - An aq or rl operation also waits for every older aq or rl operation of its thread.
     - ``top_rcsc_order_c2``
   * - SR-6
     - Under a stream of hits a line-buffer response, fill write, copy-out or supply can wait
       for ever, so no response bound holds.
     - serious
     - A wait counter per waiter; at 8 cycles S0 leaves one slot empty for it. The bound is in
       the specification.
     - ``l1_starvation``, response-time monitor in every top-level test

Model findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - MF-1
     - A store on an M line goes ahead because the snoop in the window is killed for a busy
       supply entry. The entry frees before T+3, the snoop commits and copies the line out,
       and the store lands in a line no longer held.
     - critical
     - Kills from MSHRs, copybacks, ordered victims and windows are latched at T+1. Rule 3
       ignores only those; the supply-busy kill is decided at T+3 and never ignored.
     - ``top_rule3_supply_kill_c2``, protocol model
   * - MF-2
     - An LR Upgrade from S cancels a dirty victim in another cache and installs E. Memory
       still holds the old data and a later read returns it.
     - critical
     - An Upgrade always installs M.
     - ``top_upgrade_after_victim_c2``, protocol model
   * - MF-3
     - Another thread's store to a line with an open LR/SC window clears the reservation and
       leaves the window open.
     - serious
     - Other local threads' stores, AMOs and CBOs to the line replay during the window.
     - ``top_lrsc_window_c8``, pipeline model

Findings during design
----------------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DF-1
     - With more than two L1s, a request that is neither blocked nor aged loses every A2 cycle
       to aged requesters, and a requester that is killed again and again stays aged and is
       taken first, so the request can wait without bound. With eight L1s the fabric
       testbench saw a wait of 99 cycles against the held bound of 41.
     - serious
     - Every requester that A2 passes over ages, blocked or not, and aged requesters are taken
       oldest first with no preference for retries, so every other requester is served ahead
       of a waiting request at most once. The specification derives the bound from this.
     - ``fabric_fairness``, the fabric checker's held bound, formal held bound with two and
       three L1s (the arbiter before the fix fails it at step 18)
   * - DF-2
     - Per-thread buffers aligned on large powers of two all map to one L2 set and bank when
       the bank and set come straight from the low line-address bits. In the eight-core accept
       test, 32 threads whose warm lines sit 4,096 lines apart and whose misses start 2^20
       lines apart overflow the 16 ways, BackInvalidates take lines that the L1s still use
       (1,777 of 1,828, and 399 of those lines were read again), and one bank's MSHRs take
       every miss at a time. The L1s then accept 0.79 to 0.89 requests per cycle.
     - serious
     - The bank and set indexes fold the tag into the low line-address bits by XOR (shared L2
       section of the specification). Only tag bits enter the folds, so a way's line is
       rebuilt from its tag, set and bank. Inclusion is asserted in every L2-build test: a
       line that an L1 holds is valid and marked in-L1 in its L2 bank, or its bank's MSHR is
       filling it.
     - ``top_perf_accept_l2_c8``, ``top_perf_accept_l2_c8_s2``, the inclusion checker
       (``tsd_inclusion_l1_chk``, ``tsd_inclusion_l2_chk``) in every L2-build test
   * - DF-3
     - An L2 MSHR reservation was dropped 255 cycles after its requester was last broadcast,
       while the response-time bound lets a killed requester's next broadcast come up to
       ``5 + G`` cycles after its kill (1,242 with eight L1s in the L2 build). A requester
       that returned after 300 cycles found its reservation gone and was killed again while
       the other L1s held all eight MSHRs of the bank. The memory port's limit of 255 equalled
       its ``5 + G`` with no margin.
     - bound violated
     - A reservation is dropped after 2,047 cycles without its requester in an L2 bank and 511
       in the memory port, both longer than the retry bound of eight L1s.
     - ``l2_bank_rsv_return`` (fails on the old limit), ``l2_bank_rsv_return_240``,
       ``top_mem_wait_c8``, ``top_mem_wait_l2_c8``
   * - DF-4
     - A reservation ended only at a commit that allocated an MSHR. When the reserved
       requester's retry hit a line that another L1 had filled meanwhile, the reservation stayed
       and held an MSHR with no request until it expired, and the L1's next request killed for
       want of an MSHR could not take a reservation.
     - performance
     - Any unkilled commit of the reserved request ends its reservation, with an MSHR or on a
       hit.
     - ``l2_bank_rsv_stale`` (fails on the old rule)
   * - DF-5
     - A read of L1 0 killed for want of a slot in cycle 805 snarfed another L1's ReadShared of
       its line and never came back. Its reservation stayed for up to 511 cycles, held a slot
       from cycle 902, kept the other killed requests of L1 0 from reserving, and in cycle
       1,312 a new miss of the same MSHR to the same line took it over, so its wait measured
       600 cycles against ``R`` of 562.
     - bound violated
     - A reservation also ends when its L1 broadcasts a request that shares only the tag or
       only the line with it, when another agent's ReadShared of its line commits unkilled
       with shared while the reserved request is a ReadShared, and when another agent's
       command other than a ReadShared commits unkilled on the line of a reserved WriteBack.
     - ``top_reset_sweep_c8_s3`` (fails on the old rule)
   * - DF-6
     - A held read reservation of L1 1 found a slot at about 30 broadcasts between cycles
       3,751 and 4,341 and was killed at each commit by another L1's MSHR on the same line.
       ``R`` counted one broadcast after the slot frees, and ``K`` held no kill rounds for
       the other reservations of the own L1.
     - bound violated
     - ``K`` adds ``N`` kill rounds for each of the other 7 reservations, and the reservation
       monitor checks ``R`` plus ``N`` rounds.
     - ``top_reset_sweep_c8`` (seed 2, fails on the old bound with the DF-5 fix)
   * - DF-7
     - A reserved ReadShared that held a store target answered no shared and did not snarf,
       but lost its reservation when another L1's ReadShared of its line committed with
       shared, a restart that ``K`` does not count. A reserved request that did snarf and
       left its MSHR free kept the L1's reservation until the idle limit, and no other killed
       request of that L1 could reserve meanwhile.
     - bound violated
     - Another agent's ReadShared no longer ends a reservation. The memory side ends it when
       its L1 broadcasts the reserved tag on other business or another entry for the second
       time since the reserved request's last broadcast, watching every broadcast of the L1,
       and the broadcast that ends it takes it over when it is killed for want of a slot.
     - ``top_mem_wait_shared_c8``, ``top_mem_wait_shared_l2_c8``, ``mem_port_s1``
       (``slot_reservation_left``)
   * - DF-8
     - A freed reservation went to the L1's first request killed for want of a slot after it
       freed. An MSHR that took the reservation and completed could ask again with a new miss,
       go ahead of a waiting request of its L1 at that request's next grant, and take the
       reservation again, so ``K``, which counts each other MSHR of the L1 once, did not hold.
     - bound violated
     - The memory port and every L2 bank record the requests of each L1 killed for want of a
       slot or MSHR in kill order, hand a freed reservation on to the oldest still waiting, and
       kill every later request of the L1 while an older one waits. ``K`` counts the other 11
       entries of the L1, because WriteBacks and cleans share the write slots and the bank's
       MSHRs. The reservation wait monitor counts the reservations that pass each waiting
       request against that count.
     - ``top_mem_wait_c8``, ``top_mem_wait_l2_c8`` (require a reservation handed on),
       every memory-wait test (pass count), mutant ``m46``
   * - DF-9
     - A recorded request that found a free slot without the reservation left the record. When
       another agent killed it at its commit, its next kill for want of a slot recorded it
       again behind the later kills of its L1, so each of them could pass it a second time
       and ``K`` did not hold for a request with more than one memory-side wait.
     - bound violated
     - A recorded request keeps its place until its transaction commits unkilled or its entry
       is broadcast on other business. While it holds a slot on its way to the commit, a freed
       reservation is not handed on past it, and a kill at the commit lets it wait again in
       its old place. ``K`` counts each other entry of the L1 once over all the waits of a
       request.
     - ``top_mem_wait_store_c8``, ``top_mem_wait_store_l2_c8`` (require a second wait that
       kept its place), mutant ``m47``
   * - DF-10
     - A held requester took any free slot or MSHR, so the held requests of other L1s could
       take every slot that freed while one of them waited. The L2 build's ``R`` assumed that
       they take at most 7 of the 8 MSHRs of a bank that free in one turnover, which was not
       shown, and the bus-only build's count held only for ``L`` up to 361.
     - bound not shown
     - The held reservations of all L1s are ordered by their take, which is the order of their
       holds. A held requester takes a slot or MSHR only while more are free than there are
       older held reservations whose requesters have not yet taken one, so ``R`` needs one
       turnover in both builds. The memory port's checker and formal ``reserve`` task judge a
       held requester's kill against that count.
     - ``top_mem_wait_c8``, ``top_mem_wait_l2_c8`` (require a held request that left a free
       slot to an older one), ``mem_port_s1``, mutant ``m48``
   * - DF-11
     - Eight L1s store to one line. A killed request is presented again only behind the other
       entries of its L1, and after each install the line goes to the first request broadcast,
       so other L1s take the line again and again with new requests. ``top_hot_line_l2_c8``
       (seed 3) saw one request lose 23 rounds, where the bound counted ``N = 8``.
     - bound violated
     - The fabric records each L1's oldest request killed for its line and kills the requests
       of other L1s to that line that hold no older record, WriteBacks and the memory side
       excepted. The kill-round term is ``2 (N - 1)``, because the order does not stop the
       WriteBack with which each L1 that passed the request can hand the line on.
     - ``top_hot_line_c8``, ``top_hot_line_l2_c8``, the fabric unit tests with the order in
       their model, the fabric proof's ``line_order`` task
   * - DF-12
     - An install handed its claims only to the requests recorded as waiting for the
       installing MSHR. A request in the install order whose pass had come back early with
       another result (a hold behind an older request, a window) had left that record, so a
       younger waiter took its claim and it waited for one more install, which the count ``I``
       does not allow. A holder whose pass waited for the install of the same cycle was both
       kept and given the new claim.
     - bound violated
     - Every request of the install order on the installing line is a waiter, and a holder
       that waits for the install of that cycle takes the new claim and is not kept (changed
       by DF-16).
     - ``a_install_oldest`` in every top-level test (fails in every ``top_bound_*`` test on
       the old rule), the ``claims`` task of the install claim proof (fails on
       ``a_kept_apart`` at step 5 on the old rule)
   * - DF-13
     - A cbo.flush of L1 3 on a line that all eight L1s contend for waited for 10 to 13 installs
       against the 9 (``I + J``) of the bound. The CBO took a claim at nearly every install,
       but its pass came back while another L1's snoop was in its window on the line, or wrote
       the line under the pass, and replayed without a wait, which ended the claim. Another
       pass of the L1 then allocated the next MSHR of the line.
     - bound violated
     - A holder keeps its claim through every replay until it merges, allocates or finishes,
       except when it is held behind an older request of its thread or is a load waiting for
       the store buffer to drain to the line.
     - ``top_random_atomics_c8_seed114``, ``top_random_atomics_contend_c8_seed114``,
       ``top_random_atomics_contend_c8_seed115`` (all fail on the old rule with the old count),
       ``a_replay_kept`` in every top-level test, mutant ``m50``
   * - DF-14
     - A reserved request of L1 0 is broadcast in the last cycle before its reservation expires,
       while an older killed request of L1 0 is recorded. The reservation expires and is handed
       to the recorded request, but the broadcast writes its own tag into the reservation in
       the same cycle. The recorded request leaves the record without the reservation and is
       later killed behind the request that came back, which was killed after it.
     - bound violated
     - A requester broadcast in the cycle its reservation would expire keeps the reservation,
       so no hand-on meets a broadcast of the reserved request.
     - the ``order`` task of the slot reservation proof (the old rule fails at step 15 from
       reset), ``slot_rsv`` (fails on ``a_hand_not_seen`` on the old rule)
   * - DF-15
     - Six requests on one line, where the count allowed 2 installs before a claim. A holder
       whose pass is a CBO cannot merge into the MSHR that another holder allocated, a holder
       can come back after that MSHR started to serve, and an MSHR that installs an
       ``LS_UPG_S`` fill installs again for its Upgrade, so one install can serve a single
       waiter and a request waited for 3 installs before its claim.
     - bound violated
     - The counts follow the rules as built: every MSHR allocated on the line after the first
       one waited for is paid for by an older request that left the install order, and each
       MSHR installs at most twice, so ``I = 2 * 24 = 48``. A kept holder waits only for the
       MSHR of its line and those of the 3 other holders, so ``J = 2 * 4 = 8``.
     - ``free`` and ``returns`` of the install claim proof (fail on ``a_install_before`` at
       steps 10 and 11 with the old counts, proved by induction with the new ones), the bound
       monitor in every top-level test
   * - DF-16
     - A holder that let its claim lapse, or gave it up behind an older request of its thread,
       kept its place in the install order and took a claim at every later install of the
       line, while younger requests allocated between those installs, so a request behind it
       waited for any number of installs. An install on a line with a kept holder dropped the
       claims of the installing MSHR's other holders. An install of the same MSHR renewed the
       claim of a holder whose pass came back in that cycle, so it waited for installs as a
       holder without being kept, and new holders could join the line meanwhile.
     - bound violated
     - A holder that stops holding its line without merging, allocating or finishing leaves
       the install order and joins it again as the youngest. The holders of the installing
       MSHR keep their claims and count among the line's holders, and a holder whose pass comes
       back in the install cycle is kept.
     - ``free`` (proved with holders that never come back), ``returns``,
       ``a_install_oldest`` in every top-level test

Memory-side request queue
-------------------------

The change that lets the fabric grant the memory side in adjacent cycles (the memory-side queue
in the bus fabric section of the specification) was reviewed by a reviewer who had no part in
it, from the requirements, the specification and a one-page description of the change.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - MQ-1
     - The queue holds only a BackInvalidate of line X, and an L1 ReadShared of X waits in A2
       beside it. The BackInvalidate wins. If A1 in that cycle matched the L1 request only
       against the memory side's next candidate, which is empty, the L1 request would be
       granted in the next cycle and broadcast while the BackInvalidate is at T+1. The same
       would follow for a second candidate of line X granted right after the head.
     - serious as reported, not a fault
     - None needed. A1 matches every request against the A2 copies, and in the cycle the head
       wins the memory side's A2 copy is the head, so the L1 request is masked in the next
       cycle. The second candidate's copy is in A2 in the cycle it wins, and is matched the
       same way. The specification now says so in the memory-side queue paragraph, which the
       description did not.
     - the fabric safety proof (``make formal``, one transaction per line in the window, proved
       by k-induction), ``a_same_line`` in every simulation, ``fabric_mem_collide``, which
       counts memory-side grants beside an L1 request to their line, alone and as the second
       of two, and two covers of the fabric proof's reach task
   * - MQ-2
     - The specification said that the fabric does not grant an agent in the cycle after its
       grant, the interface masked the agent granted in the previous cycle, and the change
       said that an L1 is not granted in the two cycles after its own grant.
     - low
     - The arbitration text states the rule once: A2 masks an L1 in the cycle its grant is
       seen and A1 drops the copy taken then, so an L1 is never granted in the two cycles after
       its grant. The memory side is exempt. The interface and the throughput text follow it.
     - ``a_grant_spacing`` in the fabric checker, the grant check of the fabric proof
