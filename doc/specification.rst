Tsodilo-L1D specification
=========================

Tsodilo-L1D connects eight RV64 cores of four hardware threads each to memory. Each core has a
private 32 KiB 4-way L1 data cache with 64-byte lines. The eight L1s and the memory side share a
split-transaction snooping bus with up to 64 transactions in flight. In the L2 build the memory
side is a shared 1 MiB 16-way L2 in front of a 256-bit AXI4 master, and in the bus-only build the
bus ends directly at the AXI4 master. Everything runs in one clock domain at 400 MHz.

The L1 is lockup-free: a miss of one thread never stalls a hit of another, and hits to other lines
proceed under any number of outstanding misses. The coherence protocol is MOESI with transient
states for a pending fill, a pending upgrade and a copyback in flight, after the reference document
"Cache for Multi-Threaded Processors on a Split-Transaction Bus" (sections 2 and 3). The memory
model is RISC-V RVWMO with multi-copy-atomic stores, the A extension and the Zicbom and Zicboz
cache-block operations. The line states and their transitions are in "Coherence protocol", and the
ports, registers, bus structures and the perform-event record in "Interface".

Parameters
----------

========================================= ====================== ======================================
item                                      value                  package name
========================================= ====================== ======================================
cores (top parameter ``NumCores``)        8, 2 to 8 supported    ``MaxCores``
threads per core                          4                      ``ThreadsPerCore``
physical address                          40 bits                ``PaddrW``
L1 size, ways, sets, line                 32 KiB, 4, 128, 64 B   ``Ways``, ``Sets``, ``LineBytes``
L1 MSHRs, targets per MSHR                8, 4                   ``Mshrs``, ``MshrTargets``
store-buffer entries per core             8                      ``SbEntries``
victim entries and supply entry per core  4 and 1                ``WbVictims``, ``WbSupplyEntry``
bus transaction IDs                       64                     ``TxnIds``
response channel                          256 bits, 2 beats a    ``BeatW``, ``BeatsPerLine``
                                          line
snoop window                              5 cycles (T to T+4)    ``SnoopWindow``
L2 (L2 build)                             1 MiB, 16 ways, 4      "Shared L2"
                                          banks, 32 MSHRs
AXI4                                      256-bit data, 5-bit    ``AxiDataW``, ``AxiIdW``,
                                          ID, 4-bit WUSER and    ``AxiUserW``
                                          RUSER
APB                                       APB4, 12-bit address,  ``ApbAddrW``, ``ApbDataW``
                                          32-bit data
========================================= ====================== ======================================

Units
-----

One L1 (``tsd_l1``) contains the core port, the tag and state pipeline, the data array, the MSHR
file, the store buffer, the snoop pipeline, the writeback buffer, the atomics unit and the
maintenance walker (``tsd_l1_maint``). The bus fabric holds the arbiter, the snoop window, the
ordering point, the ID pool, the response channel and the completion channel. The memory side is
the AXI4 memory port in the bus-only build, and the L2 banks in front of it in the L2 build. The
APB register block holds identification, configuration, the error logs and maintenance.

Core port
---------

A request carries the thread, a 3-bit tag unique among the thread's outstanding requests, the
operation, the AMO function, aq and rl, the fence sets, the physical address, eight byte enables
and 64 bits of store data (``core_req_t``). The L1 drives one ready bit per thread, so a full or
blocked thread never holds back another. Behind the port each thread has a small in-order request
queue. A load to an empty thread queue enters S0 in the cycle it is accepted, ahead of the queued
requests of the threads that follow its own in the round robin. Whether the load may go ahead (its
byte enables, rl and older requests to its line) is known too late to choose the rows that the
arrays read, so its rows are read in the slot it is given, and the slot stays empty if it may not
go ahead.

A response carries the thread, the tag, the aligned 64-bit memory word and a status of
``RSP_OKAY``, ``RSP_ERROR`` or ``RSP_POISON`` (``core_rsp_t``). Only the enabled bytes of a load
response are defined. The channel carries one response a cycle without backpressure, in the order
that "Interface" gives under "Core response channel". A malformed request (byte enables or
operation as that section defines) gets one ``RSP_ERROR`` and has no other effect.

Tag and state pipeline
----------------------

===== =====================================================================================
stage work
===== =====================================================================================
S0    Pick one pass: store-buffer drain, a thread queue head or a load accepted in this
      cycle (round robin), or maintenance. Drive the tag and data row addresses.
S1    Tag row and data rows out, line state read, tag compare, way select of the row and
      word, MSHR, store-buffer and writeback-buffer match, hit or miss.
S2    Syndrome, in-line correction and same-thread store-buffer forwarding on the word,
      response register. MSHR allocation, victim choice, tag and state write.
S3    Response on the port. Store merge and re-encode into the row, row write launched.
===== =====================================================================================

Atomics take two more stages after S2 (see "Atomics unit").

Tags live in two 1R1W register-file copies, one row per set with all four ways: the processor copy
and the duplicate that only the snoop pipeline reads. A tag row is written only when a way is
allocated, to both copies, so the snoop read port is never taken. Line states are flops, one per
line, written by the snoop pipeline, the processor pass and the fill port with fixed priority: a
snoop's change, then the processor pass, then the fill. Replacement is pseudo-LRU per set. A way in
a transient state, with an MSHR, or held by an LR/SC window is never a victim. A CBO leaves its
line stable, so its way is found by tag among the MSHR file's CBO lines. A CBO in S2 keeps its way
from the pass behind it whether or not it allocates, because its outcome comes too late for that
pass's victim choice. A walk pass counts as such a CBO only when it hit its own way (see
"Maintenance").

A load hits in S2 when its line is readable: stable, waiting for an Upgrade (``LS_UPG_S``,
``LS_UPG_O``) or being copied out for a supply (``LS_COPY_O``, ``LS_COPY_I``). A copy-out writes
the line state when it ends, so a load to its set often replays by rule 2 while the copy lasts. A
load stays off a readable line that has an MSHR when the MSHR has committed, since its stores then
perform in the line buffer, or when the MSHR holds an older load target of the same thread, which
must answer first. Such a load merges or waits for the install. A load that corrects a single-bit
error writes the row back only on a stable line.

A dirty victim gives its way to the new line at the miss allocation, so a load to the victim's line
misses, finds it in this cache's writeback buffer and waits until the entry is freed. The wait is
bounded by the copy-out's starvation bound plus the time the WriteBack takes.

MSHR target service, fill row writes, victim copy-outs and snoop supplies take no S0 slot.
Line-buffer responses use response cycles that S3 leaves empty, half lines are written in idle
cycles of their bank, and the fill's final state has its own write port. A miss that finds no free
MSHR waits for a wakeup instead of re-entering S0. A pass that cannot finish (no MSHR, no victim
entry, a line in transition, a bank conflict) replays from its queue and blocks only its own
thread. Younger requests of that thread to other lines may pass it.

The pipeline has exactly five hazard rules:

1. A snoop's state change wins over a processor state write to the same line, and the processor
   pass replays.
2. A processor pass, a load included, replays if a state write to its set (a snoop's commit, the
   end of a copyback or a fill) lands between its S1 read and its S2 write.
3. A processor pass that would change the state or the data of a line with a snoop in the snoop
   window (T to T+4) replays. A data-writing pass (store, AMO, SC, cbo.zero) counts as a change
   until its row write lands and is checked in every stage until then. An LR opening a window
   counts as a change. A load hit replays while the snoop is at T+3 or T+4, because the snoop can
   commit in the load's S3 cycle, except when the load's own MSHR is in the window. A snoop that
   this cache kills through a latched kill (conditions 1 to 4 of "Coherence protocol", "Snoop
   answers") is ignored. A snoop killed only because the supply entry is busy is not ignored.
4. Back-to-back passes to the same set see each other's tag and state writes through a bypass from
   S2 to S1. If the pass in S2 does not write (it replays, or it is an SC that fails on its
   reservation), the pass behind it decides on the row as read. A maintenance walk pass decides the
   same way, but replays instead when the write not made is the tag write of a fill into its own
   way, because it takes its line from that tag.
5. S0 issues no pass to a data row that has a write pending in S1 to S3 or in the AMO stages,
   whatever word the pass wants, so a pass to another word of an AMO's row cannot merge the old AMO
   word back. A copy-out or supply read waits for writes pending to its line.

The snoop pipeline's state write is registered and lands one cycle after the commit that decides
it, to keep the commit input off the line-state flops. A read in the landing cycle sees the write
through a bypass, so every read sees the state as if the write had landed when it was decided. The
S2 decision does not compare the snoop write of its own cycle: that write is a commit, whose line
is in the last cycle of the window so that rule 3 replays every pass that would change or evict it,
or the end of a copyback on a line in ``LS_COPY_O`` or ``LS_COPY_I``, which no pass changes or
evicts. A pass whose S1 read falls in the commit cycle replays by rule 2. Rule 1 is asserted in the
commit and the landing cycle. Fill writes are compared in S2 by set.

Every waiting line-buffer response, fill row write, copy-out and supply read has a wait counter. At
8 cycles S0 leaves the next slot of the needed resource empty: no load is issued into the response
cycle that the line-buffer response needs, and no pass to the bank that the fill, copy-out or
supply needs. A side-port user is therefore served within 8 cycles plus the 3 in which an S3 row
write already in flight can hold its bank, and a line-buffer response within 8 plus 6 cycles when a
local response is urgent at the same time.

Data array
----------

The array has two banks, selected by address bit 5. Each bank holds four way arrays of 128 rows by
288 bits: four SECDED (72,64) codewords, one half line. Every macro write is a whole row. A load
reads its bank's row in all four ways and S1 selects the hit way's codeword. A partial store reads
the row in its own pass, and S3 writes it back merged and re-encoded. A fill writes, and a supply
or victim copy-out reads, one row in each bank.

A correctable error is corrected in S2, logged, and the corrected row is written back through the
S3 write path. An uncorrectable word answers ``RSP_POISON`` and is logged. Poison is kept as a
poison codeword (every check bit inverted) in the arrays and as a per-word bit on the bus and in
the AXI WUSER and RUSER bits, so it survives a round trip through memory.

MSHR file
---------

Each MSHR holds the line address, its request (ReadShared, ReadUnique, Upgrade, or a CBO's
command), its bus phase, its transaction ID, a 64-byte line buffer with per-word poison, and up to
4 targets in arrival order from any threads: loads, store-buffer entries, AMOs, LR, SC and CBOs.
The line buffer always accepts both beats, so the bus never waits for an L1.

A load, store drain, AMO, LR or SC that finds a live MSHR for its line in S1 joins it as a target
in S2, if the MSHR has not reached ``MPH_SERVE`` and has a free slot. Any thread may join a
ReadShared, ReadUnique or Upgrade entry, and no pass joins a CBO's entry. A pass that finds the
MSHR full or serving waits for its install (``WAIT_INSTALL``) and re-enters S0 on the install's
wakeup. A merged target answers as the first target does, also when the entry snarfs or its fill
returns an error.

A miss whose victim is clean (S or E) leaves without a bus transaction, so its MSHR keeps the
victim line as its clean-eviction notice, with which the L2 clears this L1's presence bit at the
miss's commit ("Presence" of "Shared L2"). The bus port presents the notice with every request of
the MSHR, retries included, and Upgrades, CBOs and WriteBacks carry none. The notice is dropped at
the MSHR's own commit and when the MSHR snarfs another cache's response instead, which leaves a bit
set in the L2 and costs at most a needless BackInvalidate.

In S1 every pass looks its line up among the MSHRs' notices, with the allocation and clears of
that cycle. A miss to a line that another MSHR carries as its notice replays (``WAIT_NONE``) while
that MSHR's request is between its grant and its commit (``MPH_BCAST``). Otherwise the miss
allocates and clears that notice in the same cycle, so the line is present again only after a
commit later in bus order (design review PR-1). The fabric broadcasts a request as it was presented
two cycles before the grant, so a grant can still carry a cleared notice: the MSHR refuses a grant
in the cycle of the clear and the three cycles after it and kills that grant itself at T+3. Only a
miss allocation checks the notices, because an Upgrade finds its line present and cbo.clean,
cbo.flush and cbo.inval bring no line in.

Install claims
~~~~~~~~~~~~~~

Requests that wait for an install are ordered by their first such wait (the install order), and a
request keeps its age through every replay until it merges, allocates or finishes. When an MSHR
installs, the oldest requests of that order on its line get a claim on the line for 32 cycles, as
many as keep the holders of the line at four. Every request of the order on the line counts, also
one that was woken early and is in S2 with another result or asleep on another wait, because a
request left out would wait for one more install. The holders of a line are the holders of its
claims and its kept holders.

While a line has a holder, a pass that is not a holder replays instead of allocating an MSHR on the
line, upgrading it, merging into one or being refused an MSHR. A thread or store-buffer pass then
waits (``WAIT_LINE``) until a holder gives up its claim, an MSHR frees or the line is installed,
because a store buffer under pressure that replayed at once would take every slot from a holder. A
walk pass is never a holder and replays on a claimed line (``WAIT_NONE``). A holder gives up its
claim when it merges, allocates or finishes.

A holder whose pass comes back within the 32 cycles and replays is kept: it holds its claim past
them, whatever the wait of the replay, until it merges, allocates or finishes. This holds also for
a replay without a wait, which a snoop in the window or a snoop write under the pass causes about
every five cycles when every L1 contends for the line. A claim ends early only when:

* the holder does not come back within the 32 cycles (it lapses);
* the holder is held behind an older request of its own thread, or is a load waiting for the store
  buffer to drain to the line (``WAIT_SB``), because those requests need the line;
* the claim is not kept and its MSHR installs again on another line within the 32 cycles.

Every other replay of a kept holder waits for the bus, the snoop pipeline, the writeback buffer, a
free MSHR or another thread's LR/SC window (which closes by its time-out), and none of these needs
a pass that the claim holds off, so a kept claim cannot stop the line for good. A holder whose
claim ends early leaves the install order and rejoins it as the youngest at its next install wait.
A reset clears every claim.

When a pass allocates an MSHR on a line, the kept holders of the line are woken in the next cycle
to merge into it. The holders of an installing MSHR keep their claims for another 32 cycles and
count among the holders when the install hands out claims. An install on a line with a kept holder
hands out no claim. A request whose pass waits for the install of its line in the cycle of that
install counts among its waiters if it holds no claim, and a holder whose pass comes back in that
cycle is kept and takes no new claim, so no slot both holds a claim and is kept. Every MSHR
allocated on a held line therefore holds only holders, and all of them fit. A CBO takes an entry of
its own, so a CBO among the holders serves only itself.

A request therefore waits for at most ``I`` = 48 installs before it holds a claim and ``J`` = 8
more as a kept holder. Each MSHR installs at most twice, for its fill and for the Upgrade after an
``LS_UPG_S`` fill. Before its claim, the request waits first for the MSHR that made it join the
order, and every later MSHR of the line is paid for by an older request that left the order: while
the line has a holder only a holder allocates, leaving the order as it does, every holder is older
than every waiter without a claim, and every install hands claims to the oldest waiters, so the
line can be free of holders and MSHRs only after a holder left without allocating. At most 23
requests are older (16 queue slots and 8 store-buffer entries), so the request waits for at most 24
MSHRs. As a kept holder it waits only for the MSHR of its line and those of the at most 3 other
holders, because no holder joins the line while one is kept. Four holders do not always share one
MSHR (a CBO takes its own, and a holder can come back after another holder's MSHR has started to
serve), so one install can serve a single waiter. A holder that loses its claim early is not
covered by these counts. Both counts are proved at a reduced size (tasks ``free`` and ``returns``,
test plan, "Formal verification").

MSHR waiter order
~~~~~~~~~~~~~~~~~

A pass that needs a new MSHR while none is free replays with ``WAIT_MSHR_FREE``, and the L1 records
it in an age matrix of its waiters (16 queue slots, 8 store-buffer entries and the maintenance
walker). While any waiter is recorded, only the oldest may allocate: its wakeup and its S2
allocation are gated on being the oldest, and every other pass that needs a new MSHR is refused,
also one that has never waited. A waiter keeps its place through every replay and leaves only when
its pass merges, allocates or finishes, so a request joins at most once. The walk leaves once its
position is done. A waiter held off a claimed line is passed over at once, because it cannot
allocate before the holders do. If an MSHR stays free for 64 cycles without the oldest waiter
coming back, that waiter is passed over: it keeps its place and the next waiter in age order may
allocate. A passed-over waiter is eligible again when its pass is next refused in S2. When every
waiter has been passed over, the order starts again from the oldest. A waiter is therefore
overtaken by at most the 24 waiters older than it, each taking one MSHR.

Unique requests, service and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stores, AMOs, LR and SC need the line unique. A request may change only before its grant, so such a
target merging into a waiting ReadShared turns it into a ReadUnique. One that merges after the
grant, or into a snarfing MSHR, keeps the ReadShared (design review DR-04). If the fill installs E,
the target performs in the line buffer and the line installs M, or E when no target wrote it. If it
installs S, the MSHR serves the targets ahead of the first such target, installs ``LS_UPG_S`` and
stays allocated as an Upgrade for that target and the ones behind it, which it serves after the
Upgrade commits. From its commit, or the commit it snarfs, until its final state is installed, an
MSHR kills every other request to its line (DR-01).

Targets are served in arrival order from the line buffer, one a cycle. A load target needs a free
response cycle and is counted by the response wait counter. A store target merges its bytes into
the line buffer and performs there. An atomic target runs in the atomics unit on the line buffer's
word. A thread's loads to one line join in program order, and a load that matches its own thread's
store-buffer bytes on a missing or pending line replays until those entries have merged into the
MSHR, so target order equals program order for each thread.

A fill that returns an error answers every load, AMO, LR and SC target ``RSP_ERROR`` and drops
every store target (see "Errors"). It installs ``LS_I`` in the allocated way and frees the MSHR, so
the next access misses and fetches the line again.

Snarf (reference section 2.2, read miss). When another cache's ReadShared commits while this cache
has an MSHR that waits for the bus on the same line with only load targets, this cache answers
shared at T+3, records the transaction ID, withdraws its request and takes that transaction's beats
as its own fill. Both caches install S. If the fabric grants the withdrawn request anyway, the L1
kills it itself at T+3.

Store buffer
------------

Each core has 8 entries, each one aligned 64-bit word with a byte mask. A thread may take an entry
only if every other thread that has none could still get one. Entries coalesce the same thread's
stores to the same word while not draining, and drain oldest first per thread through the pipeline.
A drain that hits a writable line performs the store, and any other drain merges into an MSHR as a
target. Store-buffer data is forwarded only to the thread that wrote it, byte by byte, and only
from entries older than the load. Other threads of the core read the cache, because they are other
harts.

Writeback buffer and supply entry
---------------------------------

The writeback buffer has four victim entries and one supply entry per core. A dirty victim is
copied into a victim entry (rule 5), the line leaves the array, and the entry requests a WriteBack.
Until its WriteBack commits the entry owns the line: it answers owner (and shared for ReadShared)
and supplies data. A ReadUnique, CleanShared or CleanInvalid takes its data and cancels the
WriteBack, and an Upgrade, MakeUnique or MakeInvalid cancels it without data. Once ordered, the
entry kills every request to its line until the memory side acknowledges the write (reference
section 2.2, update acknowledgment). The completion broadcast is registered, so a victim entry is
freed, and stops killing, one cycle after the acknowledgment. A CBO's MSHR completes in the cycle
of its acknowledgment.

The supply entry takes the row pair of an O or M line that must supply at a commit, also for this
cache's own CBO. Victims never use it, so a supplier never waits for a victim to drain. While it is
busy, a command that would need a supply from this cache is killed at T+3 (DR-09).

After the copy for this cache's own cbo.clean the line is clean, because memory now holds it: M
becomes E, and O becomes S when another cache answered shared at the commit and E otherwise. The
state is chosen at the commit and written when the copy has been read.

L1 bus requests
---------------

The bus port of an L1 presents one request at a time from its 8 MSHRs and 4 victim entries
(``src_tag`` 0 to 7 and 8 to 11) and holds it until its grant. In the grant cycle it picks the
asking entry that no other asking entry is ahead of in a registered age order, and presents it in
the next cycle. A request that starts (an entry asks and was not killed since its last grant) goes
behind every other entry in the cycle it starts. The entry granted goes behind every other entry,
also behind a request that starts in the same cycle. A killed entry asks again in the cycle after
its commit without moving, so killed requests are presented in the order of their grants. An entry
that gives up its request before the grant (an MSHR that answers shared to another ReadShared) is
not killed, so when it asks again it starts anew. If the fabric grants the request it gave up, that
grant is the entry's one grant ahead of a waiting entry.

While an entry asks, every other entry of the L1 is therefore granted at most once, so a waiting
request or retry is presented within 11 grants of its own L1. ``tsd_l1_bus_port_chk`` asserts this
in every simulation (``a_served_once``), and ``make formal`` proves it on the port by k-induction
(``tsd_l1_bus_port``, ``order``).

Atomics unit
------------

AMOs, LR and SC run in the L1 once the line is held E or M. An atomic goes through S0 to S2 like a
load, reading its word and row, and then through A1, which holds the AMO ALU, and A2, which writes
the merged and re-encoded row through the pipeline's write port and answers the core. An AMO or SC
that hits E turns the line to M in S2. Rule 5 holds the whole row from the atomic's S0 until its A2
write, and S0 issues nothing in the cycle after an atomic, so no S3 write or response meets the A2
write or response.

An atomic that misses, or hits S or O, becomes an MSHR target. It joins a live MSHR of its line
under the merge rules, as a store does, and otherwise allocates a ReadUnique or an Upgrade. An LR
takes this path rather than merging like a load, because its window must open on a line held E or
M. An atomic of another thread that would join an MSHR while a window protects the line replays, as
on a hit. The MSHR hands an atomic target's word to A1 and waits for the result from A2 before it
serves its next target, so a younger target sees the new word. An atomic target skips rule 3, since
the MSHR kills every snoop to its line from its commit to its install. The line installs M when a
target wrote it. Any pass in A2 holds the response port for its cycle, also one that rule 3 drops
there, because the drop comes too late to hand the port to another response.

The thread queue applies aq, rl and RCsc order when it issues an atomic, so a merged atomic
performs at the same point of its thread's order as one that allocated. An atomic waits for its
thread's older requests to its line and holds the younger ones until it answers, so it never shares
an entry with another target of its own thread. Between threads, arrival order is the order of
performance: a store, AMO or successful SC of another thread served ahead of an SC ends the SC's
reservation, and the SC fails.

A failed SC answers 1 and writes nothing, and a successful SC answers 0. An SC without its
reservation fails in S2 without a bus request, whatever the line's state. An AMO or LR that reads a
poisoned word answers ``RSP_POISON`` and writes nothing, and such an LR sets no reservation.

Reservations and the LR/SC window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

LR fetches the line unique and sets the thread's reservation, replacing any earlier one. An LR
served as an MSHR target opens its window in A1 and sets its reservation in A2, as a hit does. An
LR that sets none (a clearing event meets its line in S2, A1 or A2, it reads a poisoned word or its
fill fails) leaves the thread with no reservation. The reservation is cleared by the thread's SC,
by another thread's store, AMO, SC or cbo.zero to the line, by a snoop that invalidates the line,
by the commit of a cbo.flush or cbo.inval of the line from any thread of this core, and by
eviction. Every reservation on the line ends together.

After an LR responds, the line is protected for ``LRSC_WINDOW`` cycles (128 after reset). During
the window every snoop to the line is killed, ReadShared included, other local threads' stores,
AMOs and CBOs to it replay, and it cannot be evicted, so an SC inside the window always completes
in the L1. The window closes at the thread's SC, at its next request other than an SC or a fence,
or at the time-out. The count stops while the thread's SC is in S1 or S2, so an SC that reached the
pipeline in time is never failed by the time-out. Because the port takes younger requests of the
thread while its LR waits, such a request can be accepted before the window opens. An LR passed in
this way opens no window but still sets its reservation, and an SC or fence accepted before the LR
answers does not stop the window. The window opens in A1, where the LR also replays if a snoop it
does not kill is in the snoop window (rule 3).

Once a window has killed a snoop or replayed a local request, no new window opens on that line, for
any local thread, until the killed request has committed or the replayed request has ended (design
review SR-2). A store ends when it performs or is dropped, an AMO or SC when it answers, and a CBO
when its MSHR answers it after its commit. The L1 records the line and clears the block when a
transaction of another agent to the line commits or when the replayed request ends. An LR in that
time sets its reservation without a window. The L1 holds one such block per thread, so a thread
whose window left a block opens no window on any line until it clears. A kill or replay in the
cycle an LR enters A1 counts already, on the LR's line or the thread's old window.

An SC on a line downgraded to S or O issues an Upgrade, or joins the Upgrade another thread has
issued. If the Upgrade loses the line before its commit, its requester kills it and the SC fails:
the invalidation has cleared the reservation, so the MSHR, which continues as a ReadUnique, serves
the SC as a failure, whichever thread allocated it.

Livelock bound. A window kills and replays on its line for at most ``LRSC_WINDOW`` cycles, and
before another window opens there every killed request has committed and every replayed write has
performed. A killed request is aged, so it wins arbitration within the fabric's bound. An LR/SC
pair whose LR opened a window and whose SC follows within it, with no request between them,
succeeds. While threads contend on one line, at least one SC succeeds or one killed or replayed
request completes in every ``LRSC_WINDOW + G + 5 + D`` cycles (``G`` and ``D`` as in "Response-time
bound"), so every request meets at most one window per attempt.

Snoop pipeline
--------------

The snoop pipeline takes one broadcast a cycle. At T it reads the duplicate tags. At T+1 it
compares tags, reads the line state, matches the MSHRs and writeback entries and latches the kill
conditions 1 to 4 of "Coherence protocol". At T+2 it combines the answer, adding the supply-busy
kill, and at T+3 it drives shared, owner, kill and snarf. Snarf is set, masked by this L1's kill
like shared, exactly when an MSHR answered shared to this ReadShared, because such an MSHR takes the
response as its fill whenever the transaction commits. At T+4 it applies the commit's state change. A
supplying M or O line enters copyback in flight, its row pair is copied into the supply entry when
no write to the line is pending, and the line takes its final state.

Bus fabric
----------

Transactions are ReadShared, ReadUnique, Upgrade, MakeUnique (cbo.zero), WriteBack, CleanShared
(cbo.clean), CleanInvalid (cbo.flush), MakeInvalid (cbo.inval) and BackInvalidate (from the L2).
Arbitration takes two registered cycles, A1 and A2, and a transaction then runs from T to T+4 as
"Interface" gives under "Internal bus interface". Commits happen in broadcast order at T+4, the
ordering point. The commit's shared and owner bits combine every answer but the requester's, and
for CleanShared and CleanInvalid the requester's owner answer as well, because the requester then
supplies its own dirty line to the memory side.

No two transactions to one line are in the window together, and an ordered transaction kills later
ones to its line until it completes, so each line has at most one ordered transaction. A
transaction that moves data is in progress from its commit to its last beat, and a WriteBack, or a
CleanShared or CleanInvalid with an owner, until the acknowledgment reaches its requester. The
requester's own later requests are killed as well: an L1's WriteBack while its CleanShared or
CleanInvalid with data waits, and its MSHR requests while its WriteBack of the line waits. A killed
transaction frees its ID and gets no data.

Aging. A requester ages when its transaction is killed and whenever A2 does not grant its request,
and stays aged until its next grant. A2 takes a BackInvalidate first, then aged requesters oldest
first, then round robin among the others. Requesters that age in one cycle follow the round-robin
order after that cycle's winner, and a winner that ages in that cycle goes behind them.

Line order. Aging orders only requesters that ask in the same cycle, and a killed request is
presented again only behind the other entries of its L1. The fabric therefore records for each L1
its oldest request killed for its line, by another L1's kill or by the line order itself: the line,
the requester tag and whether it was a ReadShared, made at T+4 of the kill when the L1 holds no
record, and kept in the order made. At T+2 the fabric kills at T+3 each L1 request in the window on
whose line another L1 holds an older record than any of its own L1 there. The compare is at T+2
because the next broadcast to a line can come three cycles after a killed one. WriteBacks and
memory-side requests are never killed by the order, because the holders of the line may need them.
A record ends when:

* a request of its L1 other than a WriteBack commits unkilled on the line;
* another L1's ReadShared of the line commits unkilled, the recorded command is a ReadShared and
  the L1 answered shared, because its request snarfed the data;
* its L1 broadcasts the recorded tag on another line, or another of its entries twice since the
  recorded tag was last broadcast (see "L1 bus requests");
* its L1 has not been broadcast for 2,047 cycles, longer than the retry bound ``5 + G`` of eight
  L1s in the L2 build.

An L1 holds one record, so only the first of several requests killed on different lines is recorded
until it ends. The oldest record on a line is never killed by the order, so each other L1 takes a
recorded line at most once before the recorded request commits.

Memory-side queue. The memory side shows a head and a next request. A1 registers its first request
not yet granted, and in a cycle in which A2 grants it, the one behind. Every pair match in A1 is
taken against the A2 copies, so an L1 request beside a winning head is matched against the head's
line. The memory side is therefore granted at most twice in a row and twice in any three cycles
(``MemGrantRun``, ``MemGrantSpan``). An L1 keeps showing its request in the cycle its grant is
seen, so an L1 is never granted in the two cycles after its grant. The queue changes only how often
the memory side is granted, so the protocol models leave it out.

Grant bound. Once a request has lost one A2 cycle it is aged, so every other requester is served
ahead of it at most once, at a cost of at most five A2 cycles (the win and four in which a shared
line is blocked), also for memory-side grants in adjacent cycles, which are never to one line. A
request first held in cycle P can win in P + 1, and a line broadcast just before can block it for
four cycles. With B grants to the memory side (BackInvalidates, and memory-side requests ahead in
the order) and F cycles without a free ID while it waits, the broadcast comes by:

============================================ ==========================================
request                                      broadcast at the latest
============================================ ==========================================
L1 request held from cycle P                 P + 6 + 5 (NumCores - 1 + B) + F
L1 retry after a kill at commit cycle K      K + 7 + 5 (NumCores - 1 + B) + F
memory-side request held from cycle P        P + 6 + 5 NumCores + F
BackInvalidate held from cycle P             P + 6 + F
============================================ ==========================================

A memory-side request queued as next is counted from the cycle it becomes the head. In the bus-only
build B = 0, so with eight L1s a held request waits at most 41 cycles and a retry 42, plus F. The
constants and formulas are in ``tsd_bus_fabric_bound_pkg`` (``rtl/checkers``), from which the
checkers and testbenches take them.

The response channel carries one 256-bit beat a cycle, out of order and without backpressure,
because every receiver reserves space before the commit. The fabric picks among sources round
robin, a line's two beats back to back. The completion channel carries one memory-side write
acknowledgment a cycle.

Memory side
-----------

Bus-only build. The AXI port takes committed reads without an owner (a two-beat INCR burst) and
WriteBack and CBO data (full-line writes), and acknowledges a write on the completion channel after
its BRESP. Each line in flight holds one of 32 read or 32 write slots, one AXI ID each, and the
port kills a transaction it has no slot for. In the L2 build the four L2 banks are the memory side,
with the AXI port behind them.

Slot reservations. The first read and the first write of each L1 killed for want of a slot take a
reservation of that L1 (requester tag and line). Later requests of the L1 killed for want of a slot
are recorded in the order of their kills, also when a slot is free while an older one is recorded,
and when the reservation ends it is handed to the oldest recorded request, which learns its line at
its next broadcast. A recorded request keeps its place until it commits unkilled, also when it
takes a free slot without the reservation or is killed at that commit by another agent. It leaves
earlier only when it is handed the reservation or its L1 broadcasts its tag on other business (a
command that needs no slot of this kind).

From 96 cycles after the kill or the hand-on, a reservation keeps a slot for its requester: a
transaction without a held reservation takes a slot only while more slots are free than are held,
and a held requester only while more are free than there are older held reservations of other L1s
whose requesters have not yet taken one. The hold starts late so that most killed requests find a
slot on their own, which keeps the response channel busy. The reservation ends when its requester's
transaction commits unkilled, or when the requester has not been broadcast for 511 cycles, longer
than the retry bound ``5 + G`` of eight L1s. A requester broadcast in the cycle its reservation
would expire keeps it, and so does a transaction killed by another agent.

A reserved request can end without a commit of its own, for example when its MSHR snarfs. The
memory side cannot see who answered shared, so it ends the reservation when the broadcasts show
that the request is gone:

* the L1 broadcasts the same requester tag on another line, or the same line with another tag;
* the L1 broadcasts the reserved tag with a command of the other kind (a write for a read
  reservation, or the reverse), or any command of another of its entries for the second time since
  the reserved request was last broadcast (see "L1 bus requests");
* another agent's command other than a ReadShared commits unkilled on the line of a reserved
  WriteBack, because the victim then gives the line up.

When the broadcast that ends a reservation is itself killed for want of a slot, the reservation
goes in the same cycle to the oldest recorded request, or else to that broadcast. A ReadShared that
holds a store target does not snarf and keeps its reservation when another agent's ReadShared of
its line commits with shared.

Shared L2
---------

The L2 build puts a shared 1 MiB, 16-way, inclusive L2 with 64-byte lines between the bus fabric
and the AXI port. It is one agent (``MemAgent``) with the ports of the bus-only memory port, so the
fabric is the same in both builds. ``tsd_l2`` holds four banks (``tsd_l2_bank``) and the memory
side ``tsd_l2_mem``, which merges their answers, requests, beats and completions onto the agent
ports and their reads and writes onto the AXI port.

==================================== =========== ===================
L2 parameter (``tsd_l2_pkg``)        value       package name
==================================== =========== ===================
banks                                4           ``L2Banks``
sets per bank                        256         ``L2Sets``
ways                                 16          ``L2Ways``
tag, line-address bits 33 to 10      24 bits     ``L2TagW``
MSHRs per bank (32 in all)           8           ``L2Mshrs``
hit-data queue per bank              4 lines     ``L2HitLines``
reset sweep per bank                 256 cycles  ``L2SweepCycles``
==================================== =========== ===================

With ``a`` the line address (byte address bits 39 to 6) and ``t = a[33:10]`` the tag, the bank is
``a[1:0]`` XOR each of the twelve 2-bit fields of ``t``, and the set is ``a[9:2] ^ a[17:10] ^
a[25:18] ^ a[33:26]`` (``l2_bank_of``, ``l2_set_of``). Only tag bits enter the folds, so the line
of a way is rebuilt as ``{t, set ^ fold8(t), bank ^ fold2(t)}`` (``l2_line_of``). Without the
folds, per-thread buffers on large power-of-two boundaries fall into one set and bank. Consecutive
lines still go to the four banks in turn, because the fold of a tag is the same for all of its
1,024 lines.

Arrays
~~~~~~

The tag array holds per set and way the 24-bit tag, valid, dirty (newer than memory) and the
presence vector, one bit per L1 that may hold the line (see "Presence"). It is a 1R1W array of 256
rows by 16 ways of 36 bits, built from 9 columns of two stacked 128x64 register-file macros and
written with the per-bit mask, so a way is written without a read. The read port serves the
lookup and the write port the state writes, so a lookup is never held off.

Each way of the data array is three single-port macros of 256 rows: two 256x256 macros for line
bytes 0 to 31 and 32 to 63, and one 256x64 macro for the check bits of the eight codewords. The
macros have no write mask and a 72-bit codeword does not tile them, so data and check bits are
separate and the L2 writes only whole lines. Each way has its own macros, so a read of one way and
a write of another proceed in the same cycle.

Lookup pipeline
~~~~~~~~~~~~~~~

Every bank takes every broadcast and answers it at T+3, but acts on it, and may kill it, only when
the line's bank index is its own. The lookup runs in the snoop window beside the L1s:

====== ===================================================================================
cycle  work in the bank
====== ===================================================================================
T      Bank and set index, tag row read.
T+1    16-way tag compare with the state writes of T and T+1 forwarded. Match against every
       MSHR's line and victim line, and the set's ways held by MSHRs.
T+2    Kill decision, MSHR and hit-queue reservation, victim class for a miss. Hit way's
       data macros read.
T+3    Answer (kill, never shared or owner). Victim way picked within the class. Data out
       and way selection.
T+4    Commit. SECDED correction of the eight words into the reserved hit-queue entry.
       State write registered for T+5, MSHR allocated.
T+5    Beat 0 of a committed read hit presented, beat 1 in the cycle after it is taken.
====== ===================================================================================

The row read at T stays with the transaction until its commit, and every state write to the set
meanwhile is applied to it. The result is dropped when the transaction is killed or an L1 answers
owner. ``tsd_l2_lookup`` holds the stages, and ``tsd_l2_commit`` decides the T+4 actions.

Transactions
~~~~~~~~~~~~

The bank answers only kill. It never answers shared, so an L1 that reads a line no other L1 holds
installs it E, and never owner, because an L1 owner's data is newer. At the commit:

========================== ========== ==================================================================
command                    lookup     at the commit and after
========================== ========== ==================================================================
ReadShared or ReadUnique   hit        Without an owner, the corrected line from the hit queue. With an
                                      owner, the L1 supplies and the queued line is dropped.
\                          miss       An MSHR takes the line and a victim way, reads the line over AXI
                                      and evicts the victim meanwhile. Beat 0 goes to the requester in
                                      the cycle the last AXI beat arrives, beat 1 in the next cycle, and
                                      the line is loaded into the array's write stage (dirty
                                      clear) then, or from the next cycle on when the last beat came
                                      later.
Upgrade                    hit        Only the presence changes. An Upgrade cannot miss.
MakeUnique                 hit        The requester zeroes its own copy.
\                          miss       As a read miss without the AXI read: the line is written as zeros,
                                      dirty, once the victim is out.
WriteBack                  hit        An MSHR takes both beats, writes the line, sets dirty and sends
                                      the completion.
CleanShared                hit, clean Without an owner nothing, and the CBO completes at the commit.
                                      With an owner, an MSHR takes both beats, writes them over AXI and
                                      into the array, and completes after BRESP, because the owner can
                                      be an unordered victim that the CleanShared cancels.
CleanInvalid               hit, clean The L2 copy is invalidated at the commit. With an owner, an MSHR
                                      takes both beats, writes them over AXI and completes after BRESP.
CleanShared, CleanInvalid  hit, dirty Killed at T+3. If an MSHR is free, it reads the line from the
                                      array, writes it over AXI and clears dirty after BRESP, so the
                                      retry finds it clean.
MakeInvalid                hit        The L2 copy is invalidated, dirty or not.
any CBO                    miss       Nothing. No L1 can own a line the L2 does not hold.
BackInvalidate             own        The requesting MSHR takes the outcome. The bank never kills its
                                      own.
========================== ========== ==================================================================

By inclusion, a read with an owner, a WriteBack and an Upgrade always hit, which the bank's checker
asserts. A cbo.clean or cbo.flush therefore responds only after every dirty copy, in an L1 or the
L2, has reached memory and been acknowledged by BRESP, and after a cbo.flush or cbo.inval no copy
is left in the L2 (design review SR-1). A DMA write to memory followed by a cbo.inval is read back
from memory.

Presence
~~~~~~~~

Each way's presence vector has one bit per L1. A bit may be set for an L1 that does not hold the
line, but is never clear for one that does, which the inclusion checker asserts per L1 in every
L2-build test. At each commit that is not killed the bank changes the presence of the committed
line:

=========================================== =====================================================
command, by L1 c                            presence of the line
=========================================== =====================================================
ReadShared                                  bit c and the bit of every L1 that snarfs the response
                                            (``bus_commit_t.snarf``) are set
ReadUnique, Upgrade, MakeUnique             only bit c
WriteBack                                   bit c cleared
clean-eviction notice                       bit c cleared, unless cancelled
BackInvalidate, CleanInvalid, MakeInvalid   empty
CleanShared                                 unchanged
=========================================== =====================================================

An L1 evicts a clean line without a bus transaction, so the miss that evicted it carries the line
as its notice (``victim_valid``, ``victim_line``). The bank that owns the victim line queues the
notice at the miss's commit in a queue of four entries, and a full queue drops it. A queued notice
takes the tag-read slot in a cycle with no broadcast to the bank, ahead of the maintenance walk, and
passes down the lookup pipeline like a broadcast, so its read-modify-write is ordered against every
other state write. At T+4 it clears the L1's bit in the way that holds the line, or, while an L2
MSHR has not yet written the tag of the line or its victim, in that MSHR. A commit that sets the
L1's bit for the line, by its own broadcast or its snarf bit, cancels that L1's notices for the
line, queued or in the pipeline (design review PR-2). A dropped notice only leaves a bit set, which
costs a needless BackInvalidate. At four entries against about 0.11 notices and 0.75 free
tag-read slots a cycle, the queue is rarely more than one deep.

An L2 MSHR keeps the incoming line's presence apart from its victim's, from the commit until the
fill writes the tag (PR-3). A notice, BackInvalidate or WriteBack of the victim changes only the
victim's presence.

Kill rules
~~~~~~~~~~

The bank answers kill at T+3 when any of these holds at T+2:

1. The bank is sweeping its tags.
2. An MSHR holds the line as its line or as its victim. The bank's own BackInvalidate is the
   exception.
3. An older transaction in the pipeline that may still allocate an MSHR chose the line as its
   victim, or an older walk pass took it. The transaction right ahead picks its victim way at T+3,
   in the same cycle as this decision.
4. The command needs an MSHR (a read or MakeUnique that misses, a WriteBack, a CleanShared or
   CleanInvalid that hits) and every MSHR is in use, reserved by an older transaction or held for
   another L1's reservation.
5. The command is a ReadShared or ReadUnique that hits and every hit-queue entry is in use or
   reserved.
6. The command is a CleanShared or CleanInvalid that hits a dirty line.

A reservation is taken at T+2 and released at T+4 when the transaction is killed or does not need
it. The first request of each L1 killed by rule 4 takes an MSHR reservation of that L1 in the bank,
with the rules of the memory port's slot reservations but a hold that starts 224 cycles after the
kill. A held reservation counts as one more reserved MSHR for every other transaction and for the
walk. The reservation ends at the requester's unkilled commit, with an MSHR or on a hit, after
2,047 cycles without its requester, or in the cases of the memory port that show the request gone,
and every bank watches every broadcast of the L1 for them.

MSHRs and eviction
~~~~~~~~~~~~~~~~~~

Each MSHR holds its line, set and way, the victim's tag and state, the transaction ID and
requester, a fill buffer (AXI read data, WriteBack data) and a victim buffer (a dirty victim, a
line being cleaned, CBO data from an L1 owner). MSHR ``m`` of bank ``b`` owns AXI read and write ID
``8 * b + m``, so an MSHR never waits for an ID, and reads and writebacks cannot deadlock on IDs. A
way held by an MSHR is never a victim.

The victim class is chosen at T+2 among the ways that no MSHR holds, that no older transaction in
the pipeline hits, chose or took, and whose state is not written in that cycle: an invalid way
first, then a clean way with empty presence, then a dirty way with empty presence, then any. The
first condition keeps a line that an older hit will give to an L1 from being chosen with the
presence read before that hit commits (PR-4). At T+3 the bank
takes the first way of the class at or after a rotating pointer, which moves at every allocation,
leaving out the way that the transaction right ahead picked in the same set. When that empties the
class it takes the first such way of all the ways left at T+2.

A miss allocates at its commit. The MSHR queues its AXI read, and when the victim's presence is not empty it
requests a BackInvalidate for the victim line at once, so the two overlap. If the BackInvalidate is
killed, the MSHR requests it again. At its commit every L1 copy goes to I, and a dirty L1 copy is
supplied to the victim buffer. A victim dirty in the L2 and not supplied is read from the array. A
dirty victim is then written over AXI. The fill is written into the array after the victim has left
it, then the tag. The MSHR is freed when fill and tag are written and the victim's write has its
BRESP, and holds both lines until then. An MSHR that finishes in cycle ``t`` is counted free by the
reservation at T+2 = ``t``. Every state change of a held way is applied to the MSHR's copy of the
victim state as well.

``tsd_l2_mem`` queues up to two BackInvalidates, taken from the banks round robin, as the memory
side's head and next. The bank learns the outcome from the commit, which carries ``src`` =
``MemAgent``, the line and the MSHR number as ``src_tag``. Beats go to the fabric round robin, a
line's two beats back to back, and completions one a cycle.

Errors and poison
~~~~~~~~~~~~~~~~~

Every word read from the data array is checked. A correctable error is corrected in line and
logged. A read hit that the bank did not kill and that found only correctable errors writes the
corrected line back to its way ahead of any MSHR write, unless an MSHR takes the line or its way
first. A cleaning read (a CleanShared, CleanInvalid or ``CLEAN`` walk of a dirty line) that found
only correctable errors writes the corrected line back before the MSHR is freed. A victim read, and
the read of a line that ``FLUSH`` removes, is not written back. An uncorrectable word is sent with
its poison bit. A read with errors in several words gives one event for the lowest uncorrectable
word, else the lowest corrected one. Bank ``b`` logs as source ``ErrSrcL2Base + b`` (9 to 12), with
origin ``PIPE`` for a read that answers a request and ``COPY`` for a victim or cleaning read. A
word read over AXI with RUSER set is stored poisoned.

An SLVERR or DECERR on either beat of a fill makes the whole line an error. Both beats go to the
requester with ``err`` set, so every target of every L1 MSHR that takes them, snarfers included,
answers ``RSP_ERROR``. Neither the L2 nor any L1 installs the line, and the error is logged once.
An error on a write is logged, and a CBO's completion carries ``err``. AXI errors are logged as
source 8, as in the bus-only build. An armed injection flips the chosen bits in the bank's next
data-array write, once per arming, and the bank answers with ``inj_done_t`` (set and way) in the
next cycle.

Reset sweep and hit latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset the four banks write every tag row invalid, one set a cycle and all 16 ways at once, in
cycles 0 to 255, where cycle 0 is the first cycle after the reset has left the synchronizer. While
they sweep, ``tsd_l2`` holds its sweep output high, ``tsd_top`` holds every thread ready low and
passes no request on, and the register block holds ``apb_pready_o`` low. The readies rise in cycle
256. The data arrays are not swept, because a way is read only after it has been written.

An unloaded request that hits in the L2 takes 16 cycles from acceptance to response by this walk,
against the requirement of 20:

=============== ==================================================================
cycle           event
=============== ==================================================================
t               request accepted, S0
t+1, t+2        S1 miss, S2 MSHR allocation
t+3, t+4        request registered (A1), grant (A2)
t+5 to t+8      broadcast T, bank tag read, compare, data read, way selection
t+9             commit (T+4), correction into the hit queue
t+10            beat 0 presented and taken
t+11, t+12      beats 0 and 1 on the beat broadcast
t+13 to t+16    line buffer, target service, response register, response
=============== ==================================================================

``top_hit_latency_l2_c2`` measures 15 cycles (``make test``), one less than the walk. The cycle
that the walk counts in excess has not been traced.

Register block
--------------

The APB4 slave (``tsd_apb_regs``) holds identification, configuration, the interrupt summary, one
error log per source (``tsd_err_log``) and the maintenance sequencer (``tsd_maint``). The map is in
"Interface" and ``sw/tsd_regs.h``.

Every source (each L1, each L2 bank and the AXI port) drives at most one error event a cycle
(``err_event_t``: kind, source, origin, physical address, syndrome or AXI response). An L1 sends in
this order of priority a dropped-store event of its MSHR file, a pipeline ECC event (queued, and S0
issues no pass while the queue holds one) and an event of a side read (copy-out or supply). A read
that finds errors in several words of a row reports one event, uncorrectable if any word is, with
the lowest such word's address and syndrome. A read of a word stored poisoned is logged as
uncorrectable with syndrome 0xFF each time it is read from an array. Loads served from a fill's
line buffer are not logged. Side reads never wait for the log, so each bank keeps a queue of two
side-read events. An event that finds its queue full is dropped, and the next event queued for that
bank sets ``OVERFLOW``.

Error injection. The register block drives one ``inj_ctrl_t`` to each L1 and each L2 bank, and only
the target's is armed. It holds the 64-bit word of the line and a 72-bit flip mask. The target
applies the mask to that word's codeword, after the check bits are computed, in its next data-array
write that contains the word, and answers with one ``inj_done_t`` pulse giving the set and way. The
target's own fired flag, set by the flip and cleared when the arm input is low, makes one arm cause
exactly one flip although the arm falls a cycle or two after the pulse.

Maintenance
-----------

The maintenance engine runs one operation at a time, started by a write of ``MAINT_CTRL`` with
``START`` set. It drives a maintenance port into each L1 and each L2 bank, each of which answers
with a done pulse when its share is finished. ``MAINT_STATUS.BUSY`` is high from the cycle after
the start until the cycle in which the last share is done, when ``DONE`` and
``ERR_STATUS.MAINT_DONE`` are set.

Whole L1
~~~~~~~~

For ``SCOPE`` L1, or every L1 at once for ``SCOPE`` ALL, the walker of the L1 walks its 512 line
positions in set order and way order within a set. Each position is one maintenance pass, which
enters S0 behind the store-buffer drain, the thread heads and any load arriving at the port. A
maintenance pass that has waited 8 cycles takes the next slot ahead of them, so the walk issues a
pass at least once every 9 cycles under any traffic. On an idle L1 it issues one position a cycle,
and ``DONE`` is set 517 cycles after the access cycle of the ``START`` write (515 from the L1's
start pulse to its done pulse). A maintenance pass writes no data row, so by rule 5 it holds back
no pass behind it and no copy-out or MSHR row read waits for it.

The pass carries only the set and way. S1 reads the line address from the tag row and looks it up
in the MSHRs and the writeback buffer as for any pass, and the pass acts on the line that the
position holds at that time. An invalid way counts as I even when its old tag names a line that
another way of the set holds. By the state at the pass:

* I: nothing.
* S or E: ``INVALIDATE`` and ``FLUSH`` put the line in I without a bus transaction, and ``CLEAN``
  does nothing.
* M or O: ``INVALIDATE`` puts the line in I and discards the dirty data without a bus transaction,
  ``CLEAN`` acts as a ``cbo.clean`` from this L1 (leaving E or S), and ``FLUSH`` as a ``cbo.flush``
  from this L1.
* Transient, held by an LR/SC window, with an MSHR of its own or in the snoop window: the pass
  replays until the line is stable.

A pass that cannot get a resource (an MSHR or a writeback entry) replays as a thread's CBO does.
The walk issues one position a cycle without waiting for results. When a pass replays, the walk
goes back to that position and issues again from there, and the walker ignores the results of the
passes already behind it. A ``CLEAN`` or ``FLUSH`` of a dirty line takes an MSHR as the CBO would,
and the MSHR answers the walker. The share is done when the pass at the last position has left S2,
no earlier pass replays and every MSHR that the walk took has finished.

A walk pass replays on a held way when an LR/SC window holds it, an MSHR with a CBO of its line
exists, or a CBO pass of its line is in S2. A walk pass in S2 counts as such a CBO only when it hit
its own way, because a pass that missed its own way names the old tag of an invalid way, which can
be the line another way holds, and a rewinding walk would then hold itself for ever. A set holds at
most one valid way of a line, so no walk pass can hold another, and on an L1 without core traffic a
walk pass is held only by a window, which closes within ``LRSC_WINDOW``, or by the MSHR of its
line, which ends within the response-time bound. A walk pass behind a pass that does not make its
intended write decides on the row as read (rule 4), and replays for it only when that pass was a
core miss whose fill of the walk pass's own way was not made. Walk passes write no tag, so without
core traffic no walk pass replays for another. ``tsd_l1_walk_hold_chk`` asserts these rules in
every simulation: ``a_walk_held_by_walk``, ``a_walk_held_idle`` (no replay on a held way without an
MSHR of its line once ``LRSC_WINDOW + 16`` cycles have passed with no core pass offered, no window
opened and no protected line changed) and ``a_walk_lost_behind_core``.

A walk pass takes a new MSHR under the MSHR waiter order, in which the walker is one more waiter,
recorded when its pass is first refused. It keeps its place while the pass replays for another
reason and leaves when its position finishes, and it is passed over like any waiter. During one
stay at most the 24 waiters ahead of it take an MSHR before it does, each within ``B + 64`` cycles
of the one before (``B`` of "Response-time bound"), and the walk's pass then reaches S2 within 11
cycles. A walk position therefore waits for an MSHR at most ``P = 25 * B + 24 * 64 + 11`` cycles,
which is 37,190,622 cycles with two L1s and 851,467,422 with eight in the bus-only build, for ``L =
200`` and the window at its reset value. The walker's checker asserts the count of 24
(``a_mshr_wait_bound``), and the testbench checks ``P`` for its own AXI latency. While no thread
head, bypass load or drain is offered at S0, a walk must finish a position or see one of its CBOs
end at least once every 8,192 cycles (``a_walk_progress``). This limit lies below ``B``, so it
checks the usual case rather than the bound.

Whole L2
~~~~~~~~

For ``SCOPE`` L2, or after every L1 for ``SCOPE`` ALL in the L2 build, each bank's walk unit
(``tsd_l2_walk``) steps through its 256 sets and 16 ways in order. It offers a pass in every cycle
in which no broadcast to the bank reads the tag array, and not during the sweep. The pass goes down
the lookup pipeline without answer or commit, names its line from the way's tag at T+1 and is
decided at T+2 on the way's state:

* invalid: nothing;
* empty presence and clean: ``INVALIDATE`` and ``FLUSH`` make the way invalid at T+4, ``CLEAN`` does
  nothing;
* empty presence and dirty: ``INVALIDATE`` makes it invalid and discards the data, ``CLEAN`` has an
  MSHR clean the line, ``FLUSH`` has an MSHR write the line and then make it invalid;
* presence not empty: an MSHR issues a BackInvalidate for ``INVALIDATE`` and ``FLUSH``, then ``INVALIDATE``
  discards any supplied data and ``FLUSH`` writes the supplied data, or else a dirty array line,
  before the way is made invalid. ``CLEAN`` does nothing on a clean line and has an MSHR clean a
  dirty one.

A clean is the MSHR job of a CleanShared of a dirty line. A removal issues its BackInvalidate,
takes supplied beats as for a miss's victim, writes over the eviction's AXI path and ID, and writes
the tag invalid once the write has its BRESP. ``FLUSH`` and ``INVALIDATE`` issue a BackInvalidate only for lines with presence.
``SCOPE`` ALL therefore cleans or flushes the whole subsystem to memory.

A pass retries when at T+2 its way is held by an MSHR, is hit or chosen by an older transaction
(for the miss right ahead, any way it may pick), or has its state written, and when it needs an
MSHR and none is free. The walk then goes back to that position and drops the pass behind it, so
positions are decided in order, each once. In every 8,192 cycles in which no broadcast takes the
tag-read slot, the walk decides at least one position (``a_walk_progress``). The share is done when
the last position is decided, no walk pass is left and every MSHR the walk took is free, which is
after the BRESP of every write it started. An empty, idle bank answers 4,103 cycles after the start
(``make test``, ``l2_bank_walk_s1``).

One line and core traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

For ``SCOPE`` LINE the engine hands ``cbo.clean``, ``cbo.flush`` or ``cbo.inval`` of the line at
``MAINT_ADDR`` to the L1 of core ``TARGET``, which performs it as a CBO from one of its threads,
with its effect in every cache and the L2. It enters S0 as a walk pass does, is done when that CBO
would respond, and its error status is logged, not reported in ``MAINT_STATUS``.

Core traffic goes on during an operation, with these outcomes:

* A core request and a maintenance pass on one line in one L1 are ordered freely. A load after an
  invalidating pass misses and refetches. A store that performed before an ``INVALIDATE`` pass
  dropped the line is lost with the rest of the dirty data.
* A walk pass and a core request in the pipeline follow the hazard rules. A request behind a pass
  that drops a line sees I through the S1 bypass, and a walk pass behind a request that allocates
  the way sees ``LS_FILL`` and replays.
* A line installed or written at a position the walk has passed is not affected, and one at a
  position not yet reached is handled when the walk reaches it.
* After ``CLEAN`` or ``FLUSH`` with ``SCOPE`` ALL and no core traffic, memory equals the reference
  model's memory at ``DONE``, and after ``FLUSH`` every cache is empty.
* Under core traffic each L1 walks on its own, so a dirty line can move by a cache-to-cache
  transfer, or by an Upgrade that invalidates an O copy, from an L1 not yet walked into one already
  walked, and neither walk cleans it. At ``DONE`` memory is at least as new as the last store
  before ``START`` only for lines whose dirty data stayed in one L1 (see "Interface", "Maintenance
  engine").
* ``INVALIDATE`` loses the dirty data it discards, and loads after it may return older data from
  memory. Shared copies in other L1s keep the discarded data until they leave or the line is
  written, so loads may return either value meanwhile.
* An error found by a maintenance read is corrected or poisoned as on a copy-out and logged with
  origin ``COPY``.
* A reset in mid-operation stops the walk. ``BUSY`` and ``DONE`` clear, no interrupt is raised and
  every line is I after the reset.

In the L2 the walk and core traffic meet through the kill rules. A pass that takes a line (an MSHR,
or invalid at T+4) holds it from T+2 as a victim choice does, so a core transaction on the line is
killed by rule 2 or 3 and its retry sees the line as the walk left it. A pass that reaches a way
held by an MSHR retries until the MSHR is free, then acts on the line the way holds, so a line that
a miss installs in a way the walk waits on is removed by ``FLUSH`` and ``INVALIDATE``. Core traffic
on other positions is ordered freely against the walk.

Ordering
--------

The L1 is the point of visibility. A store performs when it is written into a line held E or M, and
it is then visible to every thread of every core at once, so stores are multi-copy atomic. A load
performs when it takes its value from the array, an MSHR line buffer or its own thread's store
buffer. Every rule below is per thread:

* Requests to the same line respond and perform in request order.
* A store is acknowledged when it is written into the store buffer, unless the thread has an older
  request to the same line outstanding, in which case it waits for that response.
* A fence responds once every older request of the thread has responded and every older store has
  performed, and younger requests wait behind it. Every fence is ``fence rw,rw``.
* An aq operation holds younger requests of its thread until it has completed. The thread's ready
  stays low from the acceptance of a fence, or of an operation with aq or rl, until its response.
* An rl operation waits, as ``fence rw,w`` does, until every older request has responded and every
  older store has performed.
* An aq or rl operation also waits until every older aq or rl operation of its thread has performed
  (RCsc, design review SR-5). The held ready gives this, and a thread with a release store still in
  its store buffer is not ready either.
* An AMO, LR, SC or CBO waits until every older store-buffer entry of the thread has performed, not
  only those on its line, and the L1 hurries the thread's drains meanwhile (DR-02).
* A request to the line of an older atomic of its thread waits until the atomic has responded,
  because A1 or A2 can still send the atomic back to its queue.
* Forwarding takes bytes only from the thread's own older entries. A load that matches them on a
  missing or pending line replays until they have merged into the MSHR (DR-06).

The testbench builds the witness order as the reference document does (section 3.4): the bus commit
order, extended by each L1's perform order from the perform-event record, and checks every load
against the latest store to its bytes in that order.

Errors
------

======================================= ===============================================================
error                                   effect
======================================= ===============================================================
malformed request                       one ``RSP_ERROR``, no side effect, not logged
SLVERR or DECERR on a fill read         every load, AMO, LR, SC and CBO target of every MSHR that takes
                                        the transaction's beats, snarfers included, answers
                                        ``RSP_ERROR``. The line goes to I. Store targets are dropped,
                                        their entries freed, ``ERR_STORE_DROP`` is logged with the
                                        address, and the thread's sticky store-error flag is set
sticky store error                      the thread's next fence or rl operation answers ``RSP_ERROR``
                                        and clears the flag. An rl operation still performs its own
                                        access and returns its data as with ``RSP_OKAY``
SLVERR or DECERR on a write             logged. A WriteBack has no response at the core. A cbo.clean
                                        or cbo.flush whose line data was written answers
                                        ``RSP_ERROR`` through the completion's ``err``
correctable error, L1 pipeline read     corrected in line, logged, and for a load the corrected row is
                                        written back through the S3 write path
correctable error, L1 side read         corrected in the copy on the bus (copy-out or supply) and logged.
                                        The row is not written back, and a later load corrects it again
correctable error, L2 read              corrected in the data sent and logged, and written back to the
                                        array when the line stays in the L2
uncorrectable error                     ``RSP_POISON`` for the load, logged. Poison travels with the
                                        word through the arrays, the bus, the line buffers and AXI
                                        WUSER and RUSER, so a later read answers ``RSP_POISON``
                                        wherever the data came from. A store that writes a whole
                                        poisoned word clears its poison
======================================= ===============================================================

Errors are logged in the register block with their source, kind, origin, address and syndrome or
AXI response (see "Register block"). In the L2 build the L2 handles fill and write errors as
"Shared L2" says, with the same effect at the core.

Reset
-----

``rst_ni`` is an active-low asynchronous reset released through a two-stage synchronizer, and the
whole block is one reset domain. A reset puts every line in I, every queue and entry empty, every
ID free, every reservation, claim and window clear and every register at its reset value, and in
the L2 build it starts the tag sweep. No port accepts a transfer while the block is in reset: each
port output is gated by the level of ``rst_ni``, and each unit gates its readies by its own reset
input, so a port is quiet in every cycle that ``rst_ni`` is low, even before a flop behind it has
been cleared. The AXI slave must be reset with the block, as AXI4 requires.

Cycle 0 starts at the second rising edge that samples ``rst_ni`` high. In cycle 0 every thread
ready, ``apb_pready_o`` and the AXI readies are low and the response channel takes no beat. From
cycle 1 the thread readies are high in the bus-only build, and the first request is handled like
any other. In the L2 build the AXI port works from cycle 1, and the thread readies and
``apb_pready_o`` rise in cycle 256, when the sweep ends ("Interface", "Clock, reset and
interrupt").

Response-time bound
-------------------

Every request gets exactly one response within ``B`` cycles of its acceptance, and the testbench
checks this in every test of both builds, with ``N`` the number of L1s, ``W`` the window
(``LRSC_WINDOW``) and ``L`` the longest time the AXI slave takes from an address handshake to its
last data or response beat:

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

The walk of one request that needs the bus counts:

* 20 cycles from the S0 pick to the MSHR allocation and bus request (5 sources round robin, replays
  on a busy set for one round of 8, and the allocation);
* ``A = 11 (G + 1)`` for presentation behind the other 11 entries of the own L1, each granted at
  most once ("L1 bus requests") within ``G`` and the next presented one cycle later;
* ``G`` for the grant after the request or a kill, the larger of the fabric's held and retry bounds
  with ``M`` memory-side grants and ``F`` cycles without a free ID;
* 5 cycles from the window to the commit;
* ``D = L + 36`` for data and install: slot and address (2), ``L``, a beat-0 wait of at most 17,
  two beats, the fill row writes (8 + 3 in each bank) and the state write;
* ``2 (N - 1)`` rounds of kills before the commit, by the line order: the holder at the first kill
  and the requests of L1s with an older record, each other L1 at most once and each able to hand
  the line on by one WriteBack, with one cycle per round for the registered WriteBack completion;
* ``K`` for kills for want of a slot or an L2 MSHR (below);
* ``W`` for at most one open LR/SC window;
* 14 cycles for a line-buffer response (starvation counter 8 plus 6), and 42 for at most three
  targets served ahead of a merged target (an atomic 5 cycles, a store 1);
* a factor 2 when the request first waits for a fence, an older same-line request or a victim entry
  on its line, each bounded by the same walk;
* ``S = 4`` walks plus ``E`` for one wait on a full MSHR file, and ``I + J = 56`` walks for an MSHR
  on the line that is full or serving, which replaces the factor 2.

MSHR wait. A request joins the MSHR waiter order at most once, with at most 24 waiters ahead of it,
and they and the request take one MSHR each. Each MSHR frees within the walk of the request that
allocated it and goes to the oldest waiter, so the 25 allocations take at most ``S`` = 4 turnovers
(25 / 8 rounded up). A waiter ahead that does not come back while an MSHR is free costs 64 cycles
before it is passed over, once and once more after each of its ``I + J`` install waits, which gives
``E``. The bound monitor holds each request to ``I + J`` installs and one MSHR wait in every
top-level test. The MSHR wait is proved (tasks ``waiters`` and ``waiters_full``), and ``I`` and
``J`` by induction with 6 requests for a request that keeps its claim (``free`` and ``returns``),
in both cases without the walk. A request whose claim lapses or is given up is not covered (see
"Known issues").

Memory-side kills. The reservation of an L1 passes from one killed request of the L1 to the next in
the order of their kills, and a recorded request keeps its place until it commits. Each other entry
of the L1 that can ask for the slot or MSHR (7 MSHRs and 4 victim entries, since WriteBacks and
cleans share the write slots and every command needing an L2 MSHR shares the bank's reservation)
passes a request at most once, either taking the reservation, which costs one reservation wait
``R`` and the ``2 (N - 1)`` kill rounds of its request, or taking a free slot, which costs only
those rounds. Then the request waits for its own reservation. A reservation left by a request that
ended without a commit ends within two kill rounds, less than any of these terms
(``rsv_left_wait``). The reservation wait monitor fails a count above 11 (``RsvAhead``), a
reservation taken while an older killed request of the L1 is recorded, a wait from kill to take
longer than ``R`` plus the kill rounds and the 5 cycles to the commit, and a reservation left
without a commit that ends later than two kill rounds and 5 cycles.

``R`` is the hold delay plus one, one slot or MSHR turnover, and the requester's next broadcast. A
slot turns over within ``L + 26`` of its broadcast, and an L2 MSHR within ``G + 2 L + 60``
(BackInvalidate, AXI read, victim write, fill). Held reservations are served in the order of their
holds, a tie going to the lower agent, and a held reservation has at most 7 older ones, one per
other L1. After one turnover every slot in use was taken after the hold started, and a take by a
younger or unheld request leaves more slots free than the older ones need, so the older ones hold
at most 7 slots, fewer than a bank's 8 MSHRs or the port's 32 slots. The held request therefore
finds a slot at its first broadcast after one turnover, whatever ``L`` is.

Transaction IDs. When no ID is free while an MSHR request waits, at least one ID belongs to a
WriteBack or a BackInvalidate, which frees it within ``H`` of its grant (four cycles to the commit,
then at most one line of every other agent), and the ID is granted in the next cycle. At most ``N -
1 + M`` grants go to others in one grant wait, which gives ``F``. ``M = 32`` counts one
BackInvalidate grant per L2 MSHR in one grant wait, since an MSHR's turnover is longer than a grant
wait.

======================= ======= ======= ======== ======= =========== ============
build, ``L``, ``N``     ``G``   ``F``   ``A``    ``R``   ``K``       ``B``
======================= ======= ======= ======== ======= =========== ============
bus-only, 200, 8        250     208     2,761    578     507,898     34,058,635
L2, 200, 8              1,242   1,040   13,673   3,174   2,372,266   158,677,243
bus-only, 200, 2        40      28      451      368     20,542      1,487,563
L2, 200, 2              648     476     7,139    1,986   200,470     13,798,339
======================= ======= ======= ======== ======= =========== ============

The table is for ``W = 128``. For another AXI latency, use the formula with its ``L``. Most of
``K`` is the kill rounds of the other reservations of the own L1, which ``A`` makes long, and the
factor ``1 + I + J + S`` multiplies the whole. ``response_bound`` in ``tsd_bus_fabric_bound_pkg``
computes ``B`` from ``N``, ``L``, ``W`` and the build, with each term a named function. The
measured waits are in the test plan ("Response-time bound").

A load hit whose thread queue is empty responds in 3 cycles unless S0 gives its slot to a starved
line-buffer response or side-port access, rule 5 holds its row (also on a line waiting for its
Upgrade), or rule 2 or 3 replays it.

A store that needs no older response is acknowledged through the local response register of its
core, which also carries fence and error answers. The register takes one ready response per thread
in turn, and within a thread the oldest ready queue slot. A local response loses the port for at
most 15 cycles (8 before it becomes urgent and 7 more) and takes it in the next cycle, so each
response taken costs at most 16 cycles. At most 16 responses are taken ahead of a ready one: the
one the register holds, the three older slots of its thread, and one response of every other thread
in each of the four turns of its thread. A ready local response is therefore answered within 271
cycles (``LocalRspBound``), whatever the threads keep issuing, and a store that needs no older
response is acknowledged within 272 cycles of its acceptance. The core port checker asserts the 271
cycles for every queue slot in every test.

Latency and throughput
----------------------

A load hit is accepted and enters S0 in cycle t, passes S1 and S2, and responds from S3 at t+3. An
L2 hit reaches the core in 16 cycles by the walk in "Shared L2" (20 allowed). The L1 accepts 0.9
accesses a cycle or more, because a load or drain takes one S0 slot and fills, copy-outs, supplies
and line-buffer responses take none, so replays and starvation bubbles must stay under 10 percent
of cycles. The response channel is busy 85 percent of cycles or more when 8 cores stream distinct
read misses against a 60-cycle memory: 0.425 lines a cycle need about 30 lines in flight, against
64 MSHRs, 64 IDs and 32 AXI reads, and dataless transactions and acknowledgments take no beats.

With every victim held in an L1, every L2 miss needs a BackInvalidate, so every line costs two
address broadcasts and the address bus, which broadcasts one transaction a cycle, is full. At 85
percent, 0.425 lines a cycle leave room for only 0.15 killed broadcasts a cycle. The memory side
can be granted twice in three cycles, so it is not the limit. The measured figures are in the
README ("Measured results").

Timing
------

``make synth`` synthesizes one L1 (``tsd_l1``), the bus fabric (``tsd_bus_fabric``), one L2 bank
(``tsd_l2_bank``) and the full-size design (``tsd_top``) with eight cores in both builds, at the
slow corner of ASAP7 (RVT cells, SS libraries) against ``syn/constraints.sdc``, which holds the
port budgets of "Interface" ("Port timing") with 50 ps of setup uncertainty. The reset is cut from
timing until placement, because it reaches every flop as one unbuffered net before then. From clock
tree synthesis on, the delays of every input of a laid-out block count from the clock pin of the
block's earliest register, because the registers that drive a block's inputs launch no earlier than
its first sink. At the top level the synchronized reset is an ideal net before placement and only
its recovery and removal checks are cut, so the paths from it through the port readies and valids
stay timed. Each written netlist is read back and timed again, and every ideal-clock slack comes
from that second timing, because it shows paths that the synthesis report of the internal form does
not list. The target runs outside CI.

Two figures are given for each build. The layout estimate counts wires, the clock tree and port
buffers, and is the figure synthesis closes on. The ideal-clock figure takes wires by fan-out alone
before any repair, so it is the harder measure of the margin the logic leaves. Neither is a
sign-off result, and the ideal-clock figures move by up to about 200 ps with small RTL changes,
because synthesis trades spare time for area by its layout estimate. Each named stage is also
reported from its registers or input ports (``stage_NAME.txt`` in each build's ``retime`` folder).
The results are in the README ("Measured results"), and the paths that miss are in "Known issues".

Each L1 and each L2 bank is a block that synthesis builds once in its own area, with its port
buffers, and the top is built around the blocks with a fan-out limit of 16, so every net between
blocks is timed with its buffer tree. The whole top is timed with wires estimated from the die
area, and the first L1 and L2 bank also alone, register to register, with wires from their own area
(``retime_tsd_l1``, ``retime_tsd_l2_bank``). The whole-top figures carry die-wide wires inside the
blocks, so they are pessimistic for paths within one block. The SRAM macros enter as black boxes
with their library timing.

The RTL keeps late signals out of wide logic in these places:

* S0 checks the row and kind of every queue slot while the thread head is picked, and a bypass
  load's late valid reaches only the S1 register and the queue state.
* The S0 read and the S3 write never use the same bank, so the late S0 address is applied last.
* The store buffer finds the youngest entry of each thread and word from its entries alone.
* Any pass in A2 holds the response port, and the completion broadcast is registered before it
  frees victim entries.
* S1 holds the way of a CBO in S2 before it allocates, an SC's intended state does not wait for the
  reservation lookup (rule 4), and the replacement touch is registered.
* The MSHR waiter order works out the oldest waiter for both S2 outcomes and picks one last.
* The AMO ALU takes operands extended before A1 and adds and compares by halves.
* An L2 MSHR asks for the array write port from its registers when its last AXI beat is due, so the
  read data meets only the data path and the write enable. The victim choice is split over T+2 and
  T+3, the array write is registered after encoding, the MSHR holds are found at T+1, and the sweep
  flag has one copy per way.

Protocol models
---------------

Two Murphi models in ``model/`` check the protocol. ``make model`` runs them with rumur outside CI
(``rumur model/tsd_protocol.m -o build/model/tsd_protocol.c``, then ``cc -O2 -mcx16`` with
``-lpthread``, then the program), runs ``tsd_pipeline`` the same way, and runs the protocol model a
second time on two lines (``tsd_protocol_lines``). Each model has a ``FIX_*`` constant per
design-review case, and setting one to false gives that case's counterexample. ``make model-cex``
does this for every case, with the two-line configuration for DR-09.

``tsd_protocol.m`` is the message-level model of the L1s, the lines and the bus-only memory side.
It has every transaction but BackInvalidate (at the L1 the same case as CleanInvalid from the
memory side), the T+1 kill latch and T+3 answers, commit or kill with self-kill and memory-side
kill, retry, snarf, writebacks before and after order, one victim entry and the supply entry per
cache, the LR/SC window as a flag with time-out, all four CBOs, beats after the commit, the
completion channel, and an LR or SC that joins a live read entry (``LRSC_MERGE``). A ghost bit per
copy says whether it holds the latest write. The model checks at most one writable copy and one
owner, no writable copy beside a victim, the latest write in every readable copy and served load
target, at most one ordered transaction per line, that a window holds its reservation and its SC
never fails, and no deadlock (whenever anything is outstanding, some step is enabled). A message
that a state does not expect is an error.

A run of three caches, two lines, two IDs and the merged LR and SC does not finish within five
minutes, so ``make model`` runs two configurations:

======================== ====== ===== === ================ ============== ================
run                      caches lines IDs ``LRSC_MERGE``   ``MEM_ERRORS`` MSHRs per cache
======================== ====== ===== === ================ ============== ================
``tsd_protocol``         3      1     2   on               on             1
``tsd_protocol_lines``   2      2     1   off              off            1
======================== ====== ===== === ================ ============== ================

The cut leaves out every case that needs two lines together with a second ID, a third cache, the
merged LR and SC or a fill error: two transactions on two lines in the window at once, and an
eviction or CBO of one line while an LR or SC joins the entry of the other.

``tsd_pipeline.m`` is the cycle-level model of one L1 on one line with a two-word row: S0 to S3,
the AMO stages, the snoop pipeline with its registered state write, one MSHR, one victim entry, the
supply entry and the fill port, against one agent that sends ReadShared and ReadUnique, kills, and
writes while it holds the line. It has the five hazard rules and no other stall or bypass, the
dropped-intent read of rule 4, the victim entry's extra cycle, the empty slot of a refused bypass
load, and the fill port yielding to the landing snoop write. Rule 1 is a check that no processor
state write meets a landing snoop write, and it never fires, because rules 2 and 3 replay every
such pass first. The model checks one writable copy, the latest data in every readable word, every
load when it reads and when it answers, every supply, writes landing only in a writable line, and
the window. Cover properties show each timing case. ``make model-drain`` also checks that the
pipeline and every entry can drain (rumur liveness), which takes most of its run time, so ``make
model`` leaves it off.

``make model`` found no error: ``tsd_protocol`` reached 521,794 states, ``tsd_protocol_lines``
1,544,372 and ``tsd_pipeline`` 178,747. ``make model-cex`` gives these counterexamples:

===== ========= ============================================================================
case  model     what the run reports
===== ========= ============================================================================
DR-01 protocol  A ReadUnique commits on a line whose ReadShared has its beats but has not
                installed: two ordered transactions on one line.
DR-01 pipeline  The other agent's ReadShared is not killed while this cache's fill is in
                ``MPH_SERVE``, and the fill installs M beside its copy.
DR-04 protocol  A store turns a granted ReadShared unique while the other cache snarfs: M in
                one cache and S in the other.
DR-04 pipeline  The same with the other agent keeping its copy.
DR-05 protocol  A ReadShared downgrades a windowed line to O, the window times out, and the SC
                fails although issued inside the window.
DR-05 pipeline  The window stays open on a line downgraded to S.
DR-07 both      A store (or AMO) to an M line lands after another cache's ReadUnique or
                ReadShared commits. The pipeline run reports either first, because the search
                is multithreaded.
DR-09 protocol  With two lines, a cache cleans its own M line while its only victim entry holds
                another dirty line: the supply waits for the victim, the WriteBack for the one
                ID, and the ID for the supply. The fixed model passes at the same size.
SR-4  pipeline  With the AMO write stage outside rule 5, a pass issued then reads the old row.
===== ========= ============================================================================

The model findings MF-1 to MF-3 of the design review are rules above, each with a directed test.
The models leave out:

* threads, the store buffer, forwarding and fences, which do not change line states (the
  witness-order checker covers them);
* fill errors except on one line in ``tsd_protocol``, and errors and poison in the pipeline;
* a second MSHR per cache (``NMSHR``), merging of loads, and an LR from a line neither I nor
  writable, because two MSHRs per cache do not finish. Two requests of one cache on two lines are
  reached through the cache's own CBO;
* aging (``AGING`` is off by default, so the arbiter grants in any order, the aged one included).
  Starvation is bounded by "Response-time bound", not by the models;
* liveness in the protocol model, where deadlock is a one-step property because rumur's liveness
  pass does not finish at this size, so a livelock of kill and retry is not checked;
* victim choice, the CBO way held in S2, the replacement touch and the walk pass;
* BackInvalidate and the L2 build, ECC and poison, and the maintenance engine.

