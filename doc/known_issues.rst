Known issues
============

This list holds every feature not yet built, every target not yet met, every test that fails
and every weakness found by a test, a model, a proof or a reading of the RTL that is not yet
mended. A failing test named here is also listed in ``dv/known_failures.list`` with the text
of the first check it is expected to fail on. ``make test`` reports such a test without
failing, but fails when it passes or fails on another check. A release has none of the first
three kinds and no known data corruption or hang, so this list also says which entries stand
in the way of a release.

Features not yet built
----------------------

None. Every unit runs at the top level in its build.

Release blockers
----------------

These entries stand in the way of a release. Each is described in its section below.

* Install claims (weaknesses): a solver proves the install counts ``I`` and ``J`` and the MSHR
  wait of the response-time bound, but only for a request that keeps its claim until it
  merges, allocates or finishes. A request whose claim lapses or is given up is not covered,
  so the bound is not shown for it.
* Memory-side orders (weaknesses): a solver proves both orders of the slot reservations by
  induction at a reduced size and bounds the wait of a recorded request, but with the
  reservations alone under a modelled client, and the bounded wait only to 40 cycles from
  reset (see "Memory-side kills within one L1").
* Kill rounds on a hot line (weaknesses): the fabric's line order bounds the kill rounds of the
  request that holds its L1's record to ``2 (N - 1)``, but not those of another request of the
  same L1 killed on another line meanwhile, so the third invariant's bound is not shown for
  these waits.
* Layout sign-off: no call of ``make pnr`` has covered all 21 entries on one tree. Six of them
  are laid out on tree 3dd724b and three more on tree b263d3b, and the L1 and both full-size
  builds miss the clock in ``make synth`` before repair (see "Layout sign-off").

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - best figure, and the make target that measured it
   * - Response channel busy, L2 build, every victim held in an L1
     - 80.5% against 85% (``make test``, ``top_perf_stream_binv_l2_c8``, tree 9a2e00e). Every
       miss needs a BackInvalidate, so each line costs two
       address broadcasts, and the address bus is full: the 4,000-cycle window holds 4,000
       broadcasts, among them 1,616 committed reads and 769 reads killed, nearly all for want
       of an L2 MSHR. The memory-side request queue lets the fabric grant the memory side twice
       in three cycles (482 grants in the window came right after another). The figure was
       66.6% before that queue and 73.4% with it on its own tree, and later changes of the
       memory-side reservations took it to 81.0% (tree b263d3b), 80.8% (tree 07ef2a6) and, with the
       memory-side orders and the fabric's line order, 80.5%. Of the 3,082
       BackInvalidates of the run, only 1,162 took a line that an L1 still held, because the
       in-L1 bit is not cleared when an L1 drops a clean line. The next step is presence that
       follows clean evictions, as a per-core presence vector in the L2 fed by an eviction
       notice that does not take an address broadcast, so that most misses need no
       BackInvalidate. A trial in a copy of an earlier tree, in which the L2 lookup read exact
       presence from the testbench's inclusion model, measured 86.0% in the same test with no
       BackInvalidate at all, because the L2 then always found a victim outside every L1. The
       test's own check of at least 0.9 BackInvalidates per miss fails then, so the test must
       be rethought with that change. With a cold L2 the target is met (85.8%,
       ``top_perf_stream_l2_c8``, tree 9a2e00e).
   * - L1 timing before repair
     - On tree 3dd724b, ``make synth`` closes the L1 by 59 ps by the layout estimate (142,715
       cells). With ideal clocks before repair, timed on the written netlist, it misses by
       465 ps with a total negative slack of 50,758 ps. Every named stage that misses ends at
       the wake register of the install claims (``u_tag_pipe.u_decide.u_claims.wake_q``):
       ``bus_l1_snoop_i`` -465 ps, snoop S1 -426 ps, S0 -247 ps, S2 -242 ps, A1 -152 ps and the
       snoop write -82 ps. The path runs from the S2 outcome through the count of the older
       waiters on the installing line (24 bits into a compare with the MSHR's four targets),
       the new holders of the MSHR, the release of its old holders, and the wake of all 24
       slots. The claims' holder register misses by 194 ps and their kept flags by 96 ps on the
       same path. The store-buffer entries miss by 328 ps from ``bus_l1_snoop_i`` and by 186 ps
       from ``core_l1_req_i``, where the last two cells drive about 40 entry flops without
       buffers (3.4 ns of slew), which repair would split. The waiters' passed-over flags now
       meet (+28 ps from ``bus_l1_snoop_i``, +253 ps from an MSHR entry), and so do S1
       (+63 ps), S3 (+160 ps) and the commit (+180 ps). The proposed fix counts the older
       waiters without the slot of the S2 result, from registers and the install alone, and
       adds that slot last as a choice between two compares, so that the late outcome passes
       through a select rather than the count. This fix is now in ``tsd_mshr_claims``, after tree
       3dd724b. Yosys (``equiv_make`` and ``equiv_simple``) proved the module equal to its
       version of tree 3dd724b, every register's next state and every output, and every ``l1_``
       unit test, ``top_bound_install_c8``, ``top_bound_install_l2_c8``, ``top_bound_chain_c8``
       and ``top_random_atomics_contend_c8_seed114`` passed with it in the simulator, as did
       the four CI tasks of the claims proof (``claims``, ``waiters``, ``waiters_full``,
       ``reach``, run with ``sby`` alone). A copy of tree 3dd724b with only this change, synthesized alone as ``make synth`` builds
       the L1, gave +21 ps by the layout estimate and -306 ps with ideal clocks before repair
       (total negative slack 29,234 ps), with ``bus_l1_snoop_i`` to the wake register at
       -194 ps, S2 at +59 ps, snoop S1 at -110 ps and S0 at -145 ps. Its worst path now runs
       from an MSHR entry through the install's line compare and count to the wake register.
       ``make synth`` has not been run on the tree with the fix.
       If the snoop input still cannot meet the S2 outcome and the store-buffer update within
       the input budget, the snoop broadcast needs one more register stage (in the fabric per
       L1, or at the L1 input) with the window check one stage later and hazard rule 3, the
       pipeline model and its tests changed to match.
   * - L2 bank timing before repair
     - On tree 3dd724b, ``make synth`` (L2 bank part) meets the clock for one L2 bank by 3 ps by
       the layout estimate (87,334 cells). With ideal clocks before repair, timed on the written
       netlist, it misses by 262 ps with a total negative slack of 25,714 ps. These groups
       miss: T+2 through the kill decision to the oldest-request register of the reservations
       (-262 ps, see "Timing of the reservations"), the registered tag write through the walk's
       retry to the tag array's read enable (-247 ps, with the last two cells driving the 16
       macro enables), ``mem_bank_rd_i`` through the fill beat select to ``bank_bus_beat_o``
       (-109 ps), T+4 to the T+2 register (-73 ps), ``bus_bank_beat_i`` to an MSHR entry
       (-30 ps) and T+4 to the hit queue's count (-19 ps). T+3 keeps 13 ps, T+1 284 ps and the
       sweep 330 ps. The path from ``mem_bank_rd_i`` runs from an input to an output through
       two beat picks, which the port budgets leave 1,000 ps for. In the L2 build that input
       comes from a register of the AXI side, so the block's input budget overstates it. Runs of
       nearly the same design differ by up to 200 ps on the lookup paths. A trial that also
       took the exact T+3 pick into the walk's retry missed by 493 ps, so a walk pass retries on
       every way the miss ahead may pick.
   * - Full-size design timing before repair
     - On tree 3dd724b ``make synth`` builds ``tsd_top`` with each L1 and L2 bank as a block in its
       own area (specification, "Timing"). By the layout estimate it misses by 221 ps in the
       bus-only build (1,326,447 cells) and by 204 ps in the L2 build (1,673,439 cells), both at the
       wake register of an L1's install claims. With ideal clocks before repair the wholes miss by
       7,677 ps and 6,382 ps, each at one inverter inside an L1 that drives 15 or 16 pins over wires
       estimated from the whole die (7,466 ps and 5,992 ps in that cell), so these two figures
       measure the estimate more than the logic. Timed alone from register to register, the L1
       module misses by 270 ps in the bus-only build and by 265 ps in the L2 build, at store-buffer
       entries (S0 -258 ps, snoop S1 -177 ps) and at the claims' wake register (S2 -110 ps), and the
       L2 bank module misses by 91 ps at its reservation order (T+2). The fabric's A2 stage keeps
       715 ps or more in both wholes. The next steps are the fixes of the L1 and L2 bank rows above,
       a limit on the nets between blocks alone, and a register stage per L1 for the snoop broadcast
       in the fabric, which takes the largest net out of the top.

Layout sign-off
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - block or unit
     - state (``make pnr``)
   * - ``tsd_bus_fabric``, ``tsd_mem_port``, ``tsd_mshr_waiters``, ``tsd_l1_bus_port``,
       ``tsd_mshr_file``, ``tsd_tag_pipe``
     - Laid out on tree 3dd724b, with every net routed, no DRC violation and no negative slack
       at either corner (README, "Layout"). Each is proved equal to its RTL, ``tsd_tag_pipe`` to
       the RTL with the rewritten claim count (see "L1 timing before repair").
   * - ``tsd_mem_port`` and ``tsd_tag_pipe`` size
     - The memory port has grown from 38,274 cells (tree b263d3b) to 59,044 with the
       memory-side orders, past the 40,000 cells up to which a block is laid out whole. It was
       still laid out whole on tree 3dd724b and passes, but the rule calls for a reduced size or
       a layout unit by unit. Each of its two reservation units (``u_rd_rsv``, ``u_wr_rsv``)
       holds a 16 by 16 age matrix per agent. ``tsd_tag_pipe`` has grown from 34,438 cells to
       41,131 with the install claims, also past that size.
   * - ``tsd_l1``, ``tsd_l2_mshr``
     - Laid out on tree b263d3b, with every net routed, no DRC violation and no negative slack
       at either corner, and proved equal to their RTL. That tree predates the install claims,
       the memory-side orders and the fabric's line order, so these rows do not stand for tree
       3dd724b.
   * - ``tsd_l2_bank``, laid out whole with four MSHRs
     - With the constraints of tree b263d3b it misses setup by 83.66 ps at WC, only on the paths
       from ``mem_bank_rd_i`` to ``bank_bus_beat_o`` (see "Paths from an input straight to an
       output"). With the 15% input budget of ``mem_bank_rd_i`` (commit 7160a63) it passes
       (setup +121.83 ps at WC, hold +19.21 ps at BC). Both layouts are proved equal to the RTL.
       Neither has the L2 bank's reservation order, which misses before repair in ``make synth``
       on tree 3dd724b (see "Timing of the reservations").
   * - the other 12 entries
     - Laid out on neither tree. They were last laid out on trees before 8991d71, with the
       earlier port delays. A release needs one ``make pnr`` over all 21 entries and ``make
       equiv`` on one tree.

The logs of the finished layouts were read for warnings, which the "Tools" document lists with
their messages. No finished block shows an unconstrained endpoint, an unclocked register or a
combinational loop (a check run by hand on the final layouts of ``tsd_l1``, ``tsd_l2_bank`` and
``tsd_l2_mshr``, since the flow runs none), both corners are timed in every sign-off report,
and every macro is placed. A sign-off should still note these points:

* The power straps over the macros miss some vias between M4 and M5 (56 in the whole L1, 328 in
  the whole L2 bank, 18 in ``tsd_mem_port`` of tree 3dd724b). The final report finds every
  power shape connected, but no IR drop analysis is run.
* The hold repair of the whole L2 bank ended below its margin of 20 ps (15.57 ps at BC), and
  the hold slack at BC of three blocks of tree 3dd724b ends below it too, still positive
  (``tsd_bus_fabric`` 19.12 ps, ``tsd_mem_port`` 18.38 ps, ``tsd_l1_bus_port`` 17.86 ps).
* The clock trees of the whole L1 and L2 bank have a skew of 273 ps and 279 ps, with latencies
  from 256 ps to 556 ps.
* In ``tsd_l1_bus_port`` of tree 3dd724b the router did not keep the spacing of a non-default
  rule at 2 places. It reports no DRC violation there and no wire length written as a taper.
* The macros and some XOR cells are timed at BC with WC arcs (see "Timing arc at the fast
  corner").

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_perf_stream_binv_l2_c8``
     - Target not met (see above).
   * - ``top_id_full_c8``
     - Requires all 64 transaction IDs busy at once and reached 58 on seeds 1 to 4, which run
       alike (see "Cover points not hit").

Cover points not hit
--------------------

These cover points of the test plan are hit by no test. Each is named, with its reason, in
``dv/coverage/known_uncovered.list``, so the coverage run reports it without failing. All but
the first cannot be reached, and the list names the rule that forbids each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - point
     - reason
   * - all 64 transaction IDs busy (``all_ids_busy``)
     - Not reached, and no rule found forbids it. An ID is freed at the commit of a killed or
       dataless transaction, or by the last beat of its line on the response channel. Only a
       read waiting for its AXI data holds an ID while no line of it waits for the channel, at
       most 32 of them (one read slot or one L2 MSHR each). The channel takes a line every two
       cycles whenever a source has one, and the fabric grants at most one transaction a cycle,
       so once lines wait the count rises by at most one ID every two cycles. With the 32 reads
       held, 37 IDs are in use (5 between grant and commit), and all 64 need about 54 grants in
       a row that each add a line.

       While the 32 read slots are held, the memory port kills every read, also one that an L1
       supplies, because it has no slot for it. Only WriteBacks and cleans with data then add
       lines. At most 32 WriteBacks can be stocked, one in each victim entry, and one clean per
       supply entry, which takes its next line only after its last one has been sent. A victim
       entry is refilled only by a miss or a MakeUnique that evicts into it, and the miss's
       read is killed while the read slots are held, so each refill costs a grant that adds no
       line. ``top_id_full_c8`` builds exactly this. In its run, 42 grants in a row, 40 of them
       adding a line (32 WriteBacks and 8 cleans), raise the count from 37 to 58 in cycle 1516,
       with 42 and 50 in use 32 and 16 cycles before. The second clean of each L1 is presented
       eight cycles after its first, before the first one's line has been sent, because the
       channel serves each L1 once in 16 cycles and sends the L1's WriteBack lines first. It is
       killed, and the run ends.

       No rule is stated, because the stock is not bounded by the entries in general. With some
       read slots left free, other L1s can read lines that a victim entry or an O or M line
       supplies, and a victim entry can supply again once its line has gone. Those reads share
       the grants of their L1 with the retries of the victim entries' own WriteBacks, which are
       killed while the write slots are full, and no test has combined them. In the L2 build
       the hit-data queues take 16 lines and the supply entries 8, so with 32 misses held in
       the L2 MSHRs they add at most 24 lines, about 62 IDs with the grants before their
       commits, unless victim entries supply as well. A trial on the L2 build outside the
       suite, with loads that hit in the L2 or that other L1s supply, held at most 52, and a
       held read there also kills every WriteBack (kill rule 4).
   * - an aq request while a release of its thread is pending
     - The thread's ready stays low while a release store is in its store buffer
       (specification, "Ordering").
   * - rule 1, and a fill and a pass writing state in one set in one cycle
     - Rules 2 and 3 replay every such pass before it writes (specification, "Pipeline").
   * - another agent's Upgrade meeting or committing on ``LS_E`` or ``LS_M``
     - Marked not reachable in the answer and commit tables of the protocol, because an
       Upgrade comes from an S or O copy.
   * - the window kill of an Upgrade
     - A window opens only on a line held E or M and kills every other command while it is
       open, so no other cache holds the line to upgrade.
   * - the own-Upgrade kill alone
     - An Upgrade whose line was taken is granted only after the commit that took it, and
       by then its MSHR has turned the request into a ReadUnique and kills the grant too.
   * - an own request killed by this cache's ordered WriteBack
     - A miss, CBO or walk pass to a line in the writeback buffer waits for the entry, and
       an eviction never picks a way with an MSHR (see "Own later requests to a line in
       progress" below). The writeback buffer checker asserts this in every test
       (``a_no_own_request_on_ordered``).

The L1 cannot count an errored fill by its AXI error kind, because the response channel
carries one error bit per beat. ``tsd_axi_cover`` counts SLVERR and DECERR reads at the port,
and ``top_cover_fill_error_targets_c2`` sends each kind to an MSHR with one to four targets.

Weaknesses not yet mended
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - weakness
     - found by, and state
   * - Fabric grant bound, proof depth
     - Every requester that A2 passes over ages, so each held request has the bound that the
       specification derives (design review DF-1). The formal proofs of the grant bounds are
       bounded. ``make formal`` checks them to 20 cycles from reset with two L1s and the memory
       side and with three L1s and the memory side, and the retry bound to 27 cycles with three
       L1s, so with three L1s only requests that start in the first 2 cycles, and no
       memory-side request, are covered in CI. ``make formal-full`` goes to 30 cycles (two L1s
       and the memory side, and the retry bound with three L1s) and 29 cycles (held request,
       three L1s and the memory side) and runs outside CI. Eight L1s are checked only in
       simulation (``fabric_fairness`` and the fabric checker in every test).
   * - Transaction IDs in the response-time bound
     - The bound's ``F`` term rests on every WriteBack and BackInvalidate freeing its ID within
       ``H`` cycles of its grant. Every top-level test checks that no stretch without a free ID
       lasts longer than ``H + 1`` cycles, but no top-level test has run out of IDs, so the
       check has never been exercised there. Only the fabric test's ``exhaust`` phase, whose
       agents hold their beats on purpose, runs out of IDs. ``top_id_wait_c8`` stores to one
       set per thread against a 300-cycle memory, so every miss evicts a dirty line, and at
       most 42 of the 64 IDs were in use (37 in the same test on the L2 build, run once and
       not in the list). ``top_id_full_c8`` holds the data of 32 reads and the responses of 32
       writes, and then lets 32 stocked WriteBacks and the cleans queued behind them through
       one a cycle. It reached 58, and it fails because it requires all 64 (see "Cover points
       not hit"). Only the reads waiting for their AXI data hold an ID for long, at most one
       per read slot or L2 MSHR. A read slot is freed once the line has been read into the
       memory port's send queue of two lines, and every other transaction frees its ID once
       its line has crossed the response channel, which sends a line every two cycles. The
       pool is therefore not expected to run dry at the top level with eight L1s, and the
       ID-wait check stays unexercised there.
   * - Memory-side kills within one L1
     - The slot reservation proof (tasks ``order``, ``order_l2`` and ``hold_three``, see "Formal
       verification" in "Test plan") shows the kill order within an L1 and the order of the held
       reservations across L1s by k-induction, with ``tsd_slot_rsv`` alone. Its harness stands
       in for the memory port's take rule and for the L2 bank's, so the glue of both users is
       modelled, not proved. The sizes are two L1s with three requester tags each (``order``,
       ``order_l2``) and three L1s with two tags and three slots (``hold_three``), against eight
       L1s and 12 entries in the design. The wait of a recorded request is shown only by bounded
       model checking to 40 cycles from reset, with one-cycle hold, three-cycle slot turnover and
       retries within five cycles, and with no kill by another agent, because the kill rounds are
       counted apart in ``B``. A recorded request that ends without a commit, for example by a
       snarf, stays in the record until its entry is broadcast again or it is handed the
       reservation and that reservation ends by the rules of "Memory side" (specification).
       While it is the oldest, every other request of its L1 is killed. ``K`` counts that wait in
       place of one of the 11 entries (``rsv_left_wait``). Task ``live_left`` lets every request
       but the watched one end at any time, and bounds the watched request's wait with these
       left reservations among those ahead of it, but no top-level test measures the time a left
       request stays in the record. A count of recorded requests that left the record at a
       broadcast of their entry on other business, tried once in ``top_mem_wait_shared_c8`` and
       ``top_mem_wait_shared_l2_c8``, saw none, because the next broadcast of such an entry was
       another read, so the count was not kept. The record holds requester tags only, so a new
       request of such an entry on another line keeps the old request's place.
   * - Kill rounds on a hot line
     - No longer a release blocker for the request that holds its L1's record. The fabric's line
       order (specification, "Bus fabric") records each L1's oldest request killed for its line
       and kills later requests of other L1s to that line, and the bound counts
       ``2 (N - 1)`` kill rounds. Before the order, ``top_hot_line_c8`` and
       ``top_hot_line_l2_c8`` saw one request lose up to 17, 16 and 16 rounds in the bus-only
       build and 17, 14 and 23 in the L2 build on seeds 1, 2 and 3. With it, no request lost
       more than 7 rounds on those seeds. These weaknesses remain. An L1 holds one record, so
       a request killed for its line while another request of its L1 holds the record is not
       ordered, and the bound's count is not shown for it. The hand-on of the record among
       the requests of one L1 is not ordered either. Kills by the memory side (an L2 MSHR
       holding the line) make no record, and a BackInvalidate of a recorded line is not
       counted as a round. The hot-line tests hold no WriteBack, so the WriteBack half of the
       term is not reached in simulation. No test counts the ends of a record by a snarf, by
       another entry broadcast twice or by the idle limit, although the fabric unit tests
       compare every kill of the order with a model of the records.
       The fabric proof's ``line_order`` task shows that no other L1 passes a recorded request
       twice, to a depth of 30 cycles with three L1s and two lines, not by induction.
       A hand-on of the record in kill order was built and taken out again before it reached
       a release tree. Each L1 kept an age order of its requests killed for their line, and a
       record that ended went to the oldest of them, so the bound counted 8 turns of
       ``2 (N - 1)`` rounds (``3 N - 2`` in the L2 build, with BackInvalidates). A solver proved
       the hand-on at a reduced size and the hot-line tests passed, but in the first full
       ``make test`` of the merged tree its new monitor failed 11 tests. Ten of them counted
       turns for WriteBacks, which the order never records, and so were faults of the
       monitor. In the eleventh, ``top_random_l2_c5_s1`` (seed 1), an MSHR request of L1 4
       (tag 7) waited for 8 turns of its L1 against the 7 that the bound counted, at cycle
       3,548. That was not traced in the time left, so the order went out with it.
   * - Write-slot reservations
     - ``top_mem_wait_write_c8`` runs out of write slots with cleans of dirty lines (80 write
       reservations made and taken on seed 1). A WriteBack is killed for want of a write slot
       only while cleans hold write slots too, because eight L1s have 32 victim entries for the
       32 write slots, and no test mixes the two. The end of a write reservation at another
       agent's command on the line of a waiting WriteBack is therefore not reached in
       simulation. The
       memory-port unit test takes the number of held slots from the design when it judges a
       read kill, and leaves the rule for holding them to the bound checker.
   * - Timing of the reservations
     - On tree 3dd724b ``make synth`` puts the worst path of the L2 bank in its reservations:
       from the T+2 register through the kill decision and the kill order to the oldest-request
       register ``u_lookup.u_rsv.head_q`` (-262 ps with ideal clocks before repair, and -125 ps
       and -113 ps to the idle counter and the broadcast record of the same unit). The search
       for the oldest request reads the next state of the kill order rather than its register,
       so the kill decision of T+2 runs through the 16 by 16 age matrix in the same cycle.
       Reading the registered order would take the search out of that cycle but hand a
       reservation on one cycle later, which changes the behaviour and was not tried. The memory
       port's two reservation units are not timed by ``make synth``. Its layout passes at both
       corners (setup +273.93 ps at WC), but it has grown to 59,044 cells (see "Layout
       sign-off"). The reservations add this logic. The L2 bank's kill decision at
       T+2 adds the held reservations to the reserved MSHRs before its
       compare, and the memory port counts its free slots in the broadcast cycle. The
       reservation ends for a request served without a slot add a line compare per L1 on the
       commit and a tag and line compare on the broadcast, both ahead of the reservation flops
       only. The end of a reservation left by a request that ended without a commit adds a
       16-bit mask of entries per L1, read and written on every broadcast, also ahead of the
       reservation flops only. The kill order adds a search of a 16 by 16 age matrix per L1 to
       the next state of the oldest-request register. The order of the held reservations adds
       a count of the older held reservations of the broadcast's L1 ahead of the memory port's
       take compare in the broadcast cycle and ahead of the L2 bank's MSHR compare at T+2.
   * - Memory-side grants in the L2 build
     - The grant wait of the L2 build counts one BackInvalidate grant for each of the 32 L2
       MSHRs (``M = 32``), by a reading of the MSHR turnover, not by a proof or a check.
   * - Walk replay on a held line
     - No longer a release blocker. With an oldest-first bus port that was never committed,
       ``top_maint_traffic_l2_c8`` (seed 2) hung in a clean of everything: from cycle 56,000 on,
       the walk of L1 0 replayed on line 0x402008 (state O, no MSHR, no traffic) with
       ``WAIT_LINE`` because the lookup found the way held, and three walk passes went round
       every three cycles until the 50,000-cycle limit. The hang was recorded with commit
       10bd256, on a branch whose tree did not yet have the rule that a walk pass counts as a
       CBO in S2 only if it hit its own way (specification, "Maintenance"). That rule came in on
       another branch (be13d30) for a hang of the same test with seed 3 and the round-robin
       port, and was merged later. Commit b5589f4 rebuilt the port on a tree with the rule. The
       hold term was ``s2_cbo`` in ``tsd_tag_pipe_lookup``. The pass two positions above the
       held one, at an invalid way whose old tag named the same line, sat in S2 whenever the
       held pass was in S1, and ``s1_cbo_tag`` then held the valid way. It never cleared,
       because every rewind issued the same three positions again in the same order, and an idle
       L1 changed nothing else. The port's source was not kept, so that run cannot be repeated.
       On the tree of 10bd256 with the port of b5589f4 (a copy), seed 2 passes and seed 3
       passes, but with the walk hold checker bound ``a_walk_held_by_walk`` fired 297 times in
       seed 3. A trace of L1 3 from cycle 56,181 shows the same loop in the clean of everything.
       Position 33 (way 1, line 0x40c008, state O) replayed on ``WAIT_LINE`` every three cycles
       with ``s2_cbo`` set by the pass of position 35 (way 3, invalid, with the old tag of that
       line), first with its own MSHR and from cycle 56,212 with no MSHR. The loop ended at
       cycle 56,220, after a cycle in which no walk pass entered S1 had shifted the rewinds. The
       tree of b5589f4 passes seed 2 with and without the rule, and with the rule taken out
       ``top_maint_stale_tag_c2`` does not end within its limit. The present RTL has the rule,
       and the specification ("Maintenance") gives the argument that no walk pass can then hold
       another and that on an idle L1 only a window or the line's own MSHR can hold a walk pass.
       ``tsd_l1_walk_hold_chk`` asserts both in every simulation. What was run on the present
       tree with it is given in the test plan.
   * - MSHR waiter order and the walk bound
     - A freed MSHR goes to the oldest waiter that has not been passed over
       (``tsd_mshr_waiters``). A waiter that does not come back within 64 cycles while an MSHR
       is free is passed over but keeps its place, and ``a_leave_own`` checks in every
       simulation that no waiter leaves without a result of its own. A waiter can be passed over
       more than once in one stay if it is held behind an older request of its thread each time,
       so the 64-cycle term of the walk bound ``P`` counts one pass-over for each waiter ahead.
       The count of 24 is asserted in every simulation (``a_mshr_wait_bound``, counted while the
       walk is not passed over), but ``P`` in cycles is checked only by ``top_maint_stream_c2``
       and ``top_maint_stream_c8`` and is not proved. A waiter keeps its place while it
       waits for an install, so a waiter ahead can also be passed over once after each of its
       install waits, which ``P`` does not count (the response bound ``E`` does).
   * - Install claims
     - When an MSHR installs, the oldest requests of the install order on its line get a
       32-cycle claim on the line. A holder that comes back within the 32 cycles and replays,
       for any reason, keeps its claim until it merges, allocates or finishes. A holder that
       does not come back within the 32 cycles, that is held behind an older request of its
       own thread, or that is a load waiting for the store buffer to drain to the line gives up
       its claim, and so does a holder whose MSHR installs again on another line within the 32
       cycles. Such a holder now leaves the install order and joins it again as the youngest.
       The bound counts 48 installs before a claim, 8 as a holder and one MSHR wait (``I``,
       ``J`` and ``S`` of the specification), and the bound monitor fails any request that
       waits for more installs or joins the MSHR order twice, in every top-level test. The
       install claim proof (``formal/tsd_mshr_claims.sby``, see the test plan) proves the MSHR
       wait at full size, the order and claim rules at a reduced size (``waiters``,
       ``waiters_full``, ``claims``), and ``I`` and ``J`` by induction at a reduced size
       (``free`` and ``returns``) for a request that keeps its claim. A request whose claim
       ends in one of the ways above is not covered, and no run counted how often that
       happens. The same two tasks with all 24 requests were tried and stopped after 8 minutes
       still in elaboration, so the counts are proved with 6 requests only. The solver showed the earlier counts (6 and 3) wrong, since ``free`` and
       ``returns`` failed on ``a_install_before`` at steps 10 and 11, and working out the
       invariants of the induction showed three faults in the claim rules, now mended. An
       install can serve a single waiter, because a CBO takes an
       MSHR of its own and a holder can come back after another holder's MSHR has started to
       serve, and an MSHR that installs an ``LS_UPG_S`` fill installs once more for its
       Upgrade, so the count of one install for every four waiters does not hold. A holder
       that let its claim lapse kept its place in the order and took a claim at every later
       install of the line, while younger requests allocated between them, so a request
       behind it waited for any number of installs. An install on a line with a kept holder
       dropped the claims of the installing MSHR's other holders, and an install of the same
       MSHR renewed the claim of a holder whose pass came back in that cycle, so that holder
       could count install waits while it held a claim without being kept. Two faults found
       earlier are fixed as well. An install handed its claims only to the requests recorded
       as waiting for that MSHR, and a request whose pass came back early with another result
       had left that record, so it was passed over (``a_install_oldest``, which fires in every
       ``top_bound_*`` test on the old RTL). A holder that waited for the install of the same
       cycle was kept and given the new claim at once (``a_kept_apart`` in the ``claims``
       task). The seed sweep found that before claims were kept through every replay, a CBO on
       a line that all eight L1s contend for lost its claim at nearly every install and waited
       for up to 13 installs (``top_random_atomics_c8_seed114``,
       ``top_random_atomics_contend_c8_seed114`` and ``_seed115`` in the test list). A kept
       holder that replays on another thread's LR/SC window keeps the line, so an SC of that
       window that needs an upgrade is held off until the holder is served or the window
       closes. A pass held off a claimed line waits for the holders' round without an
       install-wait result, so neither the argument nor the monitor counts that wait as an
       install. A walk pass is never a holder, and the proof has no walk. The factor 2 for a
       fence, an older request to the line or a victim entry is not added on top of the
       install and MSHR waits. ``top_bound_install_*`` and ``top_bound_retry_*`` run without
       CBOs. ``make synth`` was not run after the kept claims, the change of the install set
       or the exit from the install order went in.
   * - Walk progress limit and the bound
     - The walker checker's ``a_walk_progress`` limit of 8,192 cycles lies below the response
       bound ``B`` (34,058,635 cycles with eight L1s in the bus-only build at ``L = 200``), so it checks the
       usual case rather than the bound. A walk on an idle L1 that replays on a line for longer than 8,192 cycles but within
       ``B`` fails the assertion. No test has shown it.
   * - Another cache's dirty line after a clean
     - A line that this L1's own cbo.clean wrote to memory now ends E or S. A line that another
       L1 held M or O when the CleanShared committed is supplied to memory but still ends O,
       as the commit table says, so it is written back once more at its eviction. The data is
       correct, but the write is not needed. Ending it in S would need a third final state for
       the copy of a supply.
   * - Dirty lines that move during a clean of everything
     - By design (specification, maintenance, and the interface's rule for software, "Cleaning
       whole caches"):
       under core traffic a dirty line that moves from an L1 whose walk has not reached it into
       one whose walk has passed it is cleaned by neither walk, so memory can be older than a
       store that performed before ``START``. ``top_maint_traffic_*`` therefore leave out the
       lines that an L1 supplied to another L1, or that an Upgrade took, during the operation
       and print their count (7 to
       10 lines an operation on their seeds). With the hashed L2 index ``top_maint_traffic_l2_c8``
       (seed 2) saw such a line end older than at ``START`` before the test left moved lines
       out. The install claims once made ``top_maint_traffic_c2`` and
       ``top_maint_traffic_l2_c2`` (seed 1) fail this check on a tree whose test did not yet
       leave moved lines out. Traced with ``+trace_line``, both failing lines had moved: in the
       two-L1 run L1 1 read line 0x4002 from the dirty copy of L1 0 and then took it by an
       Upgrade while the walk of L1 0 waited for an MSHR, after the walk of L1 1 had passed
       its way. In the L2 run line 0x4001 went between the L1s by ReadUniques with an owner
       while a walk pass of L1 1 was held off by a claim. Closing it needs either a mark on
       lines that were dirty at ``START``, carried with the data on a transfer, or a supplier
       that writes the line to memory as it hands it on, ordered before any later write of
       the line.
   * - Two data transactions to one line at the memory side
     - Before the last fixes, ``top_random_atomics_c2`` and ``top_maint_c2`` saw a second AXI
       write burst to a line while the first was outstanding: an L1's own WriteBack of a line
       was ordered while its own CleanShared of that line, which had supplied the data, still
       waited for the memory acknowledgment. Two guards are now in: a way with a CBO in an
       MSHR is never a victim, and an ordered MSHR or WriteBack kills its own L1's later
       requests to the line until it completes. Both tests pass. The walk's one-line-a-cycle
       rate had made the same case appear in ``top_maint_reset_c2`` (seed 1, L1 1, line
       0x405005, cycle 4,138) on the tree before the guards. The bound checker
       ``tsd_l1_write_chk`` now catches a second write of a line from one L1 at its commit, in
       simulation only.
   * - Own later requests to a line in progress
     - An ordered MSHR or WriteBack kills its own L1's later requests to the line until it
       completes. ``a_one_data_txn_per_line`` checks the result at the fabric in every test,
       and the fabric's part is proved (``make formal``, ``one_line``). The L1's part has no
       test that reaches it: with the own-request kill taken out of the MSHR entry, or out of
       the writeback buffer (each applied to a copy), ``top_maint_c2`` and
       ``top_random_atomics_c2`` still pass, because a way with a CBO in an MSHR is never a
       victim and the case no longer arises on their seeds. With that guard also taken out,
       both tests fail on ``a_one_data_txn_per_line``. By the RTL the writeback buffer's part
       cannot be reached while the guard is in: S2 sends every miss, CBO and walk pass whose
       line has an entry in the writeback buffer to wait for it (``WAIT_WB``), an eviction
       never picks a way with an MSHR, and a pass that read the set before a victim was
       allocated replays by rule 2. No own request to a line can therefore be on the bus
       while that line's WriteBack is ordered, and ``ordered_victim_kills_own`` is listed as
       unreachable. The kill stays in as a second line of defence.
   * - File size and repeated code
     - ``tsd_l1.sv`` holds 623 lines, nearly all of them the declarations and connections of
       the L1's units. It is left whole, because it has no unit boundary of its own and a split
       would only pass the same wiring through one more port list. The cover modules share
       their line-state and snoop-command bin lists through macros. The conversion between
       the flat AXI ports and the AXI structs is written three times, in ``tsd_top``, the
       memory-port unit bench and the memory port's formal harness, and the AXI read and write
       engines repeat the shape of their request-struct drive.
   * - Walk pass behind a dropped intent
     - Found while the pipeline model was brought up to the RTL. Hazard rule 4 says that a pass
       behind one that does not write decides on the row as it was read. A maintenance walk pass
       instead replays when the pass ahead of it dropped its intended state
       (``tsd_tag_pipe_decide``), a stall that the specification does not state and the model
       does not have. It costs walk cycles only, and no test has shown a fault from it.
   * - Pipeline model, way choice
     - The pipeline model has one line and no victim choice. The CBO way that S1 holds while
       the CBO is in S2 and the registered replacement touch are therefore not modelled. The
       other timing changes of the pipeline are in the model and ``make model`` passes with
       them.
   * - Acceptance-cycle bypass of a load
     - The same-line condition of the bypass (``same_line`` in ``tsd_core_port``) is kept,
       although no test needs it for function. A load taken on the bypass writes its queue slot
       with the same-line mask of its thread's live entries (``line_dep``), and in S2 the tag
       pipeline replays the pass while ``cp_tp_blocked_o`` names that slot. That signal is set
       by the same terms and also by an older load to the line in flight, so a load that the
       condition keeps off the bypass would replay in S2 instead. Removing the condition is not
       a change of the L1's port behaviour that an equivalence proof can cover, because it moves
       responses. With the same inputs, ``top_random_c2_s1`` first differs at cycle 2632, where
       L1 1 answers thread 0 tag 3 five cycles earlier without the condition. Without it
       (applied to a copy of the RTL), ``top_cover_bypass_same_line_c2`` and its L2 twin,
       ``top_random_c2_s1``, ``top_random_atomics_c2``, ``top_load_store_load_miss_c2`` and
       ``top_amo_after_store_c2`` pass, and ``top_perf_accept_c8`` accepts 0.916 to 0.941
       requests per cycle per L1 (mean 0.930), against 0.911 to 0.934 (mean 0.925) with it.
       Removing it is a timing change of the tag pipeline and needs its own review.
   * - SECDED and poison
     - A poisoned word with one more flipped bit decodes as corrected at 16 of the 72 bit
       positions, so its poison is lost. No (72,64) code avoids this at every position.
   * - Memory-port formal depth
     - The memory port's end-to-end properties (no AXI ID in use twice, two beats per accepted
       read, one completion per write) are checked only to 15 cycles. Its progress is proved
       stage by stage (``progress``), and the end-to-end bound is composed from those stages in
       the specification, not proved as one property. The slot reservation is proved by
       induction (``reserve``), and with its hold delay of 96 cycles no bounded task reaches a
       held slot. An end-to-end progress property was not added: the ``reach`` task first takes
       the last beat of a read in step 13 from reset, about 8 cycles after its commit, so a
       bounded check that covers even one read with margin needs about 20 steps, while the
       ``bmc`` task at 15 steps and ``reach`` at 13 already took several minutes each on a
       loaded machine. The reservation ends added for snarfed reads and given-up WriteBacks
       have no formal property of their own.
   * - SC checks of the reference model
     - An SC must succeed only where it directly follows its LR, no younger request of its
       thread was accepted before it answered, no other local thread had a window on the line
       and no window block can be in force. A spurious SC failure outside that case is not
       caught, and in the lock loops of ``top_lrsc_window_c8`` only a few SCs are held to
       their window. A failed SC whose reservation was gone at its acceptance is checked for
       no bus request only while no other request of its core on the line is in flight, which
       holds 107 of 375 failed SCs (``make test``, ``top_random_amo_lrsc_c8``). The
       reference model does not count a cbo.flush or cbo.inval of the thread's own core among
       the events that must fail an SC. Only ``top_own_cbo_resv_*`` checks that rule.
   * - rl operations behind a dropped store
     - An rl store that reports the sticky store error is shown to write
       (``top_release_after_error_*``). The same rule for an rl AMO, LR or SC is met by
       construction, because only the response status is changed, but no directed test
       shows it.
   * - Error-log saturation
     - ``top_err_saturate_*`` saturate only ``LOG_COUNT.UNCORR`` of L1 0. The
       ``CORR`` count needs 65,536 corrected reads, and a corrected row is written back,
       so each would need its own injection. No L2 bank's log is saturated, and ``ERR_COUNT``
       cannot reach 2^32 errors in simulation.
   * - Interrupt timing
     - The one-cycle lag of ``irq_o`` is checked exactly only for the two ECC classes after a
       write of ``ERR_IRQ_EN`` or ``ERR_STATUS``. The lag after an error event is not checked.
   * - Maintenance effect under traffic
     - Under traffic only the clean and flush of everything and of one line are checked for
       their effect on memory (``top_maint_traffic_*``). The check of everything leaves out
       each line that a ReadUnique with an owner or an Upgrade touched during the operation
       (7 and 8 lines in ``top_maint_traffic_c2``), since those may have moved between L1s. The
       one-L1 operations are checked for
       their effect only without traffic (``top_maint_ops_*``).
   * - Full MSHR entry at the ports
     - A pass that meets an entry with four targets waits for that MSHR's install rather than
       replaying. At the ports waiting and replaying look the same, so ``top_merge_full_c2``
       shows only that the fifth request is no target and that the line is read once.
   * - Lost side-read error events
     - By design (specification, register block): an L1 drops a copy-out or supply ECC event
       when more than two side reads of one bank find errors while its higher-priority events
       hold the log port. The log then shows ``OVERFLOW``, but the counts miss the dropped
       errors.
   * - L2 walk progress under traffic
     - Reading of the walk: a bank's walk issues only in cycles without a broadcast to that
       bank, and a pass retries for as long as an MSHR or an older transaction holds its way.
       A stream of broadcasts to one bank, or one line refetched without pause, can hold the
       walk back. Its bound is not stated. The walk checker's ``a_walk_progress`` counts only
       unbroken runs of cycles with a free tag-read slot, so under broadcasts the operation's
       50,000-cycle limit in ``top_maint_l2_c2`` and ``top_maint_l2_c8`` is the only check.
       Each retry also drops the walk pass behind it, so a way held for long costs a pass every
       three cycles.
   * - Walk passes and pending row writes
     - A walk pass is not published as a pending row write, so a walk replaying on a line
       that is being copied out cannot hold off the copy-out's row read. No test fails
       without this alone: ``top_maint_l2_c8`` hung only when an invalid way's old tag also
       sent a second walk position to the same row, which the own-way rule now prevents.
   * - L1 walk progress under core traffic
     - The walker checker's ``a_walk_progress`` counts only cycles in which no core pass is
       offered at S0, and any such offer starts the count again. A walk that keeps replaying
       while its own threads stay busy is caught only by the 50,000-cycle limit of the
       maintenance tests, or by ``a_mshr_wait_bound`` when it waits for an MSHR.
   * - L2 walk meeting random traffic
     - ``l2_bank_walk_s1`` and ``l2_bank_walk_s2`` show reads killed on lines the walk holds in a
       directed case. Under random traffic the count of such meetings is printed but not
       required, because with some seeds the traffic and the walk never share a line.
   * - Store runs with repeated bytes
     - A store perform gives the merged word but not the stores it took. When a younger
       buffered store of the thread writes bytes with the values the entry already holds, runs
       of more than one length match. The reference model then retires the shortest run and
       marks the other stores as possibly performed. Those stores are left out of the ordering
       checks of fences, releases and atomics and of the final check, and a load of their
       bytes may read either their data or memory. Each test prints the count of such
       performs in its ``checker:`` lines. The L1 unit testbench (``tsd_l1_core_bfm``) also
       takes the shortest run but keeps the other stores pending, so a store that an entry did
       merge in such a run would stay pending there and make a later perform of its word match
       no run.
   * - Line coverage of assignments
     - Verilator counts procedural statements only, so continuous assignments are not in the
       line figures of ``make coverage``.
   * - Same-step writes in the benches
     - Verilator applied two nonblocking writes of one signal from one process in one time step
       out of order in the pipeline bench. Only that bench and the reset waits of the top-level
       tests were searched for such writes and for level waits on a reset. The other unit
       benches pass under Verilator from random state, and the top-level bench in the five tests
       that the test plan names, but none of them was read for the pattern.
   * - Start state in the simulator
     - ``make test`` starts the design of every bench from random state, in two states, while
       the bench stays four-state. The checks of unknown values in the checkers bound into the
       design (data array, register block and arbiter) therefore cannot fail there, and an X
       that the bench drives into the design is seen as 0. ``make test SIM_START=x`` runs the
       tests four-state from unknown registers, but it is not part of ``make ci`` and was not
       run over the whole list on this tree. The simulator calls its two-state mode a trial.
   * - Port gating by the reset level
     - The port readies and valids are gated by the reset input, so no port is ready in reset
       even before the reset has reached the flops behind it. No test of ``make test`` needs the
       gate, although the design now starts from random state there. With the gate taken out of
       the top, the core port, the register block and the AXI master, ``top_smoke_c2``,
       ``top_reset_mid_c2``, ``top_reset_sweep_c2``, ``l1_reset_s1``, ``mem_port_s1`` and
       ``apb_regs`` still passed on their seeds in the simulator, because every bench gives the
       reset a falling edge before the first clock edge, and that edge clears the flops behind
       the ports at once. The gate also makes ``rst_ni`` a combinational input of these outputs,
       and the layout has not yet timed that path, since the reset is cut from timing until
       placement.
   * - Cover points sampled at two cores
     - ``tsd_bus_fabric_cover.every_source_offers_beat`` asks for a beat from every L1 and the
       memory side in one cycle, which is 3 sources in a two-core bench and 9 in an
       eight-core one. The count does not say which.
   * - Random mixes in two simulators
     - Narrowed. The benches now draw from streams of their own, seeded by ``+seed``
       (:doc:`test_plan`, "Seeds and replay"), so one seed gives both simulators the same
       requests. Each simulator still draws the design's start state in its own way, so two
       runs of one seed can part once the start state shows in the timing, and from then on
       the draws that follow the timing (the AXI slave's pick among ready bursts, the lock
       loops and the hit mix) differ too. A failure found in one simulator can therefore be
       replayed in the other only as far as the two runs keep the same timing. In the eleven
       two-core runs and the 23 runs of the L1 unit bench compared on this tree the timing did
       not part: each gave the same requests at the same cycles and the same check counts in
       both simulators. The L2 build, the eight-core benches and the other unit benches were
       not compared.
   * - Seed lines of earlier failures
     - The lines of ``dv/tests.list`` named for the seed on which a sweep once failed
       (``top_random_atomics_errors_c2_seed107`` and the others of the seed sweeps) were
       found with ``$urandom``. Since the benches draw from their own streams, these lines run
       other requests and no longer replay the failures they were added for. They still run as
       random mixes on further seeds. The runs that failed can be replayed only on a tree from
       before the change (3dd724b), in the simulator that found them.
   * - Hit mix in the order of threads
     - In the hit mix of the accept tests, a thread issues a miss when its core has fewer than
       ``miss_target`` misses outstanding, and each miss counts at once. The four thread BFMs of
       a core run at the same clock edge, so which of them takes the last free miss in a cycle
       follows the order in which the simulator runs them. A miss draws less from its stream
       than a hit, so the later requests of those threads shift as well. The accept tests were
       run in the simulator only.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - Coverage in CI
     - ``make ci`` ends with ``make coverage-ci``, which passed in the final check of tree
       5bf28c7 (lines 99.7%, branches 99.5%, 412 of 423 cover points and the other 11 listed).
       It leaves out 16 tests of the eight-core L2 bench and the 12 tests at three and five
       cores (``dv/coverage/ci_skip.list``), which ``make coverage`` runs outside CI. The tests
       at three and five cores have not run under Verilator. ``top_reset_binv_l2_c8`` passed
       alone under Verilator (see "Memory-side queue beyond simulation and the CI proofs").
       The continuous-integration run of tree 3dd724b failed in this step on one test that its
       visible output does not name, most likely ``top_maint_traffic_l2_c8`` against the old
       limit of 900 s a test (772 s on an idle machine here). Each test now has 1,800 s and the
       eight-core tests start first. The whole of ``.ci/run`` took 96 minutes on an idle
       eight-core machine here, of which the coverage step took 59. The CI machine ran the
       last run about 14% slower, which would come near 110 of its 120 minutes, so the CI time
       has little margin left.
   * - Eight-core reset sweeps under Verilator
     - ``top_reset_sweep_c8`` passes under Verilator from random state with seeds 2 and 3
       (``dv/coverage.sh`` on a list of the two lines), with its watchers waiting for the
       reset's edges. The seed-3 line (``top_reset_sweep_c8_s3``) passes in the simulator since
       reservations of requests that ended without a commit are dropped (see "Reservations of
       requests that end without a commit"). ``top_reset_sweep_l2_c8`` stays out with the other
       tests of the
       eight-core L2 bench.
   * - Protocol model on two lines
     - ``make model`` checks the merged LR and SC, a third cache and fill errors on one line,
       and two lines only with two caches, one ID and none of these. No run has covered two
       lines with two IDs and the merged LR and SC together, because it does not finish
       within five minutes.
   * - Layout of the L1 and the L2 bank as wholes
     - The whole L1 and L2 bank are laid out with four MSHRs in place of eight (107,812 and
       53,506 cells), and so are the two MSHR files, so no layout holds the MSHR files at full
       size. The other units are laid out at full size with their ports timed against the
       block budgets of 30% of the period. The wholes time the paths between their units, but
       the paths between the top-level blocks (L1, fabric, L2 bank, memory port and register
       block) are still timed only against those budgets.
   * - Minimum port delays
     - From clock tree synthesis on, both delays of every input count from the clock pin of
       the block's earliest register, at each corner with that corner's latency. This assumes
       that the registers that drive the inputs in the chip are clocked no earlier than that
       register. The minimum output delay still counts from the ideal clock edge, so the hold
       check at an output does not see the latency of the register that captures it.
   * - Paths from an input straight to an output
     - From clock tree synthesis on, such a path starts at the clock pin of the block's earliest
       register and ends at the ideal edge, so it is charged the latency of the tree once,
       although the registers at both of its ends in the chip hang on the tree. This alone made
       the whole L2 bank miss until its read beats got a shorter budget (258.58 ps of latency
       against a miss of 83.66 ps). Counting the
       maximum output delay from the same register would treat both ends alike. It was not
       tried.
   * - Gate-level simulation
     - ``make gate-sim`` runs the fabric netlists and the synthesized two-core top of each
       build, all without delays (no SDF). The top netlists come from synthesis, not from the
       layout, so the routed netlists of the L1 and L2 units are proved equal to their RTL
       (``make equiv``) but not simulated. Each top netlist runs one random mix (seed 1) and
       the reset bench. The walk monitor reads state inside the L1 and the fabric test's
       fairness phase reads arbiter state, which a netlist does not have, so both run on the
       RTL only.
       On tree 3dd724b all eight runs passed (README, "Layout"), the fabric's synthesized and
       routed netlists among them.
   * - Equivalence
     - ``make equiv`` proves each routed netlist in the checker's mode ``replace`` with the
       registers free: every power-up state of the netlist behaves as some power-up state of
       the RTL. Registers are not paired one to one, and there is no clock-crossing sign-off
       (every block has one clock).
       On tree b263d3b ``make equiv PNR_BLOCKS=name`` was run on each layout as it came out,
       one block at a time, in place of one call after ``make pnr``. It proved ``tsd_l1``,
       ``tsd_l2_bank``, ``tsd_l2_mshr``, ``tsd_mem_port``, ``tsd_tag_pipe``
       equal (UTC times ``tsd_l1`` 08:28:36 to 08:50:24, ``tsd_l2_bank`` 08:53:51 to 08:57:29,
       ``tsd_l2_mshr`` 09:02:26 to 09:02:59, ``tsd_mem_port`` 09:07:40 to 09:23:43,
       ``tsd_tag_pipe`` 09:22:36 to 09:24:21). The other 16 entries were not laid out on this
       tree and were not checked.
       On tree 3dd724b ``make equiv PNR_JOBS=1`` proved ``tsd_bus_fabric`` and ``tsd_mem_port``
       equal (17:37 to 17:40 UTC), then ``tsd_mshr_waiters`` and ``tsd_l1_bus_port`` (18:28 to
       18:29) and ``tsd_mshr_file`` (18:32), each after its layout of that tree. The layout of
       ``tsd_tag_pipe`` of that tree was proved equal (18:40 to 18:58) to the RTL of commit
       4318864, whose rewritten claim count a proof of the module shows equal to tree 3dd724b.
   * - Physical verification
     - The flow merges the GDS, but no DRC or LVS of the GDS with KLayout has been run. The
       router's own DRC is the only one checked. It checks the register-file macros against
       the project's abstract with M4 blocked up to the macro edge (README, "Layout"), not
       against the platform's.
   * - Timing arc at the fast corner
     - The platform's fast library gives ``XOR2x1_ASAP7_75t_R``, ``XOR2x2_ASAP7_75t_R``,
       ``XNOR2x1_ASAP7_75t_R`` and ``XNOR2x2_ASAP7_75t_R`` a non-unate arc from A to Y beside
       their two unate arcs, and the slow library has no such arc. The timer drops that arc at
       BC and times the two unate arcs there, as at WC. The macros have one library for both
       corners, so they are timed with the same figures at BC as at WC.
   * - Memory-port proofs after the reservation change
     - After reservations began to end when their requester tag asks for another line, the
       ``tsd_mem_port`` tasks ``safety``, ``progress`` and ``reserve`` were proved and ``bmc``
       reached its 15 cycles, each alone with ``sby``. The ``reach`` task was stopped after
       900 s with two jobs on a loaded machine, before its verdict, and ``make formal`` was
       not run on this tree.
   * - Timing of the install claims
     - Measured by ``make synth`` on tree 3dd724b. The claims' wake register is the worst
       endpoint of the L1 and of both full-size builds (see "L1 timing before repair" under
       "Targets not met"), and the count of the older waiters was rewritten after that tree to
       take the S2 outcome out of it. The claims sit in ``tsd_tag_pipe``, which passes its layout on tree 3dd724b (setup
       +113.22 ps at WC). The exit from
       the install order, which came after tree 3dd724b, puts the claim hand-out of an install
       in front of the order's member register as well, and ``make synth`` has not measured it.
       The rewritten count was merged with those rules, and the merged module was proved equal
       to the module with the new rules and the old count (Yosys ``equiv_make`` and
       ``equiv_simple``, 3,205 points).
   * - Seed sweep at eight cores
     - ``make test-seeds`` has run every random mix on seeds 101 to 110, the 22 two-core ones
       and the 13 eight-core ones. On the merged tree the 220 two-core runs passed, and so did
       the 53 eight-core runs not made before (seeds 107 to 110 of all 13, and seed 106 of
       ``top_random_merge_l2_c8``, selected with ``SEED_TESTS``), with no failure. The
       eight-core runs on seeds 101 to 105, and 106 for the other 12 mixes, were made on an
       earlier tree and have not been repeated on the merged tree.
   * - Deepest fabric grant bound
     - ``make formal-full`` was stopped with ``progress_three_mem`` at 27 of its 29 cycles on
       this tree. An earlier run of that task took 31 minutes on a shared machine.
   * - Memory-side queue beyond simulation and the CI proofs
     - The fabric with the memory-side queue was synthesized alone (worst slack +455 ps before
       repair by both the layout estimate and the timing of the written netlist). ``make
       formal-full`` has not been run on it. On tree 3dd724b the fabric that contains it was
       laid out, proved equal to its RTL and simulated at gate level (README, "Layout"). ``top_reset_binv_l2_c8`` resets
       the L2 build three times with both entries of ``tsd_l2``'s queue holding a
       BackInvalidate not yet granted, and passed in the simulator on seeds 1, 2 and 3. It also
       passed under Verilator on seed 1 from random initial state (``dv/coverage.sh
       --report-only`` with the test alone, tree e4f0618), with two BackInvalidates queued at
       each of its three resets and 5,781 checks, in 95 s. Its bench took 1,355 s to verilate
       and 1,405 s to compile there, on a machine with a load of 15 to 65 on eight cores. The
       coverage figures of that single run mean nothing and were not kept. It stays out of
       ``make coverage-ci`` with the rest of the eight-core L2 bench. ``fabric_mem_collide``
       resets the fabric alone with two memory-side requests queued.
   * - Core counts 3 to 7
     - ``make lint`` builds ``tsd_top`` with 2 and 8 cores only, and ``make elab`` elaborates
       both builds at 8 and at 5 cores. Slang passed both builds at 3 to 7 cores and Verilator
       ``-Wall`` passed both builds at 3, 5 and 7 cores (tree b263d3b, by hand with the options
       of ``make lint``). Twelve top-level tests run at 3 and 5 cores, the random mix,
       ``bound_retry`` and ``maint`` in each build (:doc:`test_plan`, "Core counts"), and all
       passed in the simulator. They are left out of ``make coverage-ci`` and have not run
       under Verilator. Every other top-level test runs at 2 or 8 cores only, no test runs at
       4, 6 or 7 cores, and no build at 3 to 7 cores has been synthesized.
