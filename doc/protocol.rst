Coherence protocol
==================

Each L1 keeps one MOESI state for every line, with transient states for a pending fill, a
pending upgrade and a copyback in flight, and keeps coherence by snooping every bus
transaction. The tables below give what every processor event and every bus event does in
every state, and what every agent does when a transaction commits. A reference model that you
write from these tables should agree with the RTL state by state. The names are
those of ``rtl/tsd_pkg.sv`` (``line_state_e``, ``bus_cmd_e``) and ``rtl/l1/tsd_l1_pkg.sv``
(``mshr_phase_e``). Both protocol models in ``model/`` use the same names, and every rule in
this chapter holds in them unless the chapter says otherwise.

Line states
-----------

Each line of an L1 has one state in the state flops. Five states are stable and five are
transient. A transient state always has an entry behind it: an MSHR for ``LS_FILL``,
``LS_UPG_S`` and ``LS_UPG_O``, and the supply entry or a victim entry for ``LS_COPY_O`` and
``LS_COPY_I``.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 66

   * - state
     - readable
     - writable
     - meaning
   * - ``LS_I``
     - no
     - no
     - Invalid. The way is free for allocation.
   * - ``LS_S``
     - yes
     - no
     - Shared and clean with respect to the owner. Other caches may hold S or one may hold O.
   * - ``LS_E``
     - yes
     - yes
     - Exclusive and clean. No other cache holds the line and memory is up to date. A store
       changes it to M without bus traffic.
   * - ``LS_O``
     - yes
     - no
     - Owned. The line is dirty and this cache supplies it and writes it back. Others may
       hold S.
   * - ``LS_M``
     - yes
     - yes
     - Modified. Dirty and the only copy.
   * - ``LS_FILL``
     - no
     - no
     - Pending fill. The MSHR phase tells the sub-state: before order (``MPH_WAIT``,
       ``MPH_BCAST``), snarf (``MPH_SNARF``), after order (``MPH_ORDERED``, ``MPH_SERVE``,
       ``MPH_INSTALL``).
   * - ``LS_UPG_S``
     - yes
     - no
     - Pending upgrade from S. The copy stays readable until the Upgrade installs M.
   * - ``LS_UPG_O``
     - yes
     - no
     - Pending upgrade from O. The line is still the owner and supplies like O.
   * - ``LS_COPY_O``
     - yes
     - no
     - Copyback in flight, final state O (or ``LS_UPG_O`` when an upgrade is pending), or E or
       S after this cache's own CleanShared. The row pair is being copied into the supply
       entry.
   * - ``LS_COPY_I``
     - yes
     - no
     - Copyback in flight, final state I (or ``LS_FILL`` when an upgrade is pending), or a dirty
       victim being copied into its victim entry. A victim's way already carries the new line's
       tag.

A load may hit a line in ``LS_COPY_O`` or ``LS_COPY_I`` that is copied out for a supply. The
line was ordered away at the commit, but the new owner cannot write until it has installed the
data, and it installs only after the copy has been read, so the array still holds the latest
value. A dirty victim is different: the miss allocation replaced its tag with the new line's,
so a load to the victim's line misses and waits for the victim entry to be freed.

The reference document ("Cache for Multi-Threaded Processors on a Split-Transaction Bus",
section 2.2) has the same structure: its wait-for-bus state is ``LS_FILL`` before order, its
wait-for-acknowledgment state is ``LS_FILL`` after order, and its wait-for-update state is the
ordered victim entry.

Entries behind the transient states
-----------------------------------

MSHR phases:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - phase
     - meaning
   * - ``MPH_WAIT``
     - Request presented to the fabric, not granted. Its command may still change (a store
       merging into a ReadShared turns it into a ReadUnique). A withdrawn or changed request
       that is granted anyway is killed by its own L1 at T+3.
   * - ``MPH_BCAST``
     - Granted and in the snoop window. The command is fixed.
   * - ``MPH_ORDERED``
     - Committed, waiting for its two beats (or, for a CBO with an owner, for its completion).
   * - ``MPH_SNARF``
     - Another cache's ReadShared to the line committed while this MSHR waited with read
       targets only. The MSHR withdrew its request and waits for that transaction's beats.
   * - ``MPH_SERVE``
     - Data in the line buffer. Targets are served in arrival order.
   * - ``MPH_INSTALL``
     - Rows written to the array, final state written through the fill port.

From the commit of its own transaction, or from the commit of the transaction it snarfs,
until its final state is written, an MSHR kills every other transaction to its line. The last
data beat does not end this.

A victim entry is unordered from its allocation until its WriteBack commits. While unordered
it is the owner of its line. Once ordered it kills every transaction to its line until the
memory side acknowledges it on the completion channel. The supply entry (entry
``WbSupplyEntry``) holds one line being supplied to another agent or written to memory for a
CBO. It is allocated at the commit and freed when its last beat is taken.

Processor events
----------------

A pass reads the state in S1 and acts in S2. "Replay" means that the pass is dropped and
issued again from its queue later, which blocks only its own thread. "Rule 3" is the window
rule of the pipeline: a pass that would change the state or data of a line with an unkilled
snoop in the window replays.

.. list-table:: Processor events (rows) in each state (columns)
   :header-rows: 1
   :stub-columns: 1
   :widths: 14 14 14 14 14 14 16

   * - event
     - ``LS_I``
     - ``LS_S``
     - ``LS_E``
     - ``LS_O``
     - ``LS_M``
     - transient
   * - load
     - allocate MSHR ReadShared, ``LS_FILL``
     - hit
     - hit
     - hit
     - hit
     - ``LS_UPG_*``, ``LS_COPY_*`` of a supply: hit. ``LS_FILL``: merge as target (see below)
       or replay. A victim's line in ``LS_COPY_I``: miss, wait for the victim entry
   * - store drain, AMO
     - allocate MSHR ReadUnique, ``LS_FILL``
     - allocate MSHR Upgrade, ``LS_UPG_S``
     - write, go to M (rule 3)
     - allocate MSHR Upgrade, ``LS_UPG_O``
     - write (rule 3)
     - ``LS_FILL``, ``LS_UPG_*``: merge as target. ``LS_COPY_*``: replay
   * - LR
     - allocate MSHR ReadUnique, ``LS_FILL``
     - allocate MSHR Upgrade
     - set reservation, open window (rule 3)
     - allocate MSHR Upgrade
     - set reservation, open window (rule 3)
     - merge as target, or replay in ``LS_COPY_*``
   * - SC
     - fail
     - reservation held: Upgrade. Else fail
     - reservation held: write, go to M. Else fail
     - as ``LS_S``
     - reservation held: write. Else fail
     - replay
   * - cbo.clean
     - MSHR CleanShared
     - MSHR CleanShared
     - MSHR CleanShared
     - MSHR CleanShared
     - MSHR CleanShared
     - replay
   * - cbo.flush
     - MSHR CleanInvalid
     - MSHR CleanInvalid
     - MSHR CleanInvalid
     - MSHR CleanInvalid
     - MSHR CleanInvalid
     - replay
   * - cbo.inval
     - MSHR MakeInvalid
     - MSHR MakeInvalid
     - MSHR MakeInvalid
     - MSHR MakeInvalid
     - MSHR MakeInvalid
     - replay
   * - cbo.zero
     - MSHR MakeUnique, ``LS_FILL``
     - MSHR MakeUnique, ``LS_UPG_S``
     - zero the line, go to M (rule 3)
     - MSHR MakeUnique, ``LS_UPG_O``
     - zero the line (rule 3)
     - replay
   * - eviction
     - none
     - drop
     - drop
     - victim entry, ``LS_COPY_I``, then I
     - victim entry, ``LS_COPY_I``, then I
     - never chosen

Further rules for processor events:

* An eviction never picks a way in a transient state, a way with an MSHR, or a way held by an
  LR/SC window. A dirty victim needs a free victim entry, or the miss that wanted the way
  replays.
* A miss to a line that has a victim entry in this cache's writeback buffer replays until that
  entry is freed. A load to a dirty victim that is still being copied out is such a miss. It
  waits at most the copy-out's starvation bound plus the time the WriteBack takes to complete.
  The supply entry does not hold a miss off, so a miss can be broadcast while the supply entry
  still sends the line. The agent whose transaction took the line kills every request to it
  until its install or its completion (kill rule 1), so such a miss is killed until the line
  has arrived.
* A CBO needs a free MSHR of its own and no other MSHR on the line. It replays while the line
  is transient or its thread has older store-buffer entries on the line.
* Merging. A load merges into an MSHR in ``LS_FILL`` of command ReadShared or ReadUnique
  until ``MPH_SERVE``. A store, AMO or LR merges into an MSHR of command ReadShared,
  ReadUnique or Upgrade. A store that merges into a ReadShared in ``MPH_WAIT`` changes the
  request to ReadUnique. One that merges later (``MPH_BCAST`` onwards, or ``MPH_SNARF``) keeps
  the ReadShared. If the fill then installs E, the store performs at the install. If it
  installs S, the MSHR issues an Upgrade and the line goes to ``LS_UPG_S`` (design review
  DR-04).
* While an LR/SC window is open on a line, every store, AMO and CBO of another local thread
  to that line replays. Only the window's own SC writes.
* An SC whose Upgrade is killed by its own requester because the line was lost fails, and
  answers 1.

Snoop answers
-------------

Every agent answers every broadcast three cycles after it (T+3) with three bits. The
requester answers its own broadcast too, with kill only. The table gives the answer of an L1
to another agent's command.

.. list-table:: Answer of an L1 at T+3
   :header-rows: 1
   :stub-columns: 1
   :widths: 16 12 12 12 12 12 12 12

   * - state
     - ReadShared
     - ReadUnique
     - Upgrade
     - MakeUnique
     - CleanShared
     - CleanInvalid
     - MakeInvalid
   * - ``LS_I``, ``LS_FILL`` before order
     - none
     - none
     - none
     - none
     - none
     - none
     - none
   * - ``LS_S``, ``LS_UPG_S``
     - shared
     - none
     - none
     - none
     - shared
     - none
     - none
   * - ``LS_E``
     - shared
     - none
     - not reachable
     - none
     - shared
     - none
     - none
   * - ``LS_O``, ``LS_UPG_O``
     - shared, owner
     - owner
     - none
     - none
     - shared, owner
     - owner
     - none
   * - ``LS_M``
     - shared, owner
     - owner
     - not reachable
     - none
     - shared, owner
     - owner
     - none
   * - unordered victim entry
     - shared, owner
     - owner
     - none
     - none
     - owner
     - owner
     - none

Kill overrides the table. An L1 asserts kill when any of these hold:

1. An MSHR on the line is between its commit (or the commit it snarfs) and its install
   (``MPH_ORDERED``, ``MPH_SNARF``, ``MPH_SERVE``, ``MPH_INSTALL``, or waiting for its
   completion).
2. The line is in ``LS_COPY_O`` or ``LS_COPY_I``.
3. A victim entry on the line is ordered and not yet acknowledged.
4. An LR/SC window is open on the line and the command would change the line's state. Every
   command does, ReadShared included (design review DR-05).
5. It would have to supply from an O or M line and its supply entry is busy (design review
   DR-09). The entry counts as busy from this L1's owner answer to an earlier transaction
   until that transaction is killed or its last beat is taken. This includes a CBO of its own
   on its own dirty line.
6. It is the requester and no longer wants the grant: an Upgrade whose line is no longer
   ``LS_UPG_S`` or ``LS_UPG_O``, or a request that was changed or withdrawn before the grant.

Conditions 1 to 4 are latched from the state read at T+1 and held to T+3, so a line whose
MSHR installs during the window still kills. Condition 5 is taken as late as possible (T+2),
because an earlier transaction to another line may reserve or release the supply entry during
the window. Because the entry is reserved at the owner answer rather than at the commit, a
transaction committing in the same cycle as this answer is already counted. Rule 3 of the pipeline may
ignore a snoop only when one of conditions 1 to 4 kills it. A snoop killed only by condition 5
still counts, because the entry can free before the answer and the snoop then commits (found
by the protocol model, see the specification's model section).

The memory side kills a transaction it cannot accept (no free read or write slot for it).
The L2 build also kills while it sweeps its tags, while a line is being filled, evicted,
written or cleaned, and when an MSHR or hit-queue entry is missing, as the shared L2's kill
rules in the specification list.

Commit actions
--------------

At T+4 the fabric broadcasts commit or kill. A killed transaction frees its ID, gets no data
and is retried by its requester, which is then aged. At a commit every L1 other than the
requester applies the state change below before any processor pass or fill of the same cycle.

.. list-table:: State of another L1 after the commit
   :header-rows: 1
   :stub-columns: 1
   :widths: 16 12 12 12 12 12 12 12

   * - state
     - ReadShared
     - ReadUnique
     - Upgrade
     - MakeUnique
     - CleanShared
     - CleanInvalid
     - MakeInvalid
   * - ``LS_S``
     - S
     - I
     - I
     - I
     - S
     - I
     - I
   * - ``LS_UPG_S``
     - ``LS_UPG_S``
     - ``LS_FILL``
     - ``LS_FILL``
     - ``LS_FILL``
     - ``LS_UPG_S``
     - ``LS_FILL``
     - ``LS_FILL``
   * - ``LS_E``
     - S
     - I
     - not reachable
     - I
     - E
     - I
     - I
   * - ``LS_O``
     - ``LS_COPY_O`` then O
     - ``LS_COPY_I`` then I
     - I
     - I
     - ``LS_COPY_O`` then O
     - ``LS_COPY_I`` then I
     - I
   * - ``LS_UPG_O``
     - ``LS_COPY_O`` then ``LS_UPG_O``
     - ``LS_COPY_I`` then ``LS_FILL``
     - ``LS_FILL``
     - ``LS_FILL``
     - ``LS_COPY_O`` then ``LS_UPG_O``
     - ``LS_COPY_I`` then ``LS_FILL``
     - ``LS_FILL``
   * - ``LS_M``
     - ``LS_COPY_O`` then O
     - ``LS_COPY_I`` then I
     - not reachable
     - I
     - ``LS_COPY_O`` then O
     - ``LS_COPY_I`` then I
     - I
   * - unordered victim
     - supplies, stays
     - supplies, cancelled
     - cancelled
     - cancelled
     - supplies, cancelled
     - supplies, cancelled
     - cancelled
   * - ``MPH_WAIT`` MSHR with only load targets, ReadShared
     - snarf
     - no snarf
     - no snarf
     - no snarf
     - no snarf
     - no snarf
     - no snarf

A cancelled victim entry gives up its WriteBack. When it supplies, it is freed after its last
beat, otherwise at the commit. An invalidation clears the line's reservations. MakeUnique and
MakeInvalid discard dirty data without a copy-out: after a MakeInvalid the line's value is the
one in memory, as Zicbom allows for ``cbo.inval``.

The requester's own side of the commit:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - command
     - requester at commit, and the end of the transaction
   * - ReadShared
     - MSHR to ``MPH_ORDERED``. Final state S if any agent answered shared (a snarfer answers
       shared), else E. Two beats follow from the owner or memory.
   * - ReadUnique
     - MSHR to ``MPH_ORDERED``. Final state M if an owner supplied or a store target is
       waiting, else E.
   * - Upgrade
     - No data. MSHR to ``MPH_SERVE`` at the commit, final state always M, also for an LR
       (the commit dropped any owner without a copy-out, so the line is dirty).
   * - MakeUnique
     - No data. MSHR to ``MPH_SERVE``, the line is zeroed and installed M.
   * - WriteBack
     - Victim entry ordered. Its two beats go to the memory side, and the entry is freed by the
       acknowledgment on the completion channel.
   * - CleanShared
     - An O or M line of the requester itself goes to ``LS_COPY_O`` and is supplied from its own
       supply entry. Its final state is clean: S if any other agent answered shared, else E
       (M always ends E). With an owner anywhere, the data goes to the memory side and the MSHR
       waits for the completion. Without an owner the CBO completes at the commit.
   * - CleanInvalid
     - As CleanShared, but every copy ends in I, the requester's included, and every
       reservation on the line in the requester's L1 is cleared.
   * - MakeInvalid
     - Every copy ends in I, the requester's included, and every reservation on the line in
       the requester's L1 is cleared. No data. Completes at the commit.

A transaction that moves no data (Upgrade, MakeUnique, MakeInvalid, BackInvalidate without a
dirty copy, and a CBO without an owner) frees its ID at the commit. One that moves data frees
its ID when its last beat is taken.

Install
-------

When the data is in, the MSHR serves its targets in arrival order from the line buffer: loads
answer from it, stores and AMOs merge into it. It then writes both rows through the side port
in idle cycles of each bank and writes the final state through the fill port. The fill's state
write yields to a processor state write to the same line in the same cycle, and both yield to
a snoop's state change. An errored fill (SLVERR or DECERR) installs nothing. The line goes to
I, every load, AMO, LR and SC target answers ``RSP_ERROR``, and every store target is dropped
with its thread's sticky store error set (see the specification's "Errors" section).

BackInvalidate
--------------

The L2 issues BackInvalidate to remove a line that an L1 may hold. It wins arbitration over
every L1 request, aged ones included. Every L1 answers and acts as for CleanInvalid: a dirty
copy is supplied to the L2, and every copy ends in I. The protocol model leaves it out,
because at the L1 it is the same case as CleanInvalid from the memory side.
