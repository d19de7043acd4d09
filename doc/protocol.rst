Coherence protocol
==================

Each L1 keeps one MOESI state for every line, with transient states for a pending fill, a pending
upgrade and a copyback in flight, and keeps coherence by snooping every bus transaction. The tables
below give what every processor event and every bus event does in every state, and what every agent
does when a transaction commits. A reference model written from these tables should agree with the
RTL state by state. The names are those of ``rtl/tsd_pkg.sv`` (``line_state_e``, ``bus_cmd_e``) and
``rtl/l1/tsd_l1_pkg.sv`` (``mshr_phase_e``). Both protocol models in ``model/`` use the same names,
and every rule here holds in them unless the specification's "Protocol models" section says
otherwise.

Line states
-----------

Five states are stable and five transient. A transient state always has an entry behind it: an MSHR
for ``LS_FILL``, ``LS_UPG_S`` and ``LS_UPG_O``, and the supply entry or a victim entry for
``LS_COPY_O`` and ``LS_COPY_I``.

============= ======== ======== ===========================================================================
state         readable writable meaning
============= ======== ======== ===========================================================================
``LS_I``      no       no       Invalid. The way is free for allocation.
``LS_S``      yes      no       Shared and clean with respect to the owner. Others may hold S or one O.
``LS_E``      yes      yes      Exclusive and clean. No other cache holds the line and memory is up to
                                date. A store changes it to M without bus traffic.
``LS_O``      yes      no       Owned. Dirty, and this cache supplies it and writes it back. Others may
                                hold S.
``LS_M``      yes      yes      Modified. Dirty and the only copy.
``LS_FILL``   no       no       Pending fill. The MSHR phase gives the sub-state: before order
                                (``MPH_WAIT``, ``MPH_BCAST``), snarf (``MPH_SNARF``), after order
                                (``MPH_ORDERED``, ``MPH_SERVE``, ``MPH_INSTALL``).
``LS_UPG_S``  yes      no       Pending upgrade from S. Readable until the Upgrade installs M.
``LS_UPG_O``  yes      no       Pending upgrade from O. Still the owner, and supplies like O.
``LS_COPY_O`` yes      no       Copyback in flight, final state O (or ``LS_UPG_O`` when an upgrade is
                                pending), or E or S after this cache's own CleanShared. The row pair is
                                being copied into the supply entry.
``LS_COPY_I`` yes      no       Copyback in flight, final state I (or ``LS_FILL`` when an upgrade is
                                pending), or a dirty victim being copied into its victim entry, whose
                                way already carries the new line's tag.
============= ======== ======== ===========================================================================

A load may hit a line in ``LS_COPY_O`` or ``LS_COPY_I`` that is copied out for a supply. The line
was ordered away at the commit, but the new owner installs only after the copy has been read, so
the array still holds the latest value. A load to a dirty victim's line misses, because the miss
allocation replaced the victim's tag, and waits for the victim entry to be freed.

In the reference document ("Cache for Multi-Threaded Processors on a Split-Transaction Bus",
section 2.2), the wait-for-bus state is ``LS_FILL`` before order, the wait-for-acknowledgment state
is ``LS_FILL`` after order, and the wait-for-update state is the ordered victim entry.

Entries behind the transient states
-----------------------------------

=============== ===================================================================================
MSHR phase      meaning
=============== ===================================================================================
``MPH_WAIT``    Presented to the fabric, not granted. The command may still change (a store merging
                into a ReadShared makes it a ReadUnique). A withdrawn or changed request that is
                granted anyway is killed by its own L1 at T+3.
``MPH_BCAST``   Granted and in the snoop window. The command is fixed.
``MPH_ORDERED`` Committed, waiting for its two beats (or, for a CBO with an owner, its completion).
``MPH_SNARF``   Another cache's ReadShared to the line committed while this MSHR waited with load
                targets only. The request is withdrawn and the MSHR waits for that transaction's
                beats.
``MPH_SERVE``   Data in the line buffer. Targets are served in arrival order.
``MPH_INSTALL`` Rows written to the array, final state written through the fill port.
=============== ===================================================================================

From the commit of its own transaction, or of the transaction it snarfs, until its final state is
written, an MSHR kills every other transaction to its line. The last data beat does not end this.

A victim entry is unordered from its allocation until its WriteBack commits, and while unordered it
is the owner of its line. Once ordered it kills every transaction to its line until the memory side
acknowledges it on the completion channel. The supply entry (``WbSupplyEntry``) holds one line
being supplied to another agent or written to memory for a CBO. It is allocated at the commit and
freed when its last beat is taken.

Processor events
----------------

A pass reads the state in S1 and acts in S2. A replay drops the pass and issues it again from its
queue, which blocks only its own thread. Rule 3 is the window rule of the pipeline: a pass that
would change the state or data of a line with an unkilled snoop in the window replays.

========== ================ ================ ============== ================ ============== ==================
event      ``LS_I``         ``LS_S``         ``LS_E``       ``LS_O``         ``LS_M``       transient
========== ================ ================ ============== ================ ============== ==================
load       MSHR ReadShared, hit              hit            hit              hit            ``LS_UPG_*``, or
           ``LS_FILL``                                                                      ``LS_COPY_*`` of a
                                                                                            supply: hit.
                                                                                            ``LS_FILL``: merge
                                                                                            or replay. A
                                                                                            victim's line:
                                                                                            miss, wait for the
                                                                                            entry
store, AMO MSHR ReadUnique, MSHR Upgrade,    write, to M    MSHR Upgrade,    write (rule 3) ``LS_FILL``,
           ``LS_FILL``      ``LS_UPG_S``     (rule 3)       ``LS_UPG_O``                    ``LS_UPG_*``:
                                                                                            merge.
                                                                                            ``LS_COPY_*``:
                                                                                            replay
LR         MSHR ReadUnique, MSHR Upgrade     reservation,   MSHR Upgrade     reservation,   merge, or replay
           ``LS_FILL``                       window (rule                    window (rule   in ``LS_COPY_*``
                                             3)                              3)
SC         fail             reservation      reservation    as ``LS_S``      reservation    replay
                            held: Upgrade,   held: write,                    held: write,
                            else fail        to M, else                      else fail
                                             fail
cbo.clean  MSHR CleanShared MSHR CleanShared MSHR           MSHR CleanShared MSHR           replay
                                             CleanShared                     CleanShared
cbo.flush  MSHR             MSHR             MSHR           MSHR             MSHR           replay
           CleanInvalid     CleanInvalid     CleanInvalid   CleanInvalid     CleanInvalid
cbo.inval  MSHR MakeInvalid MSHR MakeInvalid MSHR           MSHR MakeInvalid MSHR           replay
                                             MakeInvalid                     MakeInvalid
cbo.zero   MSHR MakeUnique, MSHR MakeUnique, zero, to M     MSHR MakeUnique, zero (rule 3)  replay
           ``LS_FILL``      ``LS_UPG_S``     (rule 3)       ``LS_UPG_O``
eviction   none             drop             drop           victim entry,    victim entry,  never chosen
                                                            ``LS_COPY_I``,   ``LS_COPY_I``,
                                                            then I           then I
========== ================ ================ ============== ================ ============== ==================

Further rules for processor events:

* An eviction never picks a way in a transient state, with an MSHR, or held by an LR/SC window. A
  dirty victim needs a free victim entry, or the miss that wanted the way replays.
* A miss to a line with a victim entry in this cache's writeback buffer replays until the entry is
  freed. The supply entry does not hold a miss off, so a miss can be broadcast while the supply
  entry still sends the line, and the agent that took the line kills it until its install or its
  completion (kill condition 1).
* A CBO needs a free MSHR of its own and no other MSHR on the line. It replays while the line is
  transient or its thread has older store-buffer entries on the line.
* A load merges into an MSHR in ``LS_FILL`` of command ReadShared or ReadUnique until
  ``MPH_SERVE``. A store, AMO or LR merges into a ReadShared, ReadUnique or Upgrade. A store that
  merges into a ReadShared in ``MPH_WAIT`` changes it to ReadUnique. One that merges later
  (``MPH_BCAST`` on, or ``MPH_SNARF``) keeps the ReadShared. If the fill then installs E, the store
  performs at the install. If it installs S, the MSHR issues an Upgrade and the line goes to
  ``LS_UPG_S`` (design review DR-04).
* While an LR/SC window is open on a line, every store, AMO and CBO of another local thread to that
  line replays. Only the window's own SC writes.
* An SC whose Upgrade is killed by its own requester because the line was lost fails and answers 1.

Snoop answers
-------------

Every agent answers every broadcast at T+3 with three bits. The requester answers its own broadcast
too, with kill only. The answer of an L1 to another agent's command:

=================================== ========== ========== =========== ========== =========== ============ ===========
state                               ReadShared ReadUnique Upgrade     MakeUnique CleanShared CleanInvalid MakeInvalid
=================================== ========== ========== =========== ========== =========== ============ ===========
``LS_I``, ``LS_FILL`` before order  none       none       none        none       none        none         none
``LS_S``, ``LS_UPG_S``              shared     none       none        none       shared      none         none
``LS_E``                            shared     none       unreachable none       shared      none         none
``LS_O``, ``LS_UPG_O``              shared,    owner      none        none       shared,     owner        none
                                    owner                                        owner
``LS_M``                            shared,    owner      unreachable none       shared,     owner        none
                                    owner                                        owner
unordered victim entry              shared,    owner      none        none       owner       owner        none
                                    owner
=================================== ========== ========== =========== ========== =========== ============ ===========

Kill overrides the table. An L1 asserts kill when any of these holds:

1. An MSHR on the line is between its commit (or the commit it snarfs) and its install
   (``MPH_ORDERED``, ``MPH_SNARF``, ``MPH_SERVE``, ``MPH_INSTALL``, or waiting for its completion).
2. The line is in ``LS_COPY_O`` or ``LS_COPY_I``.
3. A victim entry on the line is ordered and not yet acknowledged.
4. An LR/SC window is open on the line and the command would change the line's state. Every command
   does, ReadShared included (design review DR-05).
5. It would have to supply from an O or M line and its supply entry is busy (DR-09). The entry is
   busy from this L1's owner answer to an earlier transaction until that transaction is killed or
   its last beat is taken, also for a CBO of its own on its own dirty line.
6. It is the requester and no longer wants the grant: an Upgrade whose line is no longer
   ``LS_UPG_S`` or ``LS_UPG_O``, or a request changed or withdrawn before the grant.

Conditions 1 to 4 are latched from the state read at T+1 and held to T+3, so a line whose MSHR
installs during the window still kills. Condition 5 is taken at T+2, because an earlier transaction
to another line may reserve or release the supply entry during the window, and because the entry is
reserved at the owner answer, a transaction committing in the cycle of this answer is already
counted. Rule 3 of the pipeline may ignore a snoop only when one of conditions 1 to 4 kills it. A
snoop killed only by condition 5 still counts, because the entry can free before the answer and the
snoop then commits (design review MF-1).

The memory side kills a transaction it has no free read or write slot for. The L2 build also kills
while it sweeps its tags, while a line is filled, evicted, written or cleaned, and when an MSHR or
hit-queue entry is missing (specification, "Shared L2", "Kill rules").

Commit actions
--------------

At T+4 the fabric broadcasts commit or kill. A killed transaction frees its ID, gets no data and is
retried by its requester, which is then aged. At a commit every L1 other than the requester applies
the change below before any processor pass or fill of the same cycle:

================ ============ ============ =========== =========== ============ ============ ===========
state            ReadShared   ReadUnique   Upgrade     MakeUnique  CleanShared  CleanInvalid MakeInvalid
================ ============ ============ =========== =========== ============ ============ ===========
``LS_S``         S            I            I           I           S            I            I
``LS_UPG_S``     ``LS_UPG_S`` ``LS_FILL``  ``LS_FILL`` ``LS_FILL`` ``LS_UPG_S`` ``LS_FILL``  ``LS_FILL``
``LS_E``         S            I            unreachable I           E            I            I
``LS_O``         COPY_O, O    COPY_I, I    I           I           COPY_O, O    COPY_I, I    I
``LS_UPG_O``     COPY_O,      COPY_I,      ``LS_FILL`` ``LS_FILL`` COPY_O,      COPY_I,      ``LS_FILL``
                 ``LS_UPG_O`` ``LS_FILL``                          ``LS_UPG_O`` ``LS_FILL``
``LS_M``         COPY_O, O    COPY_I, I    unreachable I           COPY_O, O    COPY_I, I    I
unordered victim supplies,    supplies,    cancelled   cancelled   supplies,    supplies,    cancelled
                 stays        cancelled                            cancelled    cancelled
waiting reader   snarf        no snarf     no snarf    no snarf    no snarf     no snarf     no snarf
================ ============ ============ =========== =========== ============ ============ ===========

COPY_O, O means ``LS_COPY_O`` and then O once the copy has been read, and likewise for the other
COPY entries. A waiting reader is an MSHR in ``MPH_WAIT`` with a ReadShared and only load targets.
A cancelled victim entry gives up its WriteBack, and is freed after its last beat when it supplies,
otherwise at the commit. An invalidation clears the line's reservations. MakeUnique and MakeInvalid
discard dirty data without a copy-out, so after a MakeInvalid the line's value is the one in
memory, as Zicbom allows for ``cbo.inval``.

The requester's own side of the commit:

================ ================================================================================
command          requester at the commit, and the end of the transaction
================ ================================================================================
ReadShared       MSHR to ``MPH_ORDERED``. Final state S if any agent answered shared (a snarfer
                 answers shared), else E. Two beats follow from the owner or memory.
ReadUnique       MSHR to ``MPH_ORDERED``. Final state M if an owner supplied or a store target is
                 waiting, else E.
Upgrade          No data. MSHR to ``MPH_SERVE``, final state always M, also for an LR, because the
                 commit dropped any owner without a copy-out (design review MF-2).
MakeUnique       No data. MSHR to ``MPH_SERVE``, the line is zeroed and installed M.
WriteBack        Victim entry ordered. Its two beats go to the memory side, and the acknowledgment
                 on the completion channel frees the entry.
CleanShared      An O or M line of the requester goes to ``LS_COPY_O`` and is supplied from its own
                 supply entry, ending clean: S if another agent answered shared, else E (M always
                 ends E). With an owner anywhere, the data goes to the memory side and the MSHR
                 waits for the completion. Without one the CBO completes at the commit.
CleanInvalid     As CleanShared, but every copy ends in I, the requester's included, and every
                 reservation on the line in the requester's L1 is cleared.
MakeInvalid      Every copy ends in I, the requester's included, and every reservation on the line
                 in the requester's L1 is cleared. No data. Completes at the commit.
================ ================================================================================

A transaction that moves no data (Upgrade, MakeUnique, MakeInvalid, a BackInvalidate without a
dirty copy, a CBO without an owner) frees its ID at the commit, and one that moves data when its
last beat is taken.

Install
-------

When the data is in, the MSHR serves its targets in arrival order from the line buffer: loads
answer from it, and stores and AMOs merge into it. It then writes both rows through the side port
in idle cycles of each bank and the final state through the fill port. The fill's state write
yields to a processor state write to the same line in the same cycle, and both yield to a snoop's
change. An errored fill (SLVERR or DECERR) installs nothing: the line goes to I, every load, AMO,
LR and SC target answers ``RSP_ERROR``, and every store target is dropped with its thread's sticky
store error set (specification, "Errors").

BackInvalidate
--------------

The L2 issues BackInvalidate to remove a line that an L1 may hold. It wins arbitration over every
L1 request, aged ones included. Every L1 answers and acts as for CleanInvalid: a dirty copy is
supplied to the L2, and every copy ends in I. The protocol model leaves it out, because at the L1
it is the same case as CleanInvalid from the memory side.

