Design review
=============

The plan was reviewed before design work, and the fixed plan a second time. The protocol
models, the design work and a review of the memory-side queue found further faults. Every
accepted finding is fixed in the specification and covered by the tests or model runs named
below, which are all in the suite.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 10 26 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A retried ReadShared is broadcast while another cache has the beats of its ReadUnique
       but not its install, so memory supplies stale data.
     - critical
     - An MSHR kills every request to its line from its commit until its install.
     - ``l1_dr01``, ``coh_unit``, models with ``FIX_DR01`` off
   * - DR-02
     - A buffered store drains after a younger AMO, LR, SC or cbo.zero to its line.
     - critical
     - These wait for the thread's older store-buffer entries on their line.
     - ``top_amo_after_store_c2``
   * - DR-03
     - A release AMO performs while an older load of its thread still misses.
     - critical
     - An rl operation waits for every older response and store perform.
     - ``top_release_after_miss_c2``
   * - DR-04
     - A store merges into a granted ReadShared and turns it unique, giving two owners.
     - critical
     - The request changes only before the grant. An S fill installs ``LS_UPG_S`` and goes on
       as an Upgrade.
     - ``l1_merge``, ``top_store_after_grant_c2``, ``top_merge_store_granted_c2``, models with
       ``FIX_DR04`` off
   * - DR-05
     - A ReadShared passes an LR window, and the SC fails every time.
     - serious
     - The window kills every snoop that would change the line's state.
     - ``top_lrsc_window_c8``, models with ``FIX_DR05`` off
   * - DR-06
     - Two loads around a buffered store merge into one MSHR and read the same value.
     - critical
     - A load that matches its own buffered bytes on a missing line replays until they merge.
     - ``pipe_directed``, ``top_load_store_load_miss_c2``
   * - DR-07
     - An AMO's write lands after a snoop commit has copied the line out and invalidated it.
     - critical
     - A data-writing pass counts as a change under rule 3 until its write lands.
     - ``top_amo_vs_snoop_c2``, models with ``FIX_DR07`` off
   * - DR-08
     - A store to a DECERR region is lost or retried for ever.
     - serious
     - The store is dropped and logged, and the thread's next fence or release answers ERROR.
     - ``l1_fill_error``, ``top_store_error_fence_c2``
   * - DR-09
     - Every ID is held by a ReadUnique whose owner must supply while its writeback buffer is
       full, so nothing moves.
     - critical
     - A fifth writeback entry serves supplies only, and a busy supplier kills.
     - ``coh_unit``, protocol model with ``FIX_DR09`` off
   * - DR-10
     - A poisoned word written back over AXI reads back as OKAY.
     - serious
     - Poison travels on WUSER and RUSER, one bit per 64-bit word.
     - ``top_poison_c2``, ``top_poison_c8``
   * - DR-11
     - Fills and copy-outs in S0 slots limit acceptance to about 0.86 a cycle.
     - serious
     - Side-port users take no S0 slot, and a miss without an MSHR waits for a wakeup.
     - ``l1_accept_rate``, ``top_perf_accept_c2``, ``top_perf_accept_c8``
   * - DR-12
     - The S2 store path is about 3.1 ns.
     - serious
     - S1 selects the way, S2 corrects and forwards, S3 merges, encodes and writes.
     - ``make synth``
   * - DR-13
     - One arbitration cycle is about 2.7 ns.
     - serious
     - Two registered arbitration cycles, A1 and A2.
     - ``make synth``, ``fabric``
   * - DR-14
     - Dataless transactions and write acknowledgments on the beats leave read data two thirds
       of the channel.
     - serious
     - Dataless transactions complete at the commit, and BackInvalidate overlaps the AXI read.
     - ``top_perf_stream_c8``
   * - DR-15
     - A 128 x 108 tag copy would be a single-port macro.
     - not accepted
     - Each copy uses two 1R1W 128 x 64 register-file macros.
     - ``lib_ram``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 10 26 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - In the L2 build a clean or flush completes with dirty data in the L2.
     - serious
     - Clean and flush write dirty data to AXI and complete after BRESP. Flush and inval remove
       the L2 copy.
     - ``top_cbo_l2_c2``
   * - SR-2
     - An LR spin reopens its window, so a killed snoop never gets through.
     - serious
     - No new window opens on the line until the killed request or write has completed.
     - ``top_lr_spin_c2``
   * - SR-3
     - Aged L1 requests hold off the L2's BackInvalidate.
     - serious
     - BackInvalidate wins over every L1 request.
     - ``fabric``
   * - SR-4
     - A pass to another word of an AMO's row merges the old AMO word back.
     - critical
     - Rule 5 holds the AMO's whole row until its write lands.
     - ``top_amo_row_c2``, pipeline model with ``FIX_AMO_ROW`` off
   * - SR-5
     - Two aq or rl operations of one thread perform out of order.
     - serious
     - An aq or rl operation waits for every older one of its thread.
     - ``top_rcsc_order_c2``
   * - SR-6
     - Side-port users can starve under a stream of hits.
     - serious
     - At 8 cycles of waiting S0 leaves one slot empty.
     - ``l1_starvation``, the response-time monitor

Model findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 10 26 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - MF-1
     - A store goes ahead because the snoop in the window is killed for a busy supply entry,
       which frees before T+3.
     - critical
     - Rule 3 ignores only kills latched at T+1, never the supply-busy kill.
     - ``top_rule3_supply_kill_c2``, protocol model
   * - MF-2
     - An LR Upgrade cancels another cache's dirty victim and installs E over stale memory.
     - critical
     - An Upgrade always installs M.
     - ``top_upgrade_after_victim_c2``, protocol model
   * - MF-3
     - Another thread's store clears the reservation but leaves the window open.
     - serious
     - Other local threads' writes to the line replay during the window.
     - ``top_lrsc_window_c8``, pipeline model

Findings during design
----------------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 10 26 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DF-1
     - With more than two L1s a request loses every A2 cycle to aged requesters.
     - serious
     - Every requester that A2 passes over ages, and aged requesters go oldest first.
     - ``fabric_fairness``, the fabric checker, the held-bound proof
   * - DF-2
     - Buffers aligned on large powers of two map to one L2 set and bank.
     - serious
     - The bank and set indexes fold tag bits into the line-address bits by XOR.
     - ``top_perf_accept_l2_c8``, ``top_perf_accept_l2_c8_s2``, the inclusion checkers
   * - DF-3
     - An L2 MSHR reservation expired before its killed requester could return.
     - bound violated
     - Reservations expire after 2,047 cycles in an L2 bank and 511 in the memory port.
     - ``l2_bank_rsv_return``, ``l2_bank_rsv_return_240``, ``top_mem_wait_c8``,
       ``top_mem_wait_l2_c8``
   * - DF-4
     - A reservation whose requester then hit stayed until it expired.
     - performance
     - Any unkilled commit of the reserved request ends its reservation.
     - ``l2_bank_rsv_stale``
   * - DF-5
     - A reserved read that snarfed never came back and held its slot.
     - bound violated
     - A reservation also ends on the listed broadcasts and commits of its L1 and line.
     - ``top_reset_sweep_c8_s3``
   * - DF-6
     - ``K`` had no kill rounds for the other reservations of the own L1.
     - bound violated
     - ``K`` adds ``N`` rounds for each of the other 7 reservations.
     - ``top_reset_sweep_c8``
   * - DF-7
     - A ReadShared of another agent ended a reservation, and a snarfed request kept one.
     - bound violated
     - The reservation ends when its L1 broadcasts the tag on other business or another entry
       twice.
     - ``top_mem_wait_shared_c8``, ``top_mem_wait_shared_l2_c8``, ``mem_port_s1``
   * - DF-8
     - A freed reservation went to the first later kill, so an MSHR could take it twice.
     - bound violated
     - Kills are recorded in order per L1, and a freed reservation goes to the oldest.
     - ``top_mem_wait_c8``, ``top_mem_wait_l2_c8``, mutant ``m46``
   * - DF-9
     - A recorded request killed again by another agent lost its place.
     - bound violated
     - A recorded request keeps its place until it commits unkilled.
     - ``top_mem_wait_store_c8``, ``top_mem_wait_store_l2_c8``, mutant ``m47``
   * - DF-10
     - Held requests of other L1s could take every freed slot.
     - bound not shown
     - Held reservations take slots in the order of their holds.
     - ``top_mem_wait_c8``, ``top_mem_wait_l2_c8``, ``mem_port_s1``, mutant ``m48``
   * - DF-11
     - A request on a hot line lost 23 kill rounds against ``N = 8``.
     - bound violated
     - The fabric's line order, and a kill-round term of ``2 (N - 1)``.
     - ``top_hot_line_c8``, ``top_hot_line_l2_c8``, fabric tests, ``line_order``
   * - DF-12
     - An install passed over a request whose pass had come back early.
     - bound violated
     - Every request of the install order on the line is a waiter.
     - ``a_install_oldest``, the ``claims`` task
   * - DF-13
     - A CBO on a contended line lost its claim at nearly every install.
     - bound violated
     - A holder keeps its claim through every replay, with two exceptions.
     - ``top_random_atomics_c8_seed114``, ``top_random_atomics_contend_c8_seed114`` and
       ``_seed115``, ``a_replay_kept``, mutant ``m50``
   * - DF-14
     - A reserved request broadcast in the cycle its reservation expires overwrote the
       hand-on.
     - bound violated
     - A requester broadcast in that cycle keeps the reservation.
     - the ``order`` task, ``slot_rsv``
   * - DF-15
     - One install can serve a single waiter, so 2 installs before a claim was too few.
     - bound violated
     - ``I = 48`` and ``J = 8``.
     - ``free`` and ``returns``, the bound monitor
   * - DF-16
     - A holder whose claim lapsed kept its place and took a claim at every later install.
     - bound violated
     - Such a holder rejoins the install order as the youngest.
     - ``free``, ``returns``, ``a_install_oldest``

Memory-side request queue
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 7 35 10 26 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - MQ-1
     - An L1 request to the line of a granted memory-side head seemed able to follow it.
     - not a fault
     - None. A1 matches every request against the A2 copies.
     - the fabric safety proof, ``a_same_line``, ``fabric_mem_collide``
   * - MQ-2
     - Three documents stated the grant spacing differently.
     - low
     - An L1 is never granted in the two cycles after its grant. The memory side is exempt.
     - ``a_grant_spacing``, the fabric proof
