Tsodilo-L1D specification
=========================

Tsodilo-L1D connects eight RV64 cores of four hardware threads each to memory. Each core has
a private 32 KiB 4-way L1 data cache with 64-byte lines. The eight L1s and the memory side
share a split-transaction snooping bus with up to 64 transactions in flight. In the L2 build the
memory side is a shared 1 MiB 16-way L2 in front of a 256-bit AXI4 master. In the bus-only
build the bus ends directly at the AXI4 master. Everything runs in one clock domain at
400 MHz.

The L1 is lockup-free: a miss of one thread never stalls a hit of another, and hits to other
lines proceed under any number of outstanding misses. The coherence protocol is MOESI with
transient states for a pending fill, a pending upgrade and a copyback in flight, after the
reference document "Cache for Multi-Threaded Processors on a Split-Transaction Bus" (sections
2 and 3). The memory model is RISC-V RVWMO with multi-copy-atomic stores, the A extension and
the Zicbom and Zicboz cache-block operations.

This document describes the design from the core port outward. You find the line states and
their transition tables in :doc:`protocol`, and the ports, the register map, the internal bus
interface and the perform-event record in :doc:`interface`.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - item
     - value
     - package name
   * - cores (top parameter ``NumCores``)
     - 8, 2 to 8 supported
     - ``MaxCores``
   * - threads per core
     - 4
     - ``ThreadsPerCore``
   * - physical address
     - 40 bits
     - ``PaddrW``
   * - L1 size, ways, sets, line
     - 32 KiB, 4, 128, 64 B
     - ``Ways``, ``Sets``, ``LineBytes``
   * - L1 MSHRs, targets per MSHR
     - 8, 4
     - ``Mshrs``, ``MshrTargets``
   * - store-buffer entries per core
     - 8
     - ``SbEntries``
   * - victim entries and supply entry per core
     - 4 and 1
     - ``WbVictims``, ``WbSupplyEntry``
   * - bus transaction IDs
     - 64
     - ``TxnIds``
   * - response channel
     - 256 bits, 2 beats a line
     - ``BeatW``, ``BeatsPerLine``
   * - snoop window
     - 5 cycles (T to T+4)
     - ``SnoopWindow``
   * - L2 (L2 build)
     - 1 MiB, 16 ways, 4 banks, 32 MSHRs
     - see the shared L2 section
   * - AXI4
     - 256-bit data, 5-bit ID, 4-bit WUSER and RUSER
     - ``AxiDataW``, ``AxiIdW``, ``AxiUserW``
   * - APB
     - APB4, 12-bit address, 32-bit data
     - ``ApbAddrW``, ``ApbDataW``

Units
-----

One L1 (``tsd_l1``) contains the core port, the tag and state pipeline, the data array, the
MSHR file, the store buffer, the snoop pipeline, the writeback buffer, the atomics unit and
the maintenance walker (``tsd_l1_maint``). The
bus fabric holds the arbiter, the snoop window, the ordering point, the ID pool, the response
channel and the completion channel. The memory side is the AXI4 memory port in the bus-only
build and the L2 banks in front of it in the L2 build. The APB register block holds
identification, configuration, the error log and maintenance.

Core port
---------

Each core has one request channel and one response channel. A request carries the thread, a
3-bit tag that is unique among the thread's outstanding requests, the operation, the AMO
function, the aq and rl bits, the fence predecessor and successor sets, the physical address,
eight byte enables and 64 bits of store data (``core_req_t``). The L1 drives one ready bit per
thread, so a full or blocked thread never holds back another. Behind the port each thread has
a small in-order request queue. A load to an empty thread queue enters S0 in the cycle it is
accepted, ahead of the queued requests of the threads that come after its own in the round
robin. Whether the load may go ahead (its byte enables, rl and older requests to its line) is
known too late in the cycle to choose the row that the arrays read, so the load's rows are read
in the slot it is given, and the slot stays empty if it may not go ahead.

A response carries the thread, the tag, the aligned 64-bit memory word and a status of
``RSP_OKAY``, ``RSP_ERROR`` or ``RSP_POISON`` (``core_rsp_t``). The channel carries one
response a cycle and has no backpressure. Responses of different threads come in any order,
and so do responses of one thread to different lines. Responses of one thread to one line come
in request order.

The byte enables you give a load, store, AMO, LR or SC must form a naturally aligned group of 1, 2,
4 or 8 bytes within the addressed word, and an AMO, LR or SC must use 4 or 8 bytes. A request
that breaks this, or has an unknown operation or AMO function, is malformed. It gets one
``RSP_ERROR`` response and has no other effect.

Tag and state pipeline
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - S0
     - Pick one pass: store-buffer drain, a thread queue head or a load accepted in this cycle
       (round robin), or maintenance. Drive the tag and data row addresses.
   * - S1
     - Tag row and data rows out, line state read, tag compare, way select of the row and
       word, MSHR, store-buffer and writeback-buffer match, hit or miss.
   * - S2
     - Syndrome, in-line correction and same-thread store-buffer forwarding on the word,
       response register. MSHR allocation, victim choice, tag and state write.
   * - S3
     - Response on the port. Store or AMO merge and re-encode into the row, row write launched.

AMOs take two more stages after S2, the ALU stage and the write stage. The AMO's row write
and its response leave from the write stage.

Tags live in two 1R1W register-file copies, one row per set with all four ways: the processor
copy and the duplicate copy that only the snoop pipeline reads. A tag row is written only when
a way is allocated, and the same row goes to both copies, so the snoop read port is never
taken. Line states are flops, one per line, written by the snoop pipeline, the processor pass
and the fill port with fixed priority: a snoop's change first, then the processor pass, then
the fill. Replacement is pseudo-LRU per set. A way in a transient state, with an MSHR, or held
by an LR/SC window is never a victim. A CBO leaves its line stable, so its way is found by tag
among the MSHR file's CBO lines. A CBO in S2 keeps its line's way from the pass behind it
whether or not it allocates, because its outcome comes too late for that pass's victim choice.
A walk pass counts as such a CBO only when it hit its own way (see "Maintenance").

A load hits in S2 when its line is readable: stable, waiting for an Upgrade (``LS_UPG_S``,
``LS_UPG_O``) or being copied out for a supply (``LS_COPY_O``, ``LS_COPY_I``). It responds as any hit
does (see "Response-time bound"). A copy-out writes the line state when it ends, so a load
to its set often replays by rule 2 while the copy lasts. Two cases keep a load off a readable line that has an MSHR: the MSHR
has committed, since its stores then perform in the line buffer, and the MSHR holds an older
load target of the same thread, which must answer first. Such a load merges or waits for the
install. A load that corrects a single-bit error writes the row back only on a stable line.

Loads to lines in transition differ for a supply and a victim. A line that is copied out for a
snoop keeps its tag and hits while it is readable. A dirty victim that is copied out has
already given its way to the new line at the miss allocation, whose tag replaced the victim's.
A load to the victim's line is therefore a miss to a line in this cache's writeback buffer,
and it waits until that victim entry is freed. The wait is bounded by the copy-out's
starvation bound (below) plus the time the victim's WriteBack takes to complete.

MSHR target service, fill row writes, victim copy-outs and snoop supplies take no S0 slot.
Line-buffer responses use response cycles that S3 leaves empty, half lines are written in idle
cycles of their bank, and the fill's final state has its own write port. A miss that finds no
free MSHR waits for a wakeup instead of re-entering S0. A pass that cannot finish (no MSHR, no
victim entry, a line in transition, a bank conflict) replays from its queue and blocks only its
own thread. Younger requests of that thread to other lines may pass it.

The pipeline has exactly five hazard rules:

1. A snoop's state change wins over a processor state write to the same line, and the
   processor pass replays.
2. A processor pass, a load included, replays if a state write to its set (a snoop's commit,
   the end of a copyback or a fill) lands between its S1 read and its S2 write.
3. A processor pass that would change the state or the data of a line with a snoop in the
   snoop window (T to T+4) replays. A data-writing pass (store, AMO, SC, cbo.zero) counts as a
   change until its row write lands, and is checked in every stage until then. An LR opening
   a window counts as a change. A load hit replays while the snoop is in the last two window
   cycles (T+3, T+4), because the snoop can commit in the load's S3 cycle, except when the
   load's own MSHR is in the window, since the fabric orders one request to a line at a time.
   A snoop that this cache kills through a latched kill
   (conditions 1 to 4 of :doc:`protocol`) is ignored. A snoop killed only because the supply
   entry is busy is not ignored.
4. Back-to-back passes to the same set see each other's tag and state writes through a bypass
   from S2 to S1. If the pass in S2 then does not write (it replays, or it is an SC that fails
   on its reservation), the pass behind it decides on the row as it was read. A maintenance
   walk pass decides the same way. It takes its line from the tag of its own way as S1 saw it,
   so it replays instead when the write that was not made is the tag write of a fill into its
   own way.
5. S0 issues no pass to a data row that has a write pending in S1 to S3 or in the AMO stages,
   whatever word the pass wants. A copy-out or supply read waits for writes pending to its
   line.

The snoop pipeline's state write is registered in the line-state unit and lands one cycle
after the commit that decides it, to keep the commit input off the line-state flops. A read in
that cycle sees the registered write through a bypass, so every read sees the state exactly as
if the write had landed in the cycle it was decided. The S2 decision does not compare the
snoop write of its own cycle. That write is either a commit, which arrives while its line is
in the last cycle of the snoop window, so rule 3 replays every pass that would change that line
or evict it, or the end of a copyback, on a line in ``LS_COPY_O`` or ``LS_COPY_I`` that no pass
changes or evicts. A pass's own write to another way of the set lands first. A pass
whose S1 read falls in the commit cycle replays by rule 2. Rule 1 keeps its meaning, for the
same line, and its assertion checks the commit cycle and the landing cycle. Fill writes are
compared in S2 by set as before.

Rule 5 covers the AMO's whole row until its write has landed (second review, case 4). A pass
to another word of the row would otherwise read the row before the AMO's write and merge the
old AMO word back.

Starvation. Every waiting line-buffer response, fill row write, copy-out and supply read has a
wait counter. When a counter reaches 8 cycles, S0 leaves the next slot of the needed resource
empty: no load is issued into the response cycle that the line-buffer response needs, and no
pass is issued to the bank that the fill, copy-out or supply needs. A waiting side-port user is
therefore served within 8 cycles plus the 3 cycles that an S3 row write already in flight can
still hold its bank, and a line-buffer response within 8 plus 6 cycles when a core-port
response is urgent at the same time.

Data array
----------

The array has two banks, selected by address bit 5 (the low and high 32 bytes of a line). Each
bank holds four way arrays of 128 rows by 288 bits: four SECDED (72,64) codewords, one half
line. Every macro write is a whole row. A load reads its bank's row in all four ways and S1
selects the hit way's codeword. A partial store reads the row in its own pass, and S3 writes it
back merged and re-encoded. A fill writes one row in each bank, and a supply or victim copy-out
reads one row in each bank, so a whole line moves in one cycle of each bank.

A correctable error is corrected in S2, logged, and the corrected row is written back through
the S3 write path. An uncorrectable word answers ``RSP_POISON``, is logged, and keeps its
poison as a poison codeword in the array, as a per-word poison bit on the bus and in the AXI
WUSER and RUSER bits, so it survives a round trip through memory.

MSHR file
---------

Each MSHR holds the line address, its request (ReadShared, ReadUnique, Upgrade, or a CBO's
command), its bus phase, its transaction ID, a 64-byte line buffer with per-word poison, and up
to 4 targets in arrival order from any threads: loads, store-buffer entries, AMOs, LR, SC and
CBOs. The line buffer always accepts both beats, so the bus never waits for an L1.

A load, a store drain, an AMO, an LR or an SC that finds a live MSHR for its line in S1 joins
it as a target in S2, provided the MSHR has not reached ``MPH_SERVE`` and has a free target
slot. Any thread may join any entry with a ReadShared, ReadUnique or Upgrade request, and no
pass joins a CBO's entry. A pass that finds the MSHR full or already serving waits for that
MSHR's install (``WAIT_INSTALL``) instead of replaying, and re-enters S0 on the install's line
wakeup. A merged target answers exactly as the first target does, also when the
entry snarfs another cache's data or its fill returns an error.

Requests that wait for an install are ordered by their first such wait, and a request keeps
its age through every replay until it merges, allocates or finishes. When an MSHR installs, the
oldest requests of that order on its line get a claim on the line for 32 cycles, as many as
keep the holders of the line at four (the targets an entry takes). Every request of the order
on the line counts, also one whose pass was woken early by another event and is in S2 with
another result or asleep on another wait, because a request left out would wait for one more
install. The holders of a line are the holders of its claims and
its kept holders (below). While a line has a holder, a pass that is not one of them replays
instead of allocating an MSHR on the line, upgrading it, merging into one or being refused an
MSHR. A pass of a thread or of the store buffer then waits (``WAIT_LINE``) until a holder gives
up its claim, an MSHR frees or its line is installed, because a store buffer under pressure that
replayed at once would take every pipeline slot from a holder. A walk pass is never a holder,
so it replays on a claimed line as well (``WAIT_NONE``).
A holder gives up its claim when it merges, allocates or finishes, so the holders come back
first, allocate the next MSHR of the line and merge into it.

A holder whose pass comes back within the 32 cycles and replays keeps its claim past them,
whatever the wait of the replay, until it merges, allocates or finishes. Without this, the
passes behind it could take the next MSHR of the line while it waits, and send it back to an
install wait. This holds also for a replay without a wait, which a snoop of the line in its
window or a snoop write under the pass causes about every five cycles when every L1 contends
for the line. Only four things end a claim before the holder's own success. The claim lapses
when the holder does not come back within the 32 cycles. It is given up when the holder is held
behind an older request of its own thread, because that request may need the line, and by a
load that waits for the store buffer to drain to the line (``WAIT_SB``), because the drain
needs the line. Any other replay of a kept holder waits for the bus, the snoop pipeline, the
writeback buffer, a free MSHR or another thread's LR/SC window, which closes by its time-out,
and none of them needs a pass that the claim holds off, so a kept claim cannot stop the line
for good. Last, a claim that is not kept ends when its MSHR installs again on another line
before the 32 cycles are over. A holder whose claim ends in any of these ways leaves the install order, and
it joins the order again as the youngest at its next install wait, so that a holder that lets
its claim go does not take the claims of every later install on the line. A reset clears every
claim, and a walk pass replays until the holders are served.
When a pass allocates an MSHR on a line, the kept
holders of the line are woken in the next cycle, so they come back and merge into it instead of
waiting for a free MSHR. The holders of an installing MSHR keep their claims for another 32
cycles, and they count among the holders of the line when the install hands out new claims. An
install on a line that has a kept holder hands out no new claim. A request whose pass waits
for the install of its line in the very cycle of that install counts among the waiters of the
install if it holds no claim, and a holder whose pass comes back in that cycle is kept and
takes no new claim, so that no slot holds a claim and is kept at once.
Every MSHR allocated on a held line therefore holds only holders, and all of them fit in it. A
CBO takes an entry of its own that no pass merges into, so a CBO among the holders serves only
itself.

A request therefore waits for at most 48 installs before it holds a claim and for at most 8
more as a kept holder. Every MSHR installs at most twice, once for its fill and once more for
the Upgrade after an ``LS_UPG_S`` fill. Before its claim, the request waits first for the MSHR
that made it join the order, and every later MSHR of the line is paid for by a request older
than it that left the order. While the line has a holder, only a holder allocates, and it
leaves the order as it does so. Every holder is older than every waiter of the line without a
claim, and every install on the line hands claims to its oldest waiters, so the line can be
free of holders and of MSHRs only after a holder has left without allocating. At most 23
requests are older, so the request waits for at most 24 MSHRs. As a kept holder it waits only
for the MSHR of its line and for those of the at most 3 other holders, because no holder joins
the line while a holder is kept. Four holders do not always share one MSHR, because a CBO takes
an entry of its own and a holder can come back after the MSHR of another holder has started to
serve, so an install can serve a single waiter. A holder that loses its claim by one of the
ends above is not covered by these counts. A solver proves both counts at a reduced size
(tasks ``free`` and ``returns`` of the install claim proof, see the test plan, "Formal
verification").

A pass that needs a new MSHR while none is free replays with ``WAIT_MSHR_FREE``, and the L1
records it in an age matrix of its waiters (the 16 queue slots, the 8 store-buffer entries and
the maintenance walker).
While any waiter is recorded, only the oldest one may allocate: its wakeup and its S2 allocation
are gated on being the oldest, and every other pass that needs a new MSHR is refused, also a
pass that has never waited. A waiter keeps its place through every replay and leaves the matrix
only when its pass merges, allocates or finishes, so a request joins the matrix at most once.
The walk leaves it once its position is done. A waiter whose pass is held off a claimed line is
passed over at once, because it cannot allocate before the holders do. If an MSHR stays free for
64 cycles without the oldest waiter coming back (it can be held behind an older request of its
own thread, or wait for an install), that waiter is passed over: it keeps its place, and the
next waiter in age order may allocate. A passed-over waiter is eligible again as soon as its
pass comes back to S2 and is refused. When every waiter has been passed over, the order starts
again from the oldest. No waiter is removed for lack of a result, so a waiter is overtaken by
at most the 24 waiters older than it, each taking one MSHR.

Stores, AMOs, LR and SC need the line unique. A request may change only before its grant, so
such a target merging into a ReadShared that is still waiting turns it into a ReadUnique. One
that merges after the grant, or into a snarfing MSHR, keeps the ReadShared (design review
DR-04). If the fill installs E, the target performs in the line buffer and the line installs
M, or E when no target wrote it. If it installs S, the MSHR serves the targets ahead of the
first such target, installs the line in ``LS_UPG_S`` and stays allocated as an Upgrade for
that target and the ones behind it, which it serves after the Upgrade commits. From its
commit, or the commit it snarfs, until its final state is installed, an MSHR kills every other
request to its line (design review DR-01).

Targets are served in arrival order from the line buffer, one a cycle. A load target needs a
free response cycle and is counted by the response-port wait counter like any line-buffer
response. A store target merges its bytes into the line buffer and performs there. An atomic
target runs in the atomics unit on the line buffer's word (see "Atomics unit"). Because a
thread's loads to one line join in program order, and a load that matches its own thread's
store-buffer bytes on a missing or pending line replays until those entries have merged into
the MSHR, target order equals program order for each thread.

A fill that returns an error answers every load, AMO, LR and SC target ``RSP_ERROR`` and
finishes every store target with an error. It installs ``LS_I`` in the allocated way and frees
the MSHR, so the next access to the line misses and fetches it again.

Snarf (reference section 2.2, read miss). When another cache's ReadShared commits while this
cache has an MSHR that waits for the bus on the same line with only load targets, this cache
asserts shared at T+3, records the transaction ID, withdraws its own request and takes that
transaction's beats as its own fill. Both caches install S. If the fabric grants the withdrawn
request anyway, the L1 kills it itself at T+3.

Store buffer
------------

Each core has 8 store-buffer entries, each one aligned 64-bit word with a byte mask. A thread
may take an entry only if every other thread that has none could still get one. Entries
coalesce the same thread's stores to the same word while not draining, and drain oldest first
per thread through the pipeline. A drain that hits a writable line performs the store. Any
other drain merges into an MSHR as a target. Store-buffer data is forwarded only to the
thread that wrote it, byte by byte, and only from entries older than the load. Other threads
of the core read the cache, because they are other harts.

Writeback buffer and supply entry
---------------------------------

The writeback buffer has four victim entries and one supply entry per core. A dirty victim is
copied into a victim entry by a copy-out (rule 5), the line leaves the array, and the entry
requests a WriteBack. Until its WriteBack commits the entry is the owner of its line: it
answers owner (and shared for ReadShared) and supplies data. A ReadUnique, CleanShared or
CleanInvalid takes its data and cancels the WriteBack; an Upgrade, MakeUnique or MakeInvalid
cancels it without data. Once ordered, the entry kills every request to its line until the
memory side acknowledges the write (reference section 2.2, update acknowledgment). The
writeback buffer takes the completion broadcast through a register, so a victim entry is freed,
and stops killing, one cycle after the acknowledgment. A CBO's MSHR completes in the cycle of
its acknowledgment.

The supply entry takes the row pair of an O or M line that must supply at a commit, including
a line of this cache's own CBO. It is never used by victims, so a supplier never waits for a
victim to drain. While it is busy, a command that would need a supply from this cache is
killed at T+3 (design review DR-09).

After the copy for this cache's own cbo.clean the line is clean, because memory now holds it.
An M line becomes E. An O line becomes S when another cache answered shared at the commit,
and E otherwise. The line is therefore not written back again until a new store makes it
dirty. The state is chosen at the commit from the commit's shared bit and written when the
copy has been read, as for any supply.

L1 bus requests
---------------

The bus port of an L1 presents one request at a time, from its 8 MSHRs and 4 victim entries
(``src_tag`` 0 to 7 and 8 to 11), and holds it until its grant. In the grant cycle it picks the
asking entry that no other asking entry is ahead of in a registered age order, and presents
it in the next cycle. The order changes in two cases:

* A request that starts (an entry asks and was not killed since its last grant) goes behind
  every other entry, in the cycle it starts, so it is never picked ahead of an entry that
  already waits.
* The entry granted goes behind every other entry, also behind a request that starts in the
  same cycle.

A killed entry asks again in the cycle after its commit without moving, so its retry keeps its
place: it stays ahead of every request that started or was granted after its grant. Killed
requests are therefore presented in the order of their grants. An entry that gives up its
presented request before the grant (an MSHR that answers shared to another ReadShared) is
not killed, so when it asks again it starts anew and goes behind. If the fabric grants the
request it gave up, that grant is the entry's one grant ahead of any entry that waits.

While an entry asks, every other entry of the L1 is therefore granted at most once, the
grant of a given-up request included, so a waiting request or retry is presented within 11
grants of its own L1. The checker ``tsd_l1_bus_port_chk`` asserts this in every simulation
(``a_served_once``), with the age order and the invariants the count rests on. ``make
formal`` proves the count on the port by k-induction (``tsd_l1_bus_port``, ``order``), with
requests that may drop before their grant.

Atomics unit
------------

AMOs, LR and SC run in the L1 once the line is held E or M. An atomic goes through S0 to S2
like a load, reading its word and row, and then through two stages of its own: A1, which holds
the AMO ALU, and A2, which writes the merged and re-encoded row through the pipeline's write
port and answers the core. An AMO or SC that hits E turns the line to M in S2. Rule 5 holds the
whole row from the atomic's S0 until its A2 write, and S0 issues nothing in the cycle after an
atomic, so that no S3 write or response meets the A2 write or response.

An atomic that misses, or hits S or O, becomes an MSHR target. Where an MSHR for the line is
live it joins that entry under the merge rules of the MSHR file, as a store does, and otherwise
it allocates a ReadUnique or an Upgrade. An LR takes the same path as an AMO or SC rather than
merging like a load, because its window must open on a line held E or M (a window on an S line
would leave the SC to win an Upgrade inside it). An atomic of another thread that would join
an MSHR while a window protects the line replays instead, as it would on a hit.

When the data is in, the MSHR serves its targets in arrival order. It hands an atomic target's
word to A1 and waits for the result from A2 before it serves its next target, so a younger
target of the same MSHR sees the new word. An atomic target skips rule 3, since the MSHR kills
every snoop to its line from its commit to its install. The atomic answers from A2, and the
line installs M when a target wrote it. The pipeline leaves the response port free in the
cycle such an answer takes it. Any pass in A2 holds the port for its cycle, also one that rule 3
drops there, because the drop comes too late in the cycle to hand the port to a line-buffer or
local response. The port is then unused for that cycle, which the bounds above already count as
an A2 answer.

Merging keeps every ordering rule. The thread queue applies aq, rl and RCsc order when it issues
an atomic, so a merged atomic performs at the same point of its thread's order as one that
allocated. An atomic waits for its thread's older requests to its line and holds the younger
ones until it answers, so it never shares an entry with another target of its own thread.
Between threads, arrival order is the order of performance: a store, AMO or successful SC of
another thread served ahead of an SC ends the SC's reservation, and the SC fails.

A failed SC answers 1 and writes nothing; a successful SC answers 0. An SC without its
reservation fails in S2 without a bus request, whatever the line's state. An AMO or LR that
reads a poisoned word answers ``RSP_POISON`` and writes nothing, and such an LR sets no
reservation.

LR fetches the line unique and sets the thread's reservation. An LR served as an MSHR target
sets it in A2 and opens its window in A1, exactly as an LR that hits. Every LR replaces its
thread's reservation. An LR that sets none, because a clearing event meets its line in S2, A1 or
A2, it reads a poisoned word or its fill returns an error, leaves the thread with no
reservation. The reservation is cleared
by the thread's SC, by another thread's store, AMO, SC or cbo.zero to the line, by a snoop that
invalidates the line, by the commit of a cbo.flush or cbo.inval of the line from any thread of
this core (the thread's own included), and by eviction. Every reservation on the line ends
together, since each of these takes the line away or writes it. After an LR responds, the line is protected by a
forward-progress window of ``LRSC_WINDOW`` cycles (128 after reset). During the window every
snoop to the line is killed, ReadShared included, other local threads' stores, AMOs and CBOs to
it replay, and it cannot be evicted. An SC inside the window therefore always completes in the
L1. The window closes at the thread's SC, at the thread's next request other than an SC or a
fence, or at timeout. Because the core port takes younger requests of the thread while its LR
waits in an MSHR or passes through the pipeline, such a request can be accepted before the
window opens. An LR passed in this way opens no window, and it still sets its reservation. An SC or a
fence accepted before the LR answers does not stop the window, because the SC is the request
that the window serves. The count stops while the thread's SC is in S1 or S2, so an SC that
reached the pipeline in time is never failed by the timeout. The window opens in A1, where the
LR also replays if a snoop it does not kill is in the snoop window (rule 3).

Once a window has killed a snoop or replayed a local request, no new window opens on that line,
for any local thread, until the killed request has committed or the replayed request has
ended (second review, case 2). The L1 records the line and clears the block when a transaction
of another agent to the line commits or when the replayed request ends. A store ends when it
performs or is dropped by a fill error, an AMO or SC when it answers, and a CBO when its MSHR
answers it after its commit. An LR in that time
still sets the reservation, without a window. The L1 holds one such block per thread, so a
thread whose window left a block opens no window on any line until it clears. A kill or replay
in the cycle an LR enters A1 counts already, whether it hits the LR's line or the thread's old
window.

An SC that finds its reservation gone fails without bus traffic. An SC on a line that was
downgraded to S or O issues an Upgrade, or joins the Upgrade another thread has issued. If the
Upgrade loses the line before its commit, its requester kills it and the SC fails. The
invalidation that took the line has already cleared the reservation, so the MSHR, which
continues as a ReadUnique, serves the SC as a failure, whichever thread allocated it.

Livelock bound. A window kills snoops and replays writes on its line for at most
``LRSC_WINDOW`` cycles. Before another window can open on that line, every request it killed
has committed and every write it replayed has performed, and a killed request is aged, so it
wins arbitration within the fabric's bound. An LR/SC pair whose LR opened a window and whose SC
follows within the window with no request between them succeeds. While threads contend on one
line, at least one SC succeeds or one killed or replayed request completes in every
``LRSC_WINDOW + G + 5 + D`` cycles, with ``G`` and ``D`` as in the response-time bound below, so
the line never livelocks and every request to it meets at most one window per attempt.

Snoop pipeline
--------------

The snoop pipeline takes one broadcast a cycle. At T it reads the duplicate tags. At T+1 it
compares tags and reads the line state, and matches the MSHRs and writeback entries; the kills
of conditions 1 to 4 in :doc:`protocol` are latched here. At T+2 it combines the answer,
adding the supply-busy kill (the supply entry counts as busy from an owner answer to an earlier
transaction until that one is killed or its last beat is taken), and at T+3 it drives shared,
owner and kill. At T+4
it applies the commit's state change. A supplying M or O line enters copyback in flight, its
row pair is copied into the supply entry when no write to the line is pending, and the line
takes its final state.

Bus fabric
----------

Transactions: ReadShared, ReadUnique, Upgrade, MakeUnique (cbo.zero), WriteBack, CleanShared
(cbo.clean), CleanInvalid (cbo.flush), MakeInvalid (cbo.inval) and BackInvalidate (from the
L2). Arbitration takes two registered cycles:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - event
   * - A1
     - Each pending request is compared with the lines in the snoop window and with the other
       pending requests and registered as a match matrix.
   * - A2
     - One winner over the 8 L1s and the memory side, masked by the matrix and by the previous
       grant of an L1: a BackInvalidate first, then aged requesters oldest first, then round
       robin. No grant without a free ID.
   * - T
     - Address broadcast to every agent: ID, requester, its source tag, command, line.
   * - T+3
     - Every agent's shared, owner and kill.
   * - T+4
     - Commit or kill, the ordering point. Commits happen in broadcast order.

The commit's shared and owner bits combine every agent's answer but the requester's. For
CleanShared and CleanInvalid the requester's owner answer counts as well, because the
requester then supplies its own dirty line to the memory side and the transaction moves data.

No two transactions to one line are ever in the window together, and an ordered transaction
kills later ones to its line until it completes, so each line has at most one ordered
transaction in progress. A transaction that moves data is in progress from its commit until
its last beat, and a WriteBack, or a CleanShared or CleanInvalid with an owner, until the
memory side's acknowledgment reaches its requester. The requester's own later requests are
killed as well. An L1's WriteBack is killed while its CleanShared or CleanInvalid with data
waits for the memory-side acknowledgment, and its MSHR requests are killed while its WriteBack
of the line does. A killed transaction frees its ID and gets no data.

A requester ages when its transaction is killed, and whenever it holds a request that A2
does not grant, whether its line was blocked, another requester won or no ID was free. It
stays aged until its next grant. A2 takes a BackInvalidate first, then the aged requesters
oldest first, then round robin among the requesters that are not aged. Requesters that age
in the same cycle follow the round-robin order after that cycle's winner, and a winner that
ages in that cycle (its earlier transaction killed) goes behind them.

Line order. Aging orders only the requesters that ask in the same A2 cycle. A killed request
is presented again only behind the other entries of its own L1, so without an order another
L1 could take the line again with a new request each time its holder installs. The fabric
therefore records, for each L1, its oldest request that was killed for its line. A request is
killed for its line when another L1 answers kill, or when the line order itself kills it. The
record holds the line, the requester tag and whether the command was a ReadShared, and it is
made at T+4 of the kill when the L1 holds no record. Records are kept in the order they were
made. At T+2 the fabric compares each L1 request in the window with the records and kills it
at T+3 when another L1 holds a record on its line that is older than any record of its own L1
on that line. It never kills a WriteBack or a memory-side request, because the holders of the
line may need them to give it up. A request killed this way is killed for its line, so its L1
takes a record behind the others. The compare is made at T+2 rather than at T, because a
record is written at T+4 and the next broadcast to the same line can come three cycles after
the broadcast that was killed.

A record ends in any of these cases:

* a request of its L1 other than a WriteBack commits unkilled on the recorded line;
* another L1's ReadShared of the line commits unkilled while the recorded command is a
  ReadShared and the L1 answered shared, because its request then snarfed the data;
* its L1 broadcasts the recorded tag on another line, or another of its entries for the
  second time since the recorded tag was last broadcast, because the L1 bus port grants no
  other entry twice while a killed request waits;
* its L1 has not been broadcast for 2,047 cycles, which is longer than the retry bound
  ``5 + G`` of eight L1s in the L2 build.

An L1 holds one record. When several of its requests are killed on different lines, only the
first is recorded, and the others are killed and retried as before until the record ends.
The next request of the L1 killed for its line after that takes the record. The oldest record
on a line is never killed by the order, so its request is held back only by the transactions
that hold the line, which complete without the order. Each other L1 can therefore take a
recorded line at most once with a request before the recorded request commits. Its request
commits only with an older record of its own, which then ends, and a later request of that L1
to the line is killed and recorded behind.

Memory-side queue. The memory side shows the fabric two requests, its head
(``mem_bus_req_i``) and the request queued behind it (``mem_bus_next_i``), so that it can be
granted in adjacent cycles. It holds both until the head's grant is seen, and in the cycle
after that it shows the next request as its head. Next is valid only with a head. A1 registers
the memory side's first request not yet granted: the head, or next while the head's grant is
being seen. In a cycle in which A2 grants the memory side, A1 registers the request behind the
one granted instead, and it compares both candidates with the window and the other requests so
that the choice comes late. Every pair match in A1 is taken against the A2 copies, not against
the requests shown, so in the cycle the head wins, an L1 request beside it is matched against
the head's line and is masked in the next cycle, and the second candidate is matched against
it as well. The memory side is therefore granted at most twice in a row and at
most twice in any three cycles (``MemGrantRun`` and ``MemGrantSpan`` in
``tsd_bus_fabric_bound_pkg``). An L1 keeps showing its request in the cycle its grant is seen,
so A2 masks the L1 in that cycle and A1 drops the copy it takes then. An L1 is therefore never
granted in the two cycles after its own grant. The queue changes only how often the memory side
is granted, not a command, a kill rule or a presence rule, so the protocol models do not model
it.

Grant bound. A winner leaves the aged order and can only rejoin it behind every requester
aged before it. Once a request has lost one A2 cycle it is aged, so every other requester is
served ahead of it at most once. A requester that is not ahead of it wins only in a cycle in
which the waiting request is blocked, and then on another line, so it does not lengthen the
wait. A requester served ahead costs at most five A2 cycles: the cycle it wins and four
cycles in which a shared line is blocked. This holds for memory-side grants in adjacent cycles
as well, because no two of them are on one line, so at most one of them shares the waiting
request's line. A request first held in cycle P is compared in A1
in P and can win in A2 in P + 1, and a line broadcast just before can block it for four A2
cycles, so with nobody ahead it is broadcast by P + 6. A retry follows the kill at commit
cycle K one cycle later. With B grants to the memory side (BackInvalidates, which bypass the
order, and memory-side requests ahead in it) and F cycles without a free ID while the
request waits, the broadcast comes by:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - request
     - broadcast at the latest
   * - L1 request held from cycle P
     - P + 6 + 5 (NumCores - 1 + B) + F
   * - L1 retry after a kill at commit cycle K, presented from K + 1 and held
     - K + 7 + 5 (NumCores - 1 + B) + F
   * - memory-side request held from cycle P
     - P + 6 + 5 NumCores + F
   * - BackInvalidate held from cycle P
     - P + 6 + F

A memory-side request queued as next is counted from the cycle it becomes the head. It can be
granted earlier, in the cycle in which the head's grant is seen.

In the bus-only build the memory side makes no requests (B = 0), so with eight L1s a held
request waits at most 41 cycles and a retry 42, plus F. The constants and these formulas are
in the package ``tsd_bus_fabric_bound_pkg`` (``rtl/checkers``). The fabric's checker and the
fabric testbench take them from there, and so can the top-level response check. The held bound is
proved to a bounded depth with two and three L1s and the memory side (see
:doc:`test_plan`, Formal verification).

The response channel carries one 256-bit beat a cycle, out of order, without backpressure to
receivers. Every receiver reserves space before the commit. Sources (supplying L1s, the
memory side, WriteBack and CBO data on its way to memory) present beats, and the fabric picks
one round robin; a line's two beats are sent back to back. The completion channel carries one
memory-side write acknowledgment a cycle, addressed to the requester and its entry.

Memory side
-----------

Bus-only build. The AXI port takes committed reads without an owner (a two-beat INCR burst of
32-byte beats) and WriteBack and CBO data (full-line writes, WSTRB all ones), and
acknowledges a write on the completion channel after its BRESP. Each line in flight holds one
of 32 read or 32 write slots, one AXI ID each. It kills a transaction it has no slot for.

The first read and the first write of each L1 killed for want of a slot take a reservation of
that L1 (its requester tag and line). The requests of the L1 killed for want of a slot while
its reservation is taken are recorded by requester tag in the order of their kills. When the
reservation ends, it is handed on to the oldest recorded request, which learns its line at
its next broadcast. While a recorded request waits, every later request of its L1 is killed
for want of a slot even when a slot is free, and is recorded behind it, so that each other
request of the L1 takes the reservation at most once ahead of a waiting one. A recorded
request keeps its place until its transaction commits unkilled. When it finds a free slot
without the reservation, it stays in the record on its way to the commit, and the reservation
is not handed on past it meanwhile. When another agent kills it at that commit, it waits again
in its old place. It leaves the record earlier only when it is handed the reservation or when
its L1 broadcasts its requester tag on other business (a command that needs no slot of this
kind). From 96 cycles after the kill or the hand-on, a reservation
keeps a slot for its requester: a transaction without a held reservation of its own takes a
slot only while more slots are free than are held. The requester takes a free slot when it
comes back while more slots are free than there are older held reservations of other L1s whose
requesters have not yet taken one, so that the held reservations are served in the order of
their holds (see "Response-time bound").
The reservation ends when the requester's transaction commits unkilled, or when the requester
has not been broadcast for 511 cycles, which is longer than the retry bound ``5 + G`` of
eight L1s. A requester broadcast in the cycle its reservation would expire keeps the
reservation. A transaction killed by another agent keeps its reservation. The hold starts late so
that most killed requests find a slot on their own, because a slot kept idle for each kill from
32 cycles on took ``top_perf_stream_c8`` to 81.9 percent busy, below its target.

A reserved request can also end without a commit of its own, for example when its MSHR snarfs
another L1's ReadShared. The memory side cannot see which agent answered shared, so it ends
the reservation when the broadcasts of the requester's L1 show that the request is gone:

* the L1 broadcasts a request with the same requester tag on another line, or one on the same
  line with another tag, because an L1 has one request per line and a tag names one entry;
* the L1 broadcasts the reserved requester tag with a command of another kind (a write for a
  read reservation, or the reverse), or one of its other entries for the second time since the
  reserved request was last broadcast. The L1 bus port grants every other entry at most once
  while a killed request waits for its retry (see "L1 bus requests"), so the reserved request
  no longer asks;
* another agent's command other than a ReadShared commits unkilled on the line, and the
  reserved request is a WriteBack, because the victim then gives its line up.

Every broadcast of the L1 counts for the second case, whatever its command. When the broadcast
that ends a reservation is itself killed for want of a slot, the reservation goes in the same
cycle to the oldest recorded request, or to the broadcast request when none is recorded. A
reservation left by a request that ended without a commit
therefore ends at the latest at the second retry of another killed request of its L1. A
ReadShared that holds a store target answers no shared and does not snarf, and it keeps its
reservation when another agent's ReadShared of its line commits with shared.

L2 build. The four banks of the shared L2 are the memory side, and the AXI port sits behind
them. The next section describes them.

Shared L2
---------

The L2 build puts a shared 1 MiB, 16-way, inclusive L2 with 64-byte lines between the bus
fabric and the AXI port. It is one agent on the bus (``MemAgent``) with the same ports as the
memory port of the bus-only build, so the fabric is the same in both builds. Inside,
``tsd_l2`` holds four banks (``tsd_l2_bank``), interleaved on a hash of the line address, and
the logic that merges their answers, requests, beats and completions onto the agent ports and
their reads and writes onto the AXI port.

.. list-table:: L2 parameters (``tsd_l2_pkg``)
   :header-rows: 1
   :widths: 44 16 40

   * - item
     - value
     - package name
   * - banks, selected by the bank index below
     - 4
     - ``L2Banks``
   * - sets per bank, selected by the set index below
     - 256
     - ``L2Sets``
   * - ways
     - 16
     - ``L2Ways``
   * - tag, line-address bits 33 to 10
     - 24 bits
     - ``L2TagW``
   * - MSHRs per bank (32 in all)
     - 8
     - ``L2Mshrs``
   * - hit-data queue per bank
     - 4 lines
     - ``L2HitLines``
   * - reset sweep per bank
     - 256 cycles
     - ``L2SweepCycles``

The bank and set indexes are the low line-address bits folded with the tag by XOR. With ``a``
the line address (byte address bits 39 to 6) and ``t = a[33:10]`` the tag:

.. list-table:: L2 index hash (``l2_bank_of``, ``l2_set_of`` in ``tsd_l2_pkg``)
   :header-rows: 1
   :widths: 20 80

   * - index
     - bits
   * - bank
     - ``a[1:0]`` XOR each of the twelve 2-bit fields of ``t`` (``a[11:10]``, ``a[13:12]``, up
       to ``a[33:32]``)
   * - set
     - ``a[9:2] ^ a[17:10] ^ a[25:18] ^ a[33:26]``

Only tag bits enter the folds, so the tag, set and bank still name exactly one line, and the
line of a way is rebuilt as ``{t, set ^ fold8(t), bank ^ fold2(t)}`` (``l2_line_of``). Without
the folds, per-thread buffers that start on large power-of-two boundaries, which software
commonly uses, fall into the same set and bank: 32 threads whose data sits at a multiple of
4,096 lines then share 16 ways of one set, and one bank takes every miss. Lines that are
consecutive in memory still go to the four banks in turn, because the fold of a tag is the
same for all of its 1,024 lines.

Arrays
~~~~~~

Every array of a bank sits behind the RAM wrappers. The tag array holds, per set and way, the
24-bit tag and three state bits: valid, dirty (newer than memory) and in-L1 (the line may be
held by an L1). It is a one-read one-write array of 256 rows by 16 ways of 32 bits, built from
8 columns of two stacked 128x64 register-file macros, each 64-bit column holding two ways and
written with the macro's per-bit mask, so a way is written without a read. The read port
serves the lookup, and the write port takes the state writes, so a lookup is never held off by
a write.

Each way of the data array is three single-port macros of 256 rows: two 256x256 macros hold
line bytes 0 to 31 and 32 to 63, and one 256x64 macro holds the 64 check bits of the eight
SECDED (72,64) codewords. The single-port macros have no write mask, and a 72-bit codeword
row does not tile a 256-bit macro, so data and check bits sit in separate macros and the L2
writes only whole lines. Each way is its own set of macros, so a read of one way and a write
of another proceed in the same cycle. A poisoned word is stored as its poison codeword (every
check bit inverted), as in the L1.

Lookup pipeline
~~~~~~~~~~~~~~~

Every bank takes every broadcast and answers it at T+3, but acts on it, and may kill it,
only when the line's bank index equals its bank number. The lookup runs in the snoop window,
in parallel with the L1s:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work in the bank
   * - T
     - Bank and set index of the broadcast line, tag row read.
   * - T+1
     - 16-way tag compare, hit and hit way, with state writes of cycles T and T+1 to the
       set forwarded into the row. The line is compared with every MSHR's line and victim
       line, and the ways of the set held by MSHRs are found.
   * - T+2
     - Kill decision, MSHR and hit-queue reservation, victim class for a miss. The hit
       way's three data macros are read.
   * - T+3
     - Answer on the bus (kill, never shared or owner). Victim way picked within the class.
       Data out of the macros and way selection.
   * - T+4
     - Commit. SECDED syndrome and in-line correction of the eight words into the reserved
       hit-queue entry. State write registered for T+5, MSHR allocated.
   * - T+5
     - Beat 0 of a committed read hit presented on the response channel, beat 1 in the cycle
       after it is taken.

The row read at T is kept with the transaction until its commit, and every state write to the
set in that time is applied to it, so the commit acts on the state as it is then. The result is
dropped when the transaction is killed or an L1 answers owner. ``tsd_l2_lookup`` holds the
stages and their registers, and ``tsd_l2_commit`` decides the T+4 actions (state write, MSHR
allocation, hit-queue send or drop) from the T+4 register and the commit.

Transactions
~~~~~~~~~~~~

The bank answers only kill. It never answers shared, so an L1 that reads a line no other L1
holds installs it E, and it never answers owner, because an L1 owner's data is newer than
the L2's. What the bank does at the commit:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - command
     - L2 lookup
     - at the commit and after
   * - ReadShared, ReadUnique
     - hit
     - Without an owner, the bank sends the corrected line from its hit queue. With an owner,
       the L1 supplies and the queued line is dropped. In-L1 is set.
   * -
     - miss
     - An MSHR is allocated with the line and a victim way. It reads the line over AXI and
       evicts the victim at the same time (see below). In the cycle the last AXI beat
       arrives, beat 0 goes to the requester and, when that beat comes in the cycle after
       the first, the line is loaded into the array's write stage with in-L1 set and dirty
       clear. A line whose last beat comes later is loaded from the next cycle on. Beat 1
       follows beat 0 in the next cycle.
   * - Upgrade
     - hit
     - Nothing. An Upgrade cannot miss, because its requester holds the line.
   * - MakeUnique
     - hit
     - In-L1 is set. The L1 requester zeroes its own copy and owns it.
   * -
     - miss
     - An MSHR is allocated as for a read miss, but without an AXI read: the line is
       written as zeros, dirty and in-L1, once the victim is out.
   * - WriteBack
     - hit
     - An MSHR takes both beats, writes the line, sets dirty, and then sends the completion.
       In-L1 stays set, because other L1s may still hold the line shared.
   * - CleanShared
     - hit, clean
     - Without an owner, nothing; the CBO completes at the commit. With an owner, an MSHR
       takes both beats, writes them over AXI and into the array, and sends the completion
       after BRESP. The L2 copy must be brought up to date because the owner can be an
       unordered victim, which the CleanShared cancels, so no WriteBack follows.
   * - CleanInvalid
     - hit, clean
     - The L2 copy is invalidated at the commit. With an owner, an MSHR takes both beats,
       writes them over AXI and sends the completion after BRESP.
   * - CleanShared, CleanInvalid
     - hit, dirty
     - Killed at T+3. If an MSHR is free, it takes the line, reads it from the array, writes
       it over AXI and clears dirty after BRESP. The retry then finds the line clean.
   * - MakeInvalid
     - hit
     - The L2 copy is invalidated at the commit, dirty or not. The line's value is then the
       one in memory, as for the L1 copies.
   * - any CBO
     - miss
     - Nothing. No L1 can own a line the L2 does not hold.
   * - BackInvalidate
     - own
     - The MSHR that requested it takes the outcome (see below). The bank never kills its own
       BackInvalidate.

By inclusion, a read with an owner, a WriteBack and an Upgrade always hit. The bank's checker
asserts this.

A cbo.clean or cbo.flush therefore responds at the core only after every dirty copy, in an L1
or in the L2, has reached memory and been acknowledged by BRESP, and after a cbo.flush or
cbo.inval no copy is left in the L2 (second review, case 1). A non-coherent reader of memory
sees the cleaned data, and a DMA write to memory followed by a cbo.inval is read back from
memory.

Kill rules
~~~~~~~~~~

The bank answers kill at T+3 when any of these holds at T+2:

1. The bank is sweeping its tags.
2. An MSHR holds the line as its line or as its victim (a line being filled, evicted, written
   or cleaned). The bank's own BackInvalidate is the exception.
3. An older transaction in the bank's pipeline that may still allocate an MSHR chose the
   line as its victim, or an older maintenance walk pass took the line. The transaction right
   ahead picks its victim way at T+3, in the same cycle as this decision.
4. The command needs an MSHR and every MSHR is in use, reserved by an older transaction in
   the pipeline or held for another L1's MSHR reservation. Reads and MakeUniques that miss,
   WriteBacks, and CleanShared and CleanInvalid that hit need one.
5. The command is a ReadShared or ReadUnique that hits and all hit-queue entries are in use or
   reserved.
6. The command is a CleanShared or CleanInvalid that hits a dirty line.

A reservation is taken at T+2 and released at T+4 when the transaction is killed or does not
need it (a read hit that an L1 owner supplies). A transaction the bank kills is retried by
its requester with aging, as every killed transaction is.

The first request of each L1 killed by rule 4 takes an MSHR reservation of that L1 in the bank,
as the memory port does for its slots, with a hold that starts 224 cycles after the kill. A
held reservation is counted as one more reserved MSHR for every other transaction and for the
maintenance walk, and its own requester needs more free MSHRs than there are older held
reservations whose requesters have not yet taken one, as in the memory port. The bank records the later
kills of the L1 by rule 4 and hands the reservation on in their order, and it kills a request
of the L1 by rule 4 while an older one is recorded, as the memory port does. The reservation
ends at the requester's unkilled commit, with an MSHR or on a hit, or after 2,047 cycles without its
requester, which is longer than the retry bound ``5 + G`` of eight L1s in the L2 build. It
also ends in the cases of the memory port's reservation that show the request gone (see
"Memory side"), and every bank watches every broadcast of the L1 for them, also those to the
lines of other banks.

MSHRs and eviction
~~~~~~~~~~~~~~~~~~

Each bank has 8 MSHRs. An MSHR holds its line, its set and way, the victim's tag and state,
the transaction ID and requester, and two line buffers: a fill buffer for data coming in
(AXI read data, WriteBack data) and a victim buffer for data going out over AXI (a dirty
victim, a line being cleaned, CBO data from an L1 owner). MSHR ``m`` of bank ``b`` owns AXI
read ID and AXI write ID ``8 * b + m``, so the 32 MSHRs use exactly the port's 32 read and
32 write IDs. The L2's reads and its own writebacks never wait for each other's IDs, and an
MSHR never waits for an ID at all, so they cannot deadlock on them. A way held by an MSHR is never chosen as a victim.

The victim class is chosen at T+2 among the ways of the set that no MSHR holds, that no older
transaction in the pipeline hits, chose or took, and whose state is not written in that cycle:
an invalid way first, then a way without in-L1 that is clean, then one without in-L1 that is
dirty, then any. At T+3 the bank takes the first way of the class at or after a rotating
pointer, which moves on at every allocation. It leaves out the way that the transaction right
ahead picked in the same set, and when that empties the class it takes the first such way of
all the ways left at T+2. The pick is registered apart from the class to meet the clock.

A miss allocates at its commit. In the same cycle the MSHR queues its AXI read, and when the
victim has in-L1 set it requests a BackInvalidate for the victim line, so the BackInvalidate
overlaps the AXI read. The BackInvalidate wins arbitration over every L1 request. If it is
killed (an L1 has the victim line in transition), the MSHR requests it again. At its commit
every L1 copy goes to I, and a dirty L1 copy is supplied to the L2 as two beats, which the MSHR
takes into its victim buffer. A victim that is dirty in the L2 and was not supplied by an L1 is
read from the array into the victim buffer. A dirty victim is then written over AXI. The fill
is written into the array only after the victim has left it, and the tag is written after it.
The MSHR is freed when the fill and the tag are written and the victim's write has its BRESP,
and it holds both its line and the victim line until then. An MSHR that finishes in cycle
``t`` is counted free by the reservation at T+2 = ``t``, because that reservation allocates at
T+4, when the entry is idle. A lookup of the victim line
therefore never finds the victim's tag still in the array after the MSHR has let the line go.

Every state change of a way while an MSHR holds it (a WriteBack setting dirty, for example)
is applied to the MSHR's copy of the victim state as well.

Requests
~~~~~~~~

``tsd_l2`` queues up to two BackInvalidates, taken from the banks round robin, and shows
both to the fabric as the memory side's head and next request (see "Bus fabric"). Each is held
until its grant. The head leaves at the end of the cycle in which its grant is seen, next moves
up, and a bank's request enters the first free entry. The bank learns the outcome from the commit
broadcast, which carries ``src`` = ``MemAgent``, the line and the MSHR number as ``src_tag``.
Beats from the banks go to the fabric round robin, a line's two beats back to back, and
completions one a cycle.

Errors and poison
~~~~~~~~~~~~~~~~~

Every word read from the data array is checked. A correctable error is corrected in line and
logged as ``ERR_ECC_CORR``. When a read hit that the bank did not kill found only correctable
errors, the corrected line is written back to its way ahead of any MSHR write, unless an MSHR
takes the line or its way first. A cleaning read (the MSHR that cleans a dirty line for a
CleanShared, a CleanInvalid or a ``CLEAN`` walk) that found only correctable errors writes the
corrected line back to its way before the MSHR is freed, because the line stays in the L2. A
victim read, and the read of a line that ``FLUSH`` removes, is not written back. An uncorrectable word is sent with its poison bit set and logged
as ``ERR_ECC_UNCORR``. A read that finds errors in several words gives one event for the
lowest uncorrectable word, or else the lowest corrected one, with that word's address and
syndrome. Bank ``b`` logs as source ``ErrSrcL2Base + b`` (9 to 12), with origin
``ERR_ORIGIN_PIPE`` for a read that answers a request and ``ERR_ORIGIN_COPY`` for a victim or
cleaning read. A
poisoned word keeps its poison through the array, the response channel and AXI WUSER, and a
word read over AXI with RUSER set is stored poisoned.

An SLVERR or DECERR on either beat of a fill makes the whole line an error. Both beats are
sent to the requester with ``err`` set, so every waiting target of every L1 MSHR that takes
them, snarfers included, answers ``RSP_ERROR``. Neither the L2 nor any L1 installs the line:
the way is left invalid. The error is logged once. An SLVERR or DECERR on a write (a victim,
a cleaned line or CBO data) is logged, and a CBO's completion carries ``err``. AXI errors are
logged with source 8 (``ErrSrcAxi``), as in the bus-only build.

An armed injection (``inj_ctrl_t`` from the register block) flips the chosen bits of the chosen
word's codeword in the bank's next data-array write, once per arming, and the bank answers
with ``inj_done_t`` (set and way) in the cycle after that write.

Reset sweep
~~~~~~~~~~~

After reset each bank writes every tag row invalid, one set a cycle, all 16 ways at once, for
256 cycles. The four banks sweep together. While they sweep, ``tsd_l2`` holds its sweep output
high. ``tsd_top`` then holds every thread ready low and passes no request on, and the register
block holds ``apb_pready_o`` low. Let cycle 0 be the first cycle after the reset has left the
synchronizer. The banks write sets 0 to 255 in cycles 0 to 255, and the thread readies and
``apb_pready_o`` rise in cycle 256. The data arrays are not swept: a way is read only after it has been written.

L2 hit latency
~~~~~~~~~~~~~~

The walk below counts 16 cycles from the acceptance of a request that hits in the L2, on an
unloaded system, to its response at the core, against the requirement of 20:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - event
   * - t
     - Request accepted, S0.
   * - t+1, t+2
     - S1 miss, S2 MSHR allocation.
   * - t+3, t+4
     - Request registered, A1; A2 grant.
   * - t+5 to t+8
     - Broadcast T; bank tag read, compare, data read, way selection (T to T+3).
   * - t+9
     - Commit (T+4), SECDED correction into the hit queue.
   * - t+10
     - Beat 0 presented and taken.
   * - t+11, t+12
     - Beats 0 and 1 on the beat broadcast.
   * - t+13 to t+16
     - Line buffer, target service, response register, response.

``top_hit_latency_l2_c2`` measures 15 cycles from the acceptance to the response
(``make test``), one cycle less than this walk. The cycle that the walk counts in excess
has not been traced.


Register block
--------------

The APB4 slave holds the identification registers, the LR/SC window length, the interrupt
summary, one error log per source, the error-injection registers and the maintenance engine.
The map is in :doc:`interface` and in ``sw/tsd_regs.h``. The block is split into the APB
decoder and configuration (``tsd_apb_regs``), one error log per source (``tsd_err_log``)
and the maintenance sequencer (``tsd_maint``).

Every source (each L1, each L2 bank and the AXI port) drives at most one error event a cycle
(``err_event_t``) to the register block. The event carries the kind, the source number, the
origin, the physical address and the syndrome or AXI response. Each source's log counts its
corrected and uncorrectable errors in two saturating 16-bit counts and captures the first error
until software rearms it. Errors lost from the capture set the log's overflow bit. The
interrupt summary in ``ERR_STATUS`` gathers the classes of every source and the end of a
maintenance operation, and ``irq_o`` is raised for every enabled class.

An L1 sends, in this order of priority, a dropped-store event of its MSHR file, a pipeline
ECC event (queued, and S0 issues no pass while the queue holds one) and an event of a side
read (copy-out or supply). A read that finds errors in several words of a row reports one
event: uncorrectable if any word is, with the lowest such word's address and syndrome. Side
reads never wait for the log, so each bank keeps a queue of two side-read events. An event
that finds its bank's queue full is dropped, and the next event queued for that bank sets the
log's ``OVERFLOW``. Dropped events are not counted, which can only happen when more than two
side reads of one bank find errors while the L1's higher-priority events hold the log port.

Error injection. The register block drives one injection control (``inj_ctrl_t``) to each L1
and each L2 bank. Only the target's control is armed. It holds the 64-bit word of the line
and a 72-bit flip mask. The target applies the mask to that word's codeword in its next
data-array write that contains the word, after the check bits have been computed, and answers
with one ``inj_done_t`` pulse that gives the set and way written. The target keeps its own
fired flag, set by the flip and cleared when the arm input is low, so one arm causes exactly
one flip although the arm falls a cycle or two after the done pulse. Software sees the flip
only as an ECC error on a later read of that word.

Maintenance
-----------

The maintenance engine runs one operation at a time, started by a write of ``MAINT_CTRL``
with ``START`` set. It drives a maintenance port (``maint_req_t``) into each L1 and each L2
bank, and each one answers with a done pulse when its share is finished. In an L1 the port
goes to the maintenance walker, which offers one pass at a time to S0 of the tag pipeline and
counts the passes between S0 and S2 and the MSHRs it has taken. ``MAINT_STATUS.BUSY``
is high from the cycle after the start until the cycle in which the last share is done, when
``DONE`` and ``ERR_STATUS.MAINT_DONE`` are set.

Whole L1 (``SCOPE`` L1, or every L1 at once for ``SCOPE`` ALL). The L1 walks its 512 line
positions in set order and way order within a set. Each position is one maintenance pass,
which enters S0 as a pass source behind the store-buffer drain, the thread heads and any load
that arrives at the port. A maintenance pass that has waited 8 cycles takes the next slot ahead
of them, so the walk issues a pass at least once every 9 cycles under any traffic. On an idle L1
it issues one position a cycle, and ``DONE`` is set 517 cycles after the access cycle of the
``START`` write (515 from the L1's start pulse to its done pulse). A
maintenance pass writes no data row, so by rule 5 it does not hold back a pass to its set two
stages behind it. For the same reason it is not published as a pending row write, and the row
reads of a copy-out or an MSHR never wait for it.
The pass carries only the set and way. S1 reads the line address from the tag row and looks
the line up in the MSHRs and the writeback buffer as for any pass, and the pass acts on the
line that the position holds at that time. An invalid way counts as I even when its old tag
names a line that another way of the set now holds:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - state at the pass
     - ``INVALIDATE``
     - ``CLEAN``
     - ``FLUSH``
   * - I
     - nothing
     - nothing
     - nothing
   * - S, E
     - I, no bus transaction
     - nothing
     - I, no bus transaction
   * - M, O
     - I, dirty data discarded, no bus transaction
     - as ``cbo.clean`` of the line issued by this L1, which leaves it E or S
     - as ``cbo.flush`` of the line issued by this L1
   * - transient, held by an LR/SC window, with an MSHR of its own or in the snoop window
     - the pass replays until the line is stable
     - same
     - same

A pass that needs a resource it cannot get (an MSHR or a writeback entry for a write-back)
replays as a thread's CBO does. The walk issues one position a cycle without waiting for
results. When a pass replays, the walk goes back to that position and issues again from there,
so a position can be passed more than once, and the rules below refer to its last pass. The
passes already behind it in S0 and S1 still act on their lines, but the walker ignores their
results, since their positions are issued again. A ``CLEAN`` or ``FLUSH`` of a dirty line takes
an MSHR as the CBO would, and the MSHR answers the walker instead of a thread. The share is done when the pass at the last position has left
S2, no earlier pass replays and every MSHR that the walk took has finished.

A walk pass that replays on a held way is held by an LR/SC window on that way, by an MSHR with a
CBO of its line, or by a CBO pass of its line in S2 (see "Tag and state pipeline"). A walk pass
in S2 counts as such a CBO only when it hit its own way in either lookup. A pass that missed
its own way names the old tag of an invalid way, which can be the line that another way of the
set now holds. If it counted, a walk that rewinds to that line's position would bring the
missed pass into S2 each time the held pass enters S1, two positions behind it, and the
position would replay for ever. Because a set holds at most one valid way of a line, no walk
pass can hold another. On an L1 with no core traffic a walk pass is therefore held only by a
window, which closes within ``LRSC_WINDOW`` cycles, or by the MSHR of its line, which ends
within the response-time bound. The walk hold checker bound to every L1
(``tsd_l1_walk_hold_chk``) asserts both rules. No walk pass in S2 holds the way of a walk pass
in S1 (``a_walk_held_by_walk``). No walk pass replays on a held way without an MSHR of its line
once ``LRSC_WINDOW + 16`` cycles have passed with no core pass offered at S0, no window opened
and no change of the lines that windows protect (``a_walk_held_idle``).

A walk pass behind a pass that does not make its intended write decides on the row as it was
read (rule 4). It replays for the pass ahead of it only when that pass was a core miss whose
fill of the walk pass's own way was not made. Walk passes write no tag, so on an L1 with no
core traffic no walk pass replays for another, and the passes of one set cannot keep one
another replaying. The walk hold checker asserts that a walk pass loses its line only behind a
core pass (``a_walk_lost_behind_core``).

A walk pass takes a new MSHR under the waiter order of the MSHR file, in which the walker is
one more waiter. When its pass is refused for want of an MSHR, the walker is recorded behind
every waiter already there. It keeps its place while the pass at its position replays for
another reason, and it leaves the order when that position finishes. As the oldest waiter it
is passed over, like any other, if an MSHR stays free for 64 cycles without the walk taking it.
That happens only while its pass keeps replaying for its line or for state writes to its set.
It keeps its place and is eligible again when its pass is next refused.

During one stay in the order, at most the 24 waiters ahead of the walk (16 queue slots and 8
store-buffer entries) take a new MSHR before it does. Each of them leaves within ``B + 64``
cycles of the one before, where ``B`` is the response-time bound below: an MSHR is freed once
its targets have responded, which takes at most ``B`` cycles from its allocation, and the
oldest eligible waiter takes a free MSHR or is passed over within 64 cycles. The walk's own pass then
reaches S2 within 11 cycles (the 8-cycle wait limit, the slot and two stages). A walk position
therefore waits for an MSHR at most

.. code-block:: text

   P = 25 * B + 24 * 64 + 11

cycles, which is 37,190,622 cycles with two L1s and 851,467,422 with eight L1s in the bus-only
build, for ``L = 200`` and the LR/SC window at its reset value. The walker's checker asserts
the count of 24 (``a_mshr_wait_bound``), and the testbench checks ``P`` with the ``B`` of its
own AXI latency.

While no thread head, bypass load or store-buffer drain is offered at S0, a walk must finish a
position or see one of its CBOs end at least once every 8,192 cycles (``a_walk_progress`` in the
walker's checker). The limit lies below ``B``, so it checks the usual case rather than the
bound, and it catches a walk that replays on a line for longer long before the operation's own
time-out.

Whole L2 (``SCOPE`` L2, or after every L1 for ``SCOPE`` ALL, L2 build). Each bank walks its
256 sets and 16 ways, one way a cycle where its own pipeline leaves a slot. ``CLEAN`` writes a
dirty L2 line to AXI and keeps it. ``FLUSH`` writes a dirty L2 line to AXI and removes it.
``INVALIDATE`` removes every line and discards dirty L2 data. A line that an L1 may hold is
removed from every L1 by a BackInvalidate before ``FLUSH`` or ``INVALIDATE`` removes it, and
dirty L1 data that this supplies is written to AXI by ``FLUSH`` and discarded by
``INVALIDATE``. ``CLEAN`` leaves L1 copies alone. ``SCOPE`` ALL therefore cleans or flushes
the whole subsystem to memory.

The walk unit of a bank (``tsd_l2_walk``) steps through the positions in set order and way
order within a set. It offers a pass in every cycle in which no broadcast to the bank reads the
tag array, and not during the sweep. The pass goes down the lookup pipeline beside the
broadcasts but has no answer and no commit. It reads the tag row at T, names the line from the
way's tag at T+1 and is decided at T+2 on the way's state as forwarded in that cycle:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - state at T+2
     - ``INVALIDATE``
     - ``CLEAN``
     - ``FLUSH``
   * - invalid
     - nothing
     - nothing
     - nothing
   * - in-L1 clear, clean
     - invalid at T+4
     - nothing
     - invalid at T+4
   * - in-L1 clear, dirty
     - invalid at T+4, data discarded
     - MSHR cleans the line
     - MSHR writes the line, then invalid
   * - in-L1 set, clean
     - MSHR: BackInvalidate, supplied data discarded, then invalid
     - nothing
     - MSHR: BackInvalidate, supplied data written, then invalid
   * - in-L1 set, dirty
     - as clean
     - MSHR cleans the line
     - MSHR: BackInvalidate, then the supplied data or else the array's line written, then
       invalid

The walk's MSHRs are the bank's own. A clean is the MSHR job that a CleanShared of a dirty
line starts, which reads the array, writes the line over AXI and clears dirty after BRESP. A
removal issues its BackInvalidate and takes supplied beats as for a miss's victim, writes over
the same AXI write path and ID as an eviction, and writes the tag invalid once the write has its
BRESP. Note that in the L2 build every valid line has in-L1 set in practice, because only a
removal clears it, so ``FLUSH`` and ``INVALIDATE`` issue one BackInvalidate per valid line.

A pass retries when at T+2 its way is held by an MSHR, is hit or chosen as a victim by an older
transaction in the pipeline (for the miss right ahead, any way it may pick), or has its
state written in that cycle, and when it needs an MSHR and none is free. The walk then goes
back to that position and issues again from there, and the walk pass behind it is dropped, so
positions are decided in order, each once. In every run of 8,192 cycles in which no broadcast
takes the tag-read slot, the walk decides at least one position (``a_walk_progress`` in the walk
checker). The share is done when the last position has been decided, no walk pass is left in
the pipeline and every MSHR the walk took is free. An MSHR is
freed only after the BRESP of its write, so every write the walk started has been acknowledged
by then. An empty, idle bank answers 4,103 cycles after the start (``make test``,
``l2_bank_walk_s1``).

One line (``SCOPE`` LINE). The engine hands ``cbo.clean``, ``cbo.flush`` or ``cbo.inval`` of
the line at ``MAINT_ADDR`` to the L1 of core ``TARGET``, which performs it exactly as a CBO from
one of its threads, with its effect in every cache and in the L2. It enters S0 as a walk pass
does. The operation is done when that CBO would respond. Its error status is logged, not
reported in ``MAINT_STATUS``.

Core traffic goes on during an operation. These rules state the outcome where the two meet:

* A core request and a maintenance pass on one line in one L1 are ordered freely. The request
  sees the line as it is before the pass or as the pass leaves it. A load after an
  invalidating pass misses and refetches the line. A store that performed in the line before
  an ``INVALIDATE`` pass dropped it is lost with the rest of the dirty data.
* A walk pass and a core request that meets it in the pipeline follow the hazard rules of any
  two passes. A request behind a pass that drops a line sees the line in I through the S1
  bypass, and a walk pass behind a request that allocates the way sees the line in FILL and
  replays.
* A line installed or written at a position that the walk has already passed is not affected.
  A line installed or written at a position that the walk has not yet reached is handled when
  the walk reaches it.
* When ``DONE`` is set after ``CLEAN`` or ``FLUSH`` with ``SCOPE`` ALL and no core traffic ran
  during the operation, memory equals the reference model's memory, and after ``FLUSH`` every
  cache is empty.
* Under core traffic each L1 walks on its own. A dirty line can then move by a cache-to-cache
  transfer from an L1 whose walk has not reached its position into an L1 whose walk has
  already passed it, and neither walk cleans it. An Upgrade that invalidates the dirty copy
  (O) of another L1 moves the dirty data in the same way, without a transfer. When ``DONE``
  is set, memory holds a value at least as new as the last store that performed before
  ``START`` for every byte of a line whose dirty data stayed in one L1 during the operation.
  A line that moved may still be older in memory until it is written back or cleaned again.
  If you need every dirty line in
  memory, stop the cores' stores and let them perform before you write ``START``.
* ``INVALIDATE`` loses the dirty data it discards. Loads after it may return older data from
  memory, and the testbench's reference model is told of the loss. Shared copies in other L1s
  keep the discarded data until they leave or the line is written, so loads may return either
  value meanwhile.
* An error found by a maintenance read is corrected or poisoned as on a copy-out and logged
  with origin ``COPY``.
* A reset in mid-operation stops the walk. ``BUSY`` and ``DONE`` clear, no interrupt is raised
  and every line is I after the reset as usual.

In the L2 the walk and core traffic meet through the bank's kill rules:

* A pass that takes a line (an MSHR, or invalid at T+4) holds it from T+2 as a victim choice
  does. A core transaction on the line is killed by rule 2 or 3 and retried, and its way is no
  victim. The retry sees the line as the walk left it. After ``FLUSH`` or ``INVALIDATE`` it
  misses and reads memory, and after ``CLEAN`` it hits the clean line.
* A pass that reaches a way held by a miss's fill, a victim's write, a WriteBack or a CBO
  retries until the MSHR is free, then acts on the line the way holds. A line that a miss
  installs in a way the walk is waiting on is therefore removed by ``FLUSH`` and
  ``INVALIDATE``.
* Core traffic on positions that the walk is not deciding is ordered freely against the
  walk, by the rules above for positions already passed and not yet reached.

Ordering
--------

The L1 is the point of visibility. A store performs when it is written into a line held E or
M, and it is then visible to every thread of every core at once, so stores are multi-copy
atomic. A load performs when it takes its value from the array, from an MSHR line buffer or
from its own thread's store buffer. Every rule below is per thread.

* Responses to requests to the same line come in request order.
* A store is acknowledged when it is written into the store buffer, unless the thread has an
  older request to the same line outstanding. Then the acknowledgment waits for that response.
* A fence responds once every older request of the thread has responded and every older store
  has performed. Younger requests wait behind it. Every fence is treated as ``fence rw,rw``.
* An aq operation holds younger requests of its thread until it has completed. The thread's
  ready stays low from the acceptance of a fence, or of an operation with aq or rl, until its
  response, so no younger request is even accepted.
* An rl operation waits, as ``fence rw,w`` does, until every older request has responded and
  every older store has performed.
* An operation with aq or rl also waits until every older aq or rl operation of its thread has
  performed, which gives RCsc order among them (second review, case 5). The held ready gives
  this for older aq and rl operations, and a thread with a release store still in its store
  buffer is not ready either.
* An AMO, LR, SC or CBO waits until the thread's older store-buffer entries have performed
  (design review DR-02). The L1 waits for every older entry of the thread, not only those on
  the line, and hurries the thread's drains meanwhile.
* A request to the line of an older atomic of its thread waits until the atomic has responded,
  because A1 or A2 can still send the atomic back to its queue.
* Forwarding takes bytes only from the thread's own older entries. A load that matches them on
  a missing or pending line replays until they have merged into the MSHR (DR-06).

The testbench builds the witness order as the reference document does (section 3.4): the bus
commit order, extended by each L1's perform order from the perform-event record, and checks
every load against the latest store to its bytes in that order.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - error
     - effect
   * - malformed request
     - one ``RSP_ERROR``, no side effect, not logged
   * - SLVERR or DECERR on a fill read
     - every target of every MSHR that takes that transaction's beats, snarfers included,
       answers ``RSP_ERROR`` (loads, AMOs, LR, SC, CBOs). The line is not installed and goes to
       I. Store targets are dropped, their entries freed, ``ERR_STORE_DROP`` is logged with the
       address, and the thread's sticky store-error flag is set.
   * - sticky store error
     - the thread's next fence or rl operation answers ``RSP_ERROR`` and clears the flag. The
       error belongs to the dropped store, so the rl operation still performs its own access:
       an rl store writes its data, and an rl AMO, LR or SC acts and returns its data as it
       would with ``RSP_OKAY``
   * - SLVERR or DECERR on a write
     - logged. A victim's WriteBack has no response at the core. A cbo.clean or cbo.flush
       whose line data was written answers ``RSP_ERROR``, because the memory side's
       completion carries the error to its MSHR
   * - correctable ECC error on an L1 pipeline read
     - corrected in line, logged, and the corrected row is written back through the S3 write
       path when the pass is a load
   * - correctable ECC error on an L1 copy-out or supply read
     - corrected in the copy on the bus and logged. The array row is not written back, and a
       later load of the word corrects it again
   * - correctable ECC error on an L2 read
     - corrected in the data sent and logged. The corrected word is written back to the L2
       array when the line stays in the L2
   * - uncorrectable ECC error
     - ``RSP_POISON`` for the load, logged. Poison travels with the word through the array, the
       bus, the line buffers and AXI WUSER and RUSER (one bit per 64-bit word), so a later read
       of that word answers ``RSP_POISON`` wherever the data came from. A store that writes a
       whole poisoned word clears its poison.

Errors are logged in the register block with their source (the core number, 8 for the AXI
port, or 9 to 12 for an L2 bank), kind, origin, address and syndrome or AXI response. A read
of a word stored poisoned is logged as uncorrectable with syndrome 0xFF each time it is
read (array reads; loads served from a fill's line buffer are not logged). In the L2 build the L2 handles fill and write errors as its section says, with the same
effect at the core.

Reset
-----

``rst_ni`` is an active-low asynchronous reset, released through the reset synchronizer. The
whole block is one reset domain. A reset puts every line in I, every queue and entry empty,
every ID free, every reservation and window clear, every register at its reset value, and in
the L2 build starts the tag sweep of 256 cycles per bank. No port accepts a transfer while
the block is in reset: every thread ready is low, the APB answers no transfer, and the AXI
master drives no valid and no ready. Each of these port outputs is gated by the level of ``rst_ni``, and
each unit gates its own readies by its own reset input, so a port is quiet in every cycle
that ``rst_ni`` is low even when a flop behind it has not yet been cleared. While the L2 sweeps, the thread readies and ``apb_pready_o`` stay
low as well, because the L2 behind them cannot look a line up yet. The AXI port works as
usual. The AXI slave must be reset with the block, as AXI4
requires.

Reset ends inside the block when ``rst_ni`` has passed the synchronizer, which has two stages:
the synchronized reset rises at the second rising clock edge that samples ``rst_ni`` high, and
the cycle that this edge starts is the first cycle after reset (cycle 0 below). In the first cycle
after that, the thread readies, ``apb_pready_o`` and the AXI ready outputs are still low and the
response channel takes no beat. In the bus-only build every thread ready is high from the
second cycle on, and the first request is handled like any other. In the L2 build the AXI
ready outputs rise in the second cycle, and the thread readies and ``apb_pready_o`` rise when
the tag sweep ends, 256 cycles after the reset has left the synchronizer (see the reset
sweep of the shared L2). A transfer offered earlier simply waits for its ready, as each
protocol allows.

Response-time bound
-------------------

Every request gets exactly one response. You can rely on each request responding
within ``B`` cycles of its acceptance, and the testbench checks it in every test of both
builds, with ``L`` the longest time the AXI slave takes from an address handshake to its last
data or response beat:

.. code-block:: text

   B = (1 + I + J + S) * ((2 * N - 1) * (G + A + 5 + D + 1) + W + 82 + K) + E

   G = 7 + 5 * (N - 1 + M) + F       grant wait
   A = 11 * (G + 1)                  the other entries of the own L1 granted first
   F = (N + M) * (H + 1)             cycles without a free transaction ID in one grant wait
   H = 9 + 2 * N                     ID hold of a WriteBack or BackInvalidate
   D = L + 36                        data and install
   K = 12 * R + 11 * 2 * (N - 1) * (G + A + 5 + D + 1)   memory-side kills
   R = 96 + 1 + (L + 26) + 5 + G             bus-only build, one slot reservation
   R = 224 + 1 + (G + 2 * L + 60) + 5 + G    L2 build, one MSHR reservation
   M = 0 (bus-only build) or 32 (L2 build)
   I = 48                            installs waited for before a claim
   J = 8                             installs waited for as a holder
   S = 4                             MSHR turnovers in one MSHR wait
   E = 24 * (1 + I + J) * 64         cycles lost to waiters passed over in that wait

with ``N`` the number of L1s and ``W`` the LR/SC window (``LRSC_WINDOW``). The walk for one
request that needs the bus:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - step
     - cycles
     - reason
   * - S0 pick and S1, S2 to MSHR allocation and bus request
     - 20
     - 5 sources round robin, plus replays on a busy set (one round of 8 plus allocation)
   * - presentation behind other entries of the own L1
     - A = 11 * (G + 1)
     - the bus port grants each of the other 11 MSHRs and victim entries of the L1 at most once
       while a request or retry waits, the grant of a request its entry gave up included,
       because a granted entry goes behind the waiting one and a killed entry keeps that place
       (see "L1 bus requests"). Each grant comes within the held bound G of the fabric, and
       the next entry is presented one cycle later.
   * - grant after the request or after a kill
     - G
     - the larger of the held and retry bounds of the bus fabric, with ``M`` memory-side grants
       and ``F`` cycles without a free ID
   * - cycles without a free ID
     - F
     - see below
   * - window to commit
     - 5
     - T to T+4
   * - data and install
     - D = L + 36
     - AXI slot and address (2), L, beat-0 wait of at most 17, two beats, fill row writes
       (8 + 3 each bank), state write
   * - kills before the commit
     - 2 (N - 1) rounds
     - the line order (see "Bus fabric"): the transaction that holds the line at the first
       kill and the requests of L1s with an older record take the line before the recorded
       request, each other L1 at most once. Each of those requests, and the owner of the line
       at the first kill, can hand the line on with one WriteBack, which the order does not
       kill. Each holds the line for at most one round
   * - kills for want of a memory-port slot or an L2 MSHR
     - K
     - see below
   * - registered WriteBack completion
     - 1 per round
     - a WriteBack holding the line kills until one cycle after its acknowledgment, because
       the writeback buffer registers the completion
   * - an open LR/SC window
     - W
     - at most one window, because no new window opens before the killed request completes
   * - line-buffer response
     - 14
     - starvation counter 8 plus 6
   * - targets served ahead of a merged target
     - 42
     - at most three, each within a line-buffer response (an atomic target takes at most 5
       cycles, a store target one)
   * - fence, older same-line request or a victim entry on the line
     - factor 2
     - the request first waits for one other request, which is bounded by the same walk
   * - MSHR file full
     - S = 4 walks, plus E
     - one MSHR wait for the whole request (see below)
   * - an MSHR on the line that is full or serving
     - I + J = 56 walks
     - at most 48 installs before a claim and 8 as a holder, each bounded by the walk of the
       request that allocated the MSHR (see "MSHR file"). With the MSHR wait, this term takes
       the place of the factor 2.

A request joins the MSHR waiter order at most once, because a waiter keeps its place through
every replay until it merges, allocates or finishes (see "MSHR file"). At most 24 waiters are
ahead of it, and they and the request take one MSHR each. Each MSHR frees within the walk of
the request that allocated it and then goes to the oldest waiter, so the 25 allocations take
at most ``S = 25 / 8 = 4`` turnovers, rounded up. A waiter ahead that does not come back
while an MSHR is free costs 64 cycles before it is passed over. It can be passed over once,
and once more after each of its ``I + J`` install waits, since it keeps its place while it
waits for an install. That gives ``E``. The install waits follow from the claims. Each MSHR
installs at most twice (the fill and the Upgrade after an ``LS_UPG_S`` fill). Before it holds
a claim, the request waits for the MSHR that made it join the install order and for at most
one MSHR for each of the 23 other waiters of its line (16 queue slots and 8 store-buffer
entries) that is older than it and leaves the order, so ``I = 2 * 24 = 48``. As a kept holder
it waits for the MSHR of its line and those of the 3 other holders, so ``J = 2 * 4 = 8`` (see
"MSHR file"). The factor is meant to count every install and MSHR wait of the request,
whatever other results come between them, and the bound monitor of the testbench holds each
request to ``I + J`` installs and to one MSHR wait in every top-level test. The MSHR wait is
proved: a request joins the waiter order at most once in its life, and while it waits and is
not passed over, the MSHRs that others allocate and the waiters older than it together number
at most the other waiters (tasks ``waiters`` and ``waiters_full`` of the install claim proof,
without the walk). The install counts ``I`` and ``J`` are proved by induction at a reduced
size, with 6 requests, for every request that keeps its claim until it merges, allocates or
finishes (tasks ``free`` and ``returns``, without the walk). A request whose claim lapses or
is given up is not covered (see the known issues, "Install claims").

The tests ``top_bound_install_*``, ``top_bound_retry_*`` and ``top_bound_mshr_*`` run each of the
three L1 waits under contention in both builds, and ``top_bound_chain_*`` run the install and
MSHR waits together. They count the waits, the re-waits, the claims handed out, the passes held
off a claimed line, the own kills, the refusals after an install wait and the install waits
after a refusal, require them to happen, and check each against its own bound: at most 56
installs and one MSHR wait for one request, at most 11 grants of the own L1 ahead of a waiting
entry, and at most 24 MSHRs taken ahead of a waiter. The results with the seeds of the test
list (``make test-one``, seed 3 for ``top_bound_retry_c8`` and seed 1 for the others) are these:

.. list-table:: L1 waits of the bound, all L1s together
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - test
     - install waits
     - claims
     - refusals after an install wait
     - install waits after a refusal
     - claims kept
     - most installs by one request
   * - ``top_bound_install_c8``
     - 2,807
     - 2,427
     - 0
     - 0
     - 1,086
     - 4
   * - ``top_bound_install_l2_c8``
     - 2,815
     - 2,434
     - 0
     - 0
     - 1,114
     - 3
   * - ``top_bound_retry_c8``
     - 2,054
     - 2,019
     - 0
     - 0
     - 894
     - 6
   * - ``top_bound_chain_c2``
     - 70
     - 67
     - 6
     - 8
     - 15
     - 2
   * - ``top_bound_chain_c8``
     - 361
     - 353
     - 83
     - 12
     - 145
     - 2
   * - ``top_bound_chain_l2_c2``
     - 86
     - 76
     - 20
     - 7
     - 30
     - 2
   * - ``top_bound_chain_l2_c8``
     - 314
     - 313
     - 66
     - 22
     - 134
     - 2

No request of these runs joined the MSHR waiter order twice.

Memory-side kills. The memory port kills a read it has no slot for, and an L2 bank kills a
request by rule 4 when its MSHRs are in use. Each L1 has its own reservation in the memory
port and in every bank (see "Memory side" and "Kill rules"), and the reservation passes from
one killed request of the L1 to the next in the order of their kills. A request of the L1
killed while an older one is recorded is recorded behind it, also when a slot is free, and an
MSHR that took the reservation and completed can ask again only as such a later request. A
recorded request keeps its place until it commits, also when it takes a free slot without the
reservation and is killed at that commit by another agent, so its second and later waits
start where its first one stood. Each other entry of the L1 that can ask for the slot or MSHR
therefore passes a request at most once, from its first kill for want of a slot to its
commit. These are the other 7 MSHRs and the 4 victim entries, because WriteBacks and cleans
share the write slots and every command that needs an L2 MSHR shares the bank's reservation.
An entry ahead either takes the reservation, which costs one reservation wait and the
``2 (N - 1)`` kill rounds of its request, or takes a free slot on its own, which costs only those kill
rounds. A killed request so waits at most for 11 such entries, one at a time, and then for its
own reservation, which it keeps through every later kill. The reservation wait monitor counts,
for every request killed for want of a slot, the reservations of its L1 taken by other
requests until it commits or its entry is broadcast on other business, and fails a count
above 11 (``RsvAhead``) and a reservation taken while an older killed request of the L1 is
recorded.

``R`` bounds one reservation from the kill or the hand-on to the reserved request's take: the
hold delay plus one, one slot or MSHR turnover, and the requester's next broadcast (its commit and
a retry grant). A slot turns over within ``L + 26`` of its broadcast, and an L2 MSHR within
``G + 2 L + 60`` (the BackInvalidate of a victim held in an L1, the AXI read and the dirty
victim's write in turn, and the fill), so every slot or MSHR busy when the hold starts is free
again within one turnover.

The held reservations of all L1s are served in the order of their holds, which is the order
in which they were made or handed on, with a tie going to the lower agent. A request without a
held reservation takes a slot only while more are free than are held. A held request takes
one only while more are free than there are older held reservations whose requesters have not
yet taken a slot on their way to the commit. A held reservation has at most 7 older ones, one
for each other L1, because each L1 has one reservation per kind. After one turnover, every
slot in use was taken after the hold started. A take by a younger held request or by a
request without a held reservation leaves more slots free than the older ones need, a take
by an older one uses up one of the slots it needed, and its kill at the commit gives the slot
back. While no such take has happened, the older ones hold at most 7 slots, fewer than the 8
MSHRs of a bank and the 32 slots of the memory port. The held request therefore finds a slot
at its first broadcast after one turnover, whatever ``L`` is, in both builds. The memory
port's unit test and checker judge a held request's kill against the older held reservations
that the design counts.

A reservation left by a request that ended without a commit (see "Memory side") ends at the
latest at the second retry of another killed request of the L1, within two kill rounds. A
recorded request that ends without a commit is handed the reservation in its turn and leaves
it in the same way. That is less than the reservation wait and ``2 (N - 1)`` kill rounds that ``K``
counts for each of the other 11 reservations, so ``K`` counts it in their place
(``rsv_left_wait``).

A reserved request that has found its slot can still be killed at its commit by other agents,
like any request, and it keeps its reservation through those kills. Its L1 cannot reserve
again until then, so each of the other 11 reservations in ``K`` also carries the
``2 (N - 1)`` kill rounds of its own request, each as long as a round of the walk. The waiting request's own
kill rounds are already among the ``2 N - 1`` rounds of ``B``. The testbench checks every
reservation from its kill to its take against ``R`` plus these rounds and the 5 cycles
to the commit. A reservation that ends because its request was served without a slot (see
"Memory side") is counted but has no wait to check. When such a reservation ends because its
request ended without a commit, and another request of the L1 was killed for want of a slot
while it was held, the time from that kill to the end is checked against two kill rounds and
the 5 cycles to the commit.

Transaction IDs. The 64 IDs cover the 64 MSHRs of eight L1s, but WriteBacks and
BackInvalidates take IDs as well. When no ID is free while an MSHR request waits, at least one
ID belongs to a WriteBack or a BackInvalidate, which frees it at its commit or after its two
beats, within ``H`` of its grant (four cycles to the commit, then at most one line of every
other agent on the response channel). The ID is granted in the cycle after it frees. Each
stretch without a free ID therefore lasts at most ``H + 1`` cycles and ends in a grant, and at
most ``N - 1 + M`` grants go to others during one grant wait, so one wait holds at most
``F`` such cycles. The fabric's bounds take them as their ``F`` term.

Memory-side grants. In the L2 build a BackInvalidate wins over every L1 request. ``M = 32``
counts one BackInvalidate grant for each L2 MSHR during one grant wait, since an MSHR's
turnover is longer than a grant wait. The count does not depend on how close together the
memory side is granted, so ``G`` keeps its form now that the memory side can be granted in
adjacent cycles. Each of these grants costs a waiting L1 request at most five A2 cycles, as any
requester served ahead does.

.. list-table:: Response-time bound by build, eight L1s, ``W = 128``
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - build, ``L``
     - ``G``
     - ``F``
     - ``A``
     - ``R``
     - ``K``
     - ``B``
   * - bus-only, 200
     - 250
     - 208
     - 2,761
     - 578
     - 507,898
     - 34,058,635
   * - L2, 200
     - 1,242
     - 1,040
     - 13,673
     - 3,174
     - 2,372,266
     - 158,677,243

With two L1s and ``L = 200``, ``G = 40`` and ``R = 368`` give ``B = 1,487,563`` in the bus-only
build, and ``G = 648`` and ``R = 1,986`` give ``B = 13,798,339`` in the L2 build. When you run the
testbench with another AXI latency, use the formula with its ``L``. Most of ``K`` is the kill
rounds of the other reservations of the own L1, which the own-L1 term ``A`` makes long, and the
factor ``1 + I + J + S`` of the install and MSHR waits multiplies the whole.
The function ``response_bound`` of ``tsd_bus_fabric_bound_pkg`` computes ``B`` from ``N``,
``L``, ``W`` and the build, with each term above as a named function (``grant_wait_build``,
``id_wait``, ``l1_order_wait``, ``mem_rsv_wait``, ``l2_rsv_wait``, ``kill_round``,
``rsv_kill_rounds``, ``rsv_left_wait``, ``mem_kill_wait``, ``WbCompleteCycles``,
``InstallWaits`` for ``I`` from ``LineWaiters``, ``HolderInstallWaits`` for ``J``,
``MshrWaitWalks`` for ``S``, and ``wait_walks`` and ``mshr_lapse_wait`` for the factor and
``E``). A load hit whose thread queue is
empty responds in 3 cycles unless S0 gives its slot to a starved line-buffer response or
side-port access, rule 5 holds its row (also on a line waiting for its Upgrade), or rule 2 or 3
replays it.

A store that needs no older response is acknowledged through the local response register of
its core, which also carries fence answers and error answers. The register takes one ready
response per thread in turn, and within a thread the oldest ready queue slot. A local response
loses the port for at most 15 cycles (8 before it becomes urgent and 7 more) and takes it in the
next cycle, so each response taken costs at most 16 cycles. At most 16 responses are taken
ahead of a ready one: the one the register already holds, the three older slots of its thread,
and one response of every other thread in each of the four turns of its thread. A ready local
response is therefore answered within 271 cycles (``LocalRspBound``), whatever its own thread
and the others keep issuing, and a store that needs no older response is acknowledged within
272 cycles of its acceptance. The core port checker asserts the 271 cycles for every queue
slot in every test.

The stream tests of the L2 build stay far inside the bound. ``top_perf_stream_l2_c8`` (seed 1,
``L = 70``) measures a longest load of 688 cycles and ``top_perf_stream_binv_l2_c8`` 1,260
cycles. The memory-side wait tests run the read tests against a 300-cycle memory, and the write test
against reads of 1,200 cycles and write responses 300 cycles after the data, so that the
memory port's write slots run out while every L1 cleans its own dirty lines. In the shared
variants the odd threads of all cores stream the same lines, so that reserved reads snarf, and
the reservations they leave end at later broadcasts of their L1 (the count in parentheses).
The store variants store to those lines instead, so that the L1s kill each other's
ReadUniques at their commits and killed requests wait a second time for a slot.
``B`` is computed with the kill rounds in ``K`` and the factor ``1 + I + J + S``:

.. list-table:: Memory-side waits (``make test-one``, seed 1)
   :header-rows: 1
   :widths: 22 9 13 11 12 9 11 13

   * - test
     - ``L``
     - reservations taken
     - handed on
     - longest reservation
     - ``R``
     - longest response
     - ``B``
   * - ``top_mem_wait_c8``
     - 333
     - 388
     - 292
     - 351
     - 711
     - 2,599
     - 35,527,088
   * - ``top_mem_wait_shared_c8``
     - 324
     - 256 (144 ended)
     - 152
     - 314
     - 702
     - 1,623
     - 35,427,719
   * - ``top_mem_wait_store_c8``
     - 320
     - 464
     - 369
     - 450
     - 698
     - 1,433
     - 35,383,555
   * - ``top_mem_wait_l2_c8``
     - 333
     - 671
     - 158
     - 354
     - 3,440
     - 1,583
     - 160,243,052
   * - ``top_mem_wait_shared_l2_c8``
     - 324
     - 254 (237 ended)
     - 22
     - 382
     - 3,422
     - 978
     - 160,137,095
   * - ``top_mem_wait_store_l2_c8``
     - 319
     - 629
     - 229
     - 654
     - 3,412
     - 1,526
     - 160,078,230
   * - ``top_mem_wait_write_c8``
     - 1,271
     - 118 (write slots)
     - 102
     - 329
     - 1,649
     - 2,680
     - 45,883,546

A reservation handed on is timed from its hand-on. At most 5 reservations of the own L1
passed one waiting request in the bus-only tests and 2 in the L2 build, against the 11 that
``K`` counts. In ``top_mem_wait_store_c8``, 15 requests were killed for want of a slot again
after they had taken one while recorded, and 14 of them still had a later kill of their L1
waiting behind them. ``top_mem_wait_store_l2_c8`` had 5 and 1 of these, and the write test 1
and 1. Held requests left a free slot or MSHR to older held reservations of other L1s 96 times
in ``top_mem_wait_c8``, 450 times in ``top_mem_wait_l2_c8`` and 19 times in the write test.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - figure
     - value
     - walk
   * - L1 load hit
     - 3 cycles
     - accepted and S0 in cycle t, S1 t+1, S2 t+2, response in S3 at t+3
   * - L2 hit to core (L2 build, unloaded)
     - 16 cycles by the walk, 15 measured
     - the walk in the shared L2 section (20 allowed), measured by ``top_hit_latency_l2_c2``
   * - L1 accesses accepted
     - 0.9 per cycle or more
     - one S0 slot per load or drain; fills, copy-outs, supplies and line-buffer responses
       take no slot; replays and starvation bubbles must stay under 10 percent of cycles
   * - response channel busy
     - 85 percent or more
     - 8 cores streaming distinct read misses against a 60-cycle memory: 0.425 lines a cycle
       need about 30 lines in flight, against 64 MSHRs, 64 IDs and 32 AXI reads; dataless
       transactions and acknowledgments take no beats

With every victim held in an L1, every miss needs a BackInvalidate, so every line costs two
address broadcasts and the address bus, which broadcasts one transaction a cycle, is full. At 85
percent, 0.425 lines a cycle leave room for only 0.15 killed broadcasts a cycle. The memory side
can be granted twice in three cycles (0.67 a cycle), so it is not the limit. The measured
figures are in the README ("Measured results").

Timing
------

``make synth`` synthesizes one L1 (``tsd_l1``), the bus fabric (``tsd_bus_fabric``) and one L2
bank (``tsd_l2_bank``), and then the full-size design (``tsd_top``) with eight cores in both
builds, at the slow corner of ASAP7 (RVT cells, SS libraries) against ``syn/constraints.sdc``:
a 2,500 ps clock with 50 ps of setup uncertainty, and 30 percent of the period as the maximum
delay on every input and output. Every data port also has a minimum delay of 2 percent of the
period (inputs) or minus 2 percent (outputs) for the hold checks of a layout. The reset has
both delays as well and is cut from timing until placement, because it reaches every flop as
one unbuffered net before then. From clock tree synthesis on, both delays of every input of a
laid-out block count from the clock pin of the block's earliest register, because the registers
that drive a block's inputs hang on the same clock tree and launch no earlier than its first
sink. At the top level the output of the reset synchronizer is an ideal net before placement,
and only its recovery and removal checks are cut, so the synchronous paths from the
synchronized reset through the port readies and valids stay timed. The reset input has the
driving cell of the data inputs. Each written netlist is read back and timed again,
and every ideal-clock slack comes from that second timing, because it shows paths that the
synthesis report of its own internal form does not list. The target runs outside CI.

Two figures are given for each build. The layout estimate counts wires, the clock tree and
port buffers, and is the figure synthesis closes on. The ideal-clock figure takes wires by
fan-out alone and comes before any repair, so it is the harder measure of the margin the logic
itself leaves. Neither figure is a sign-off result. Note that the ideal-clock figures move by
up to about 200 ps between builds with small changes to the RTL, because synthesis trades spare
time for area by its layout estimate. ``make synth`` also reports each named stage separately,
from the stage's registers or input ports to any endpoint (``stage_NAME.txt`` in each build's
``retime`` folder). The results are in the README ("Measured results"), and the paths that
miss are in the known issues.

The RTL keeps late signals out of wide logic as follows:The RTL keeps late signals out of wide logic as follows:

* The core port sends the row and kind of every queue slot with each thread's head, and S0
  checks all of them while the head is still being picked. Only the head's own check is then
  selected, so the pick does not wait for the head's address.
* The S0 read and the S3 write never use the same bank, so each data macro's address and
  enables are settled by the S3 write and the side port, and the late S0 read is applied last.
* The slot of a load on the acceptance-cycle bypass is chosen before its own checks are known,
  so its late valid reaches only the S1 register and the core port's queue state. The core port
  compares every queue slot's line before the thread select.
* The store buffer finds, from its entries alone, which entry is the youngest of its thread and
  word, so an arriving store meets only the word compare on its way to coalescing.
* Any pass in A2 holds the core response port, so a snoop that drops it under rule 3 does not
  reach the MSHR responses and the store buffer in the same cycle.
* The completion broadcast is registered before it frees victim entries.
* S1 holds the way of a CBO in S2 before the CBO allocates, and an SC's intended state does not
  wait for the reservation lookup (hazard rule 4). The replacement touch is registered.
* The MSHR waiter order works out the oldest waiter for both possible S2 outcomes and picks one
  at the end.
* The AMO operands are taken from their half and extended before A1, and the ALU adds and
  compares by halves with the high half ready for both carries.
* An L2 MSHR asks for the array write port from its registers in the cycle its last AXI beat is
  due, and says late whether the write can go, so the AXI read data meets only the data path and
  the write enable. A waiting scrub holds the write port by its valid flag.
* The L2 sweep flag has one copy per way for the tag macros' write mask.


The full-size design is built the way a chip team builds a large design. Each L1 and each L2
bank is a block: synthesis keeps it with the ports of its text and builds it once, in its own
area, with its port buffers in the netlist. The top is built around the blocks with a fan-out
limit of 16, so the snoop broadcast and every other net between blocks is built and timed with
its buffer tree. ``make synth`` then times each full-size netlist in two ways. The whole top is
timed with every wire estimated from the area of the whole die, so each block port meets the
real drivers and loads of the top. The module of the first L1 and of the first L2 bank is
also timed alone, from register to register, with its wires estimated from its own area
(``retime_tsd_l1`` and ``retime_tsd_l2_bank`` in the build's folder). The instances of one
block differ only in their identity constants. Note that the whole-top figures still carry
die-wide wires inside the blocks, so they are pessimistic for paths that stay in one block.

The victim choice of the L2 bank is split over two registers, the class at T+2 and the way at
T+3. The array write is registered after encoding, and the MSHR holds are
found at T+1, to keep both off the T+2 stage. The SRAM macros enter as black boxes with their
library timing, and the 16-way data and check arrays hang on one write bus per bank.

Protocol models
---------------

Two Murphi models in ``model/`` check the protocol before and beside the RTL. ``make model``
runs them with rumur (outside CI):

.. code-block:: text

   rumur model/tsd_protocol.m -o build/model/tsd_protocol.c
   cc -O2 -mcx16 build/model/tsd_protocol.c -o build/model/tsd_protocol -lpthread
   build/model/tsd_protocol

and the same three commands for ``tsd_pipeline``. ``make model`` also runs the protocol model a
second time on two lines (``tsd_protocol_lines``, below). Each model has a ``FIX_*`` constant per
design-review case; when you set one to false and run again, you get that case's counterexample.
The fixed version is the default. For example:

.. code-block:: text

   sed 's/^  FIX_DR04 : true;/  FIX_DR04 : false;/' model/tsd_protocol.m > build/model/dr04.m
   rumur build/model/dr04.m -o build/model/dr04.c

DR-09 needs the two-line configuration as well (``make model-cex`` sets it).

``tsd_protocol.m`` is the message-level model of the L1s, the lines and the bus-only memory
side. It has every transaction type except BackInvalidate (left out
because at the L1 it acts as CleanInvalid from the memory side),
broadcast, the T+1 kill latch and T+3 answers, commit or kill with self-kill and memory-side
kill, retry with optional aging, snarf, writebacks before and after order, one victim entry
and the supply entry per cache, the LR/SC window as a flag (with timeout), all four CBOs,
beats after the commit and the completion channel, and an LR or SC that joins a live read
entry (``LRSC_MERGE``). Every copy of a line carries a ghost bit
that says whether it holds the latest write; a store sets its own and clears all others.
It checks: at most one writable copy, at most one owner, no writable copy beside a victim,
every readable copy holds the latest write (and every served load target), at most one
ordered transaction per line, a window holds its reservation, an SC issued inside its window
never fails, and no deadlock (whenever anything is outstanding, some bus, fill, copy or
completion step is enabled). A message that a state does not expect stops the run with an
error.

A whole run of three caches, two lines, two IDs and the merged LR and SC does not finish
within the five minutes of a run, because two lines multiply the states of one. ``make
model`` therefore runs the protocol model in the two configurations of the next table.

.. list-table:: Protocol model configurations
   :header-rows: 1
   :widths: 22 10 10 10 14 14 20

   * - run
     - caches
     - lines
     - IDs
     - ``LRSC_MERGE``
     - ``MEM_ERRORS``
     - MSHRs per cache
   * - ``tsd_protocol``
     - 3
     - 1
     - 2
     - on
     - on
     - 1
   * - ``tsd_protocol_lines``
     - 2
     - 2
     - 1
     - off
     - off
     - 1

The cut leaves out every case that needs two
lines together with a second ID, a third cache, the merged LR and SC or a fill error. Two
transactions on two lines in the window at once are not reached, nor is an eviction or a CBO
of one line while an LR or SC joins the entry of the other. A case on one line with three
agents, two transactions, merged LR and SC and fill errors is reached in ``tsd_protocol``.

``tsd_pipeline.m`` is the cycle-level model of one L1 on one line with a two-word row: S0 to
S3 and the AMO stages, the snoop pipeline (T, T+1 latch, T+3 answer, T+4 commit, and the
registered state write), one MSHR, one victim entry, the supply entry and the fill port,
against one abstract other agent that sends ReadShared and ReadUnique, kills, and writes while
it holds the line. It has the five hazard rules and no other stall or bypass (the fill waits
for an idle bank and yields to a processor state write, as stated above). It checks one
writable copy, the latest data in every readable word, every load when it reads and when it
answers, every supply, writes landing only in a writable line, and the window. ``make
model-drain`` also checks that the pipeline and every entry can drain (rumur liveness).

The pipeline's timing changes are modelled cycle by cycle. S2 works out the state write its
pass would make (an SC's intent does not wait for the reservation), S1 reads the state with that
intent and without it, and a registered flag makes the next S2 take the plain read when the
intent was dropped. The victim entry is freed one cycle after its WriteBack completes. An
arriving load can take a slot and leave it empty, and the fill port cannot write in that
cycle. The model has one line and no victim choice, so the CBO way held in S2 and the
registered replacement touch are not in it. Cover properties show a pass that decides on the
plain read after a dropped intent and a victim entry in its extra cycle.

The registered snoop state write is modelled as the hazard rules state it. A commit, or the
end of a copyback, decides the new state in its cycle, and the write lands in the next cycle,
in which every read sees it through the bypass. A write that leaves the state as it was is no
write. The snoop stays in the window until the end of its commit cycle, so rule 3 replays a
pass whose S2 falls there, and a pass whose S1 read falls there replays by rule 2 in the
landing cycle, a load hit included. The fill port yields to the landing write and may write
in the commit cycle. Rule 1 is written as a check that no processor state write meets a
landing snoop write, and it never fires, because rules 2 and 3 replay every such pass first.
Cover properties show a pass and a load reading the state in the cycle a snoop write is
decided, and a pass reading it in the cycle a copyback ends.

``make model`` on tree b263d3b found no error: ``tsd_protocol`` reached 521,794 states,
``tsd_protocol_lines`` 1,544,372 and ``tsd_pipeline`` 178,747. ``make model-drain`` checks the
same pipeline states with the drain check, whose final liveness pass takes most of its time, so
``make model`` leaves it off. ``make model-cex`` gives these counterexamples:

.. list-table:: Counterexamples with a fix disabled
   :header-rows: 1
   :widths: 14 16 70

   * - case
     - model
     - what the run reports
   * - DR-01
     - protocol
     - A ReadShared commits and takes its beats, then another cache's ReadUnique to the same
       line commits before the first has installed: two ordered transactions on one line.
   * - DR-01
     - pipeline
     - A ReadShared of the other agent reaches T+1 while this cache's fill is in
       ``MPH_SERVE`` and is not killed. It commits and gives the other agent a copy, and the
       fill then installs M beside it.
   * - DR-04
     - protocol
     - A store merges into a granted ReadShared and turns it unique. The other cache snarfs,
       and one cache installs M while the other installs S.
   * - DR-04
     - pipeline
     - Same with the other agent keeping its copy: this cache installs M beside it.
   * - DR-05
     - protocol
     - A ReadShared downgrades a windowed line to O. The SC issues an Upgrade, the window
       times out, and the SC fails although it was issued inside the window.
   * - DR-05
     - pipeline
     - The window stays open on a line downgraded to S.
   * - DR-07
     - protocol
     - A store to an M line is in flight when another cache's ReadUnique commits, and the
       store lands in a line that is no longer writable.
   * - DR-07
     - pipeline
     - A store or an AMO to an M line passes S2 in the window of a ReadShared, and its write
       lands after the commit. Which of the two the run reports first varies, because the
       search is multithreaded.
   * - DR-09
     - protocol, two lines
     - A cache cleans its own M line while its only victim entry holds another dirty line: the
       supply copy waits for the victim, the victim's WriteBack waits for the one ID, and the
       ID waits for the supply. The fixed model passes at the same size.
   * - SR-4
     - pipeline
     - With the AMO write stage outside rule 5, a pass issued in that cycle reads the row from
       before the AMO.

The model findings MF-1 to MF-3 of the design review are rules above, each with a directed
test.

What the models leave out, and why:

* Threads, the store buffer, forwarding and fences: they order one core's requests and do not
  change line states; the testbench's witness-order checker covers them.
* AXI errors on fills (``MEM_ERRORS``) are checked on one line only, in ``tsd_protocol``. The
  pipeline model leaves out errors and poison.
* The protocol model has one MSHR per cache (``NMSHR``) and no target merging of loads, and
  LR only from I or a writable line, because two MSHRs per cache do not finish. The cases that need two requests of one cache on two lines (a supply-busy kill
  while the cache's own request waits) are reached through the cache's own CBO instead.
* Aging (``AGING``) is off by default: the arbiter then grants in any order, which includes
  the aged order, so every safety check and the deadlock check still cover it. Starvation
  itself is bounded by the walk above, not by the models.
* Without the drain check, ``make model`` checks every safety property of the pipeline model
  but not that the pipeline and its entries can always drain.
* Deadlock is checked as a one-step property in the protocol model, because rumur's liveness
  pass does not finish at this size. A livelock of kill and retry is not checked there. The pipeline model checks full liveness in ``make model-drain``.
* BackInvalidate and the L2 build, ECC and poison, and the maintenance engine.
