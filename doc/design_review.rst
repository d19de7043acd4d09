Design review
=============

The plan was reviewed before design work, and the fixed plan a second time. The protocol models,
the design work and a review of the memory-side queue found further faults. Every accepted finding
is fixed in the specification and covered by the tests or model runs named in its row, which are
all in the suite.

First review
------------

===== ============================== =========== ========================== ==============================
id    failing case                   severity    fix                        covered by
===== ============================== =========== ========================== ==============================
DR-01 A retried ReadShared is        critical    An MSHR kills every        ``l1_dr01``, ``coh_unit``,
      broadcast while another cache              request to its line from   models with ``FIX_DR01`` off
      has the beats of its                       its commit until its
      ReadUnique but not its                     install.
      install, so memory supplies
      stale data.
DR-02 A buffered store drains after  critical    These wait for the         ``top_amo_after_store_c2``
      a younger AMO, LR, SC or                   thread's older
      cbo.zero to its line.                      store-buffer entries on
                                                 their line.
DR-03 A release AMO performs while   critical    An rl operation waits for  ``top_release_after_miss_c2``
      an older load of its thread                every older response and
      still misses.                              store perform.
DR-04 A store merges into a granted  critical    The request changes only   ``l1_merge``,
      ReadShared and turns it                    before the grant. An S     ``top_store_after_grant_c2``,
      unique, giving two owners.                 fill installs ``LS_UPG_S`` ``top_merge_store_granted_c2``,
                                                 and goes on as an Upgrade. models with ``FIX_DR04`` off
DR-05 A ReadShared passes an LR      serious     The window kills every     ``top_lrsc_window_c8``, models
      window, and the SC fails every             snoop that would change    with ``FIX_DR05`` off
      time.                                      the line's state.
DR-06 Two loads around a buffered    critical    A load that matches its    ``pipe_directed``,
      store merge into one MSHR and              own buffered bytes on a    ``top_load_store_load_miss_c2``
      read the same value.                       missing line replays until
                                                 they merge.
DR-07 An AMO's write lands after a   critical    A data-writing pass counts ``top_amo_vs_snoop_c2``,
      snoop commit has copied the                as a change under rule 3   models with ``FIX_DR07`` off
      line out and invalidated it.               until its write lands.
DR-08 A store to a DECERR region is  serious     The store is dropped and   ``l1_fill_error``,
      lost or retried for ever.                  logged, and the thread's   ``top_store_error_fence_c2``
                                                 next fence or release
                                                 answers ERROR.
DR-09 Every ID is held by a          critical    A fifth writeback entry    ``coh_unit``, protocol model
      ReadUnique whose owner must                serves supplies only, and  with ``FIX_DR09`` off
      supply while its writeback                 a busy supplier kills.
      buffer is full, so nothing
      moves.
DR-10 A poisoned word written back   serious     Poison travels on WUSER    ``top_poison_c2``,
      over AXI reads back as OKAY.               and RUSER, one bit per     ``top_poison_c8``
                                                 64-bit word.
DR-11 Fills and copy-outs in S0      serious     Side-port users take no S0 ``l1_accept_rate``,
      slots limit acceptance to                  slot, and a miss without   ``top_perf_accept_c2``,
      about 0.86 a cycle.                        an MSHR waits for a        ``top_perf_accept_c8``
                                                 wakeup.
DR-12 The S2 store path is about 3.1 serious     S1 selects the way, S2     ``make synth``
      ns.                                        corrects and forwards, S3
                                                 merges, encodes and
                                                 writes.
DR-13 One arbitration cycle is about serious     Two registered arbitration ``make synth``, ``fabric``
      2.7 ns.                                    cycles, A1 and A2.
DR-14 Dataless transactions and      serious     Dataless transactions      ``top_perf_stream_c8``
      write acknowledgments on the               complete at the commit,
      beats leave read data two                  and BackInvalidate
      thirds of the channel.                     overlaps the AXI read.
DR-15 A 128 x 108 tag copy would be  not         Each copy uses two 1R1W    ``lib_ram``
      a single-port macro.           accepted    128 x 64 register-file
                                                 macros.
===== ============================== =========== ========================== ==============================

Second review
-------------

===== ============================== =========== ========================== ==============================
id    failing case                   severity    fix                        covered by
===== ============================== =========== ========================== ==============================
SR-1  In the L2 build a clean or     serious     Clean and flush write      ``top_cbo_l2_c2``
      flush completes with dirty                 dirty data to AXI and
      data in the L2.                            complete after BRESP.
                                                 Flush and inval remove the
                                                 L2 copy.
SR-2  An LR spin reopens its window, serious     No new window opens on the ``top_lr_spin_c2``
      so a killed snoop never gets               line until the killed
      through.                                   request or write has
                                                 completed.
SR-3  Aged L1 requests hold off the  serious     BackInvalidate wins over   ``fabric``
      L2's BackInvalidate.                       every L1 request.
SR-4  A pass to another word of an   critical    Rule 5 holds the AMO's     ``top_amo_row_c2``, pipeline
      AMO's row merges the old AMO               whole row until its write  model with ``FIX_AMO_ROW`` off
      word back.                                 lands.
SR-5  Two aq or rl operations of one serious     An aq or rl operation      ``top_rcsc_order_c2``
      thread perform out of order.               waits for every older one
                                                 of its thread.
SR-6  Side-port users can starve     serious     At 8 cycles of waiting S0  ``l1_starvation``, the
      under a stream of hits.                    leaves one slot empty.     response-time monitor
===== ============================== =========== ========================== ==============================

Model findings
--------------

===== ============================== =========== ========================== ==============================
id    failing case                   severity    fix                        covered by
===== ============================== =========== ========================== ==============================
MF-1  A store goes ahead because the critical    Rule 3 ignores only kills  ``top_rule3_supply_kill_c2``,
      snoop in the window is killed              latched at T+1, never the  protocol model
      for a busy supply entry, which             supply-busy kill.
      frees before T+3.
MF-2  An LR Upgrade cancels another  critical    An Upgrade always installs ``top_upgrade_after_victim_c2``,
      cache's dirty victim and                   M.                         protocol model
      installs E over stale memory.
MF-3  Another thread's store clears  serious     Other local threads'       ``top_lrsc_window_c8``,
      the reservation but leaves the             writes to the line replay  pipeline model
      window open.                               during the window.
===== ============================== =========== ========================== ==============================

Findings during design
----------------------

===== ============================== =========== ========================== ==============================
id    failing case                   severity    fix                        covered by
===== ============================== =========== ========================== ==============================
DF-1  With more than two L1s a       serious     Every requester that A2    ``fabric_fairness``, the
      request loses every A2 cycle               passes over ages, and aged fabric checker, the held-bound
      to aged requesters.                        requesters go oldest       proof
                                                 first.
DF-2  Buffers aligned on large       serious     The bank and set indexes   ``top_perf_accept_l2_c8``,
      powers of two map to one L2                fold tag bits into the     ``top_perf_accept_l2_c8_s2``,
      set and bank.                              line-address bits by XOR.  the inclusion checkers
DF-3  An L2 MSHR reservation expired bound       Reservations expire after  ``l2_bank_rsv_return``,
      before its killed requester    violated    2,047 cycles in an L2 bank ``l2_bank_rsv_return_240``,
      could return.                              and 511 in the memory      ``top_mem_wait_c8``,
                                                 port.                      ``top_mem_wait_l2_c8``
DF-4  A reservation whose requester  performance Any unkilled commit of the ``l2_bank_rsv_stale``
      then hit stayed until it                   reserved request ends its
      expired.                                   reservation.
DF-5  A reserved read that snarfed   bound       A reservation also ends on ``top_reset_sweep_c8_s3``
      never came back and held its   violated    the listed broadcasts and
      slot.                                      commits of its L1 and
                                                 line.
DF-6  ``K`` had no kill rounds for   bound       ``K`` adds ``N`` rounds    ``top_reset_sweep_c8``
      the other reservations of the  violated    for each of the other 7
      own L1.                                    reservations.
DF-7  A ReadShared of another agent  bound       The reservation ends when  ``top_mem_wait_shared_c8``,
      ended a reservation, and a     violated    its L1 broadcasts the tag  ``top_mem_wait_shared_l2_c8``,
      snarfed request kept one.                  on other business or       ``mem_port_s1``
                                                 another entry twice.
DF-8  A freed reservation went to    bound       Kills are recorded in      ``top_mem_wait_c8``,
      the first later kill, so an    violated    order per L1, and a freed  ``top_mem_wait_l2_c8``, mutant
      MSHR could take it twice.                  reservation goes to the    ``m46``
                                                 oldest.
DF-9  A recorded request killed      bound       A recorded request keeps   ``top_mem_wait_store_c8``,
      again by another agent lost    violated    its place until it commits ``top_mem_wait_store_l2_c8``,
      its place.                                 unkilled.                  mutant ``m47``
DF-10 Held requests of other L1s     bound not   Held reservations take     ``top_mem_wait_c8``,
      could take every freed slot.   shown       slots in the order of      ``top_mem_wait_l2_c8``,
                                                 their holds.               ``mem_port_s1``, mutant
                                                                            ``m48``
DF-11 A request on a hot line lost   bound       The fabric's line order,   ``top_hot_line_c8``,
      23 kill rounds against ``N =   violated    and a kill-round term of   ``top_hot_line_l2_c8``, fabric
      8``.                                       ``2 (N - 1)``.             tests, ``line_order``
DF-12 An install passed over a       bound       Every request of the       ``a_install_oldest``, the
      request whose pass had come    violated    install order on the line  ``claims`` task
      back early.                                is a waiter.
DF-13 A CBO on a contended line lost bound       A holder keeps its claim   ``top_random_atomics_c8_seed114``,
      its claim at nearly every      violated    through every replay, with ``top_random_atomics_contend_c8_seed114``
      install.                                   two exceptions.            and ``_seed115``,
                                                                            ``a_replay_kept``, mutant
                                                                            ``m50``
DF-14 A reserved request broadcast   bound       A requester broadcast in   the ``order`` task,
      in the cycle its reservation   violated    that cycle keeps the       ``slot_rsv``
      expires overwrote the hand-on.             reservation.
DF-15 One install can serve a single bound       ``I = 48`` and ``J = 8``.  ``free`` and ``returns``, the
      waiter, so 2 installs before a violated                               bound monitor
      claim was too few.
DF-16 A holder whose claim lapsed    bound       Such a holder rejoins the  ``free``, ``returns``,
      kept its place and took a      violated    install order as the       ``a_install_oldest``
      claim at every later install.              youngest.
===== ============================== =========== ========================== ==============================

Memory-side request queue
-------------------------

===== ============================== =========== ========================== ==============================
id    failing case                   severity    fix                        covered by
===== ============================== =========== ========================== ==============================
MQ-1  An L1 request to the line of a not a fault None. A1 matches every     the fabric safety proof,
      granted memory-side head                   request against the A2     ``a_same_line``,
      seemed able to follow it.                  copies.                    ``fabric_mem_collide``
MQ-2  Three documents stated the     low         An L1 is never granted in  ``a_grant_spacing``, the
      grant spacing differently.                 the two cycles after its   fabric proof
                                                 grant. The memory side is
                                                 exempt.
===== ============================== =========== ========================== ==============================

L2 presence
-----------

The presence vector, the snarf wire and the clean-eviction notice were reviewed before they were
built. Each finding is fixed in the specification ("Shared L2" and "Tag and state pipeline").

===== ============================== =========== ========================== ==============================
id    failing case                   severity    fix                        covered by
===== ============================== =========== ========================== ==============================
PR-1  L1 c misses Y with clean X as  critical    A new miss on a line that  ``l1_notice_clear``,
      victim (notice X), and while               another MSHR carries as    ``l1_notice_window``,
      Y is retried c misses X again              its notice clears the      ``top_pr1_refetch_l2_c2``,
      and installs it. Y's commit                notice before the grant,   ``a_no_take_before_notice``
      then clears bit c while c                  and replays while that
      holds X.                                   request is in the window.
PR-2  c's notice of X waits in the   critical    Every commit that sets     ``l2_bank_presence_s1``
      bank's queue while c snarfs                c's bit for the line, its  (``notices``),
      d's ReadShared of X. The clear             snarf bit included,        ``top_pr2_snarf_l2_c2``
      then leaves only d, and when d             cancels c's queued clears.
      drops X no bit is set for c.
PR-3  A miss's commit sets c's bit   critical    The incoming line's        ``l2_bank_presence_s1``
      in the victim way, and the                 presence stays in its L2   (``notices_mshr``),
      victim's BackInvalidate then               MSHR until the fill.       ``top_pr3_fill_l2_c2``
      empties it.                                Victim events change only
                                                 the victim's presence.
PR-4  A victim is chosen from a row  critical if The victim is chosen only  ``a_victim_not_busy``,
      read before an older hit to it  reachable  among ways that no older   ``c_victim_beside_older_hit``,
      commits, so the hit's L1 keeps             pass hits, chose or took.  ``l2_bank_presence_s1``
      a line with no L2 copy.                                               (``victim_older_hit``),
                                                                            ``top_pr4_pipeline_l2_c2``
===== ============================== =========== ========================== ==============================
