Interface
=========

This chapter specifies what you see at the ports of ``tsd_top``, at the registers, on the
internal bus between the L1s, the fabric and the memory side, and in the per-L1 perform-event
record that the testbench observes. Types and constants are those of ``rtl/tsd_pkg.sv``. The
behaviour behind the ports is in :doc:`specification` and :doc:`protocol`. Wherever two
requests can meet on one address or resource, the outcome is given in the last section.

Top-level parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - parameter
     - default
     - meaning
   * - ``NumCores``
     - 8
     - number of cores and L1s, 2 to 8
   * - ``Build``
     - ``BUILD_BUS_ONLY``
     - ``BUILD_BUS_ONLY`` or ``BUILD_L2`` (the L2 build is later work and is rejected at
       elaboration until it exists)

Clock, reset and interrupt
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - the only clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset of the whole block, released synchronously inside
   * - ``irq_o``
     - out
     - 1
     - high while any bit of ``ERR_STATUS`` with its ``ERR_IRQ_EN`` bit set is one, registered

While ``rst_ni`` is low, and until the reset has left the synchronizer, every thread ready is
low, ``l1_core_rsp_valid_o`` is low, every AXI valid and ready output is low, and
``apb_pready_o`` is low. They stay low in the first cycle after the reset has left the
synchronizer and rise from the second. The AXI slave must be reset together with the block.

Core request channel
--------------------

One channel per core, index ``c`` in 0 to ``NumCores`` - 1.

.. list-table::
   :header-rows: 1
   :widths: 28 8 20 44

   * - port
     - dir
     - type
     - description
   * - ``core_l1_req_valid_i[c]``
     - in
     - 1
     - a request is offered
   * - ``core_l1_req_i[c]``
     - in
     - ``core_req_t``
     - the request
   * - ``l1_core_req_ready_o[c][t]``
     - out
     - ``ThreadsPerCore``
     - thread ``t`` can take a request in this cycle

A request transfers in a cycle where ``core_l1_req_valid_i[c]`` is high and
``l1_core_req_ready_o[c][thread]`` is high for the request's ``thread`` field. Ready does not
depend on valid in the same cycle, so you may pick a thread whose ready is high and offer its
request in that cycle. Ready of
one thread never depends on another thread's requests except through shared resources that
every thread may be refused equally (the store buffer's fair share). A thread's ready is low
while the thread's queue is full, while a fence or an aq or rl operation of the thread is
pending, and in reset.

.. list-table:: ``core_req_t``
   :header-rows: 1
   :widths: 16 12 72

   * - field
     - width
     - meaning
   * - ``thread``
     - 2
     - hardware thread
   * - ``tag``
     - 3
     - chosen by the core, unique among the thread's outstanding requests, returned in the
       response
   * - ``op``
     - ``core_op_e``
     - ``OP_LOAD``, ``OP_STORE``, ``OP_LR``, ``OP_SC``, ``OP_AMO``, ``OP_CBO_CLEAN``,
       ``OP_CBO_FLUSH``, ``OP_CBO_INVAL``, ``OP_CBO_ZERO``, ``OP_FENCE``
   * - ``amo_fn``
     - ``amo_fn_e``
     - for ``OP_AMO``: swap, add, xor, and, or, min, max, minu, maxu
   * - ``aq``, ``rl``
     - 1 each
     - acquire and release
   * - ``fence_pred``, ``fence_succ``
     - 4 each
     - for ``OP_FENCE``: bits I, O, R, W (``FenceI`` is bit 3). Every fence is handled as
       ``fence rw,rw``
   * - ``addr``
     - 40
     - physical byte address. Bits 2 to 0 are ignored (the byte enables select bytes). For a
       CBO only the line address counts
   * - ``be``
     - 8
     - byte enables within the aligned 64-bit word
   * - ``data``
     - 64
     - store, SC or AMO operand, in the byte lanes of the enabled bytes

A 4-byte AMO, LR or SC uses byte enables 0x0F or 0xF0 and its operand in those lanes. A
request is malformed if its byte enables are not a naturally aligned group of 1, 2, 4 or 8
bytes (loads and stores), or not 4 or 8 bytes (AMO, LR, SC), or if ``op`` or ``amo_fn`` is
not a listed value. CBOs and fences ignore ``be`` and ``data``. A malformed request gets one
``RSP_ERROR`` response and has no other effect.

Core response channel
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 20 44

   * - port
     - dir
     - type
     - description
   * - ``l1_core_rsp_valid_o[c]``
     - out
     - 1
     - a response, one a cycle at most, no backpressure
   * - ``l1_core_rsp_o[c]``
     - out
     - ``core_rsp_t``
     - the response

.. list-table:: ``core_rsp_t``
   :header-rows: 1
   :widths: 16 12 72

   * - field
     - width
     - meaning
   * - ``thread``, ``tag``
     - 2, 3
     - of the request
   * - ``data``
     - 64
     - load, LR and AMO: the whole aligned memory word before the AMO. SC: 0 on success, 1 on
       failure. Stores, CBOs and fences: 0
   * - ``status``
     - ``rsp_status_e``
     - ``RSP_OKAY``, ``RSP_ERROR`` (malformed request, AXI error on the fill, or the sticky
       store error on a fence or rl operation), ``RSP_POISON`` (an enabled byte's word is
       poisoned)

Every accepted request gets exactly one response. The ordering rules of the responses are in
the specification's ordering section, and the bound on their time is its response-time bound.

AXI4 master
-----------

A standard AXI4 master with one outstanding burst per line slot. Every burst is one 64-byte
line.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - value or meaning
   * - ``axi_awid_o``, ``axi_arid_o``
     - out
     - 5
     - the write or read slot, 32 of each
   * - ``axi_awaddr_o``, ``axi_araddr_o``
     - out
     - 40
     - line address, bits 5 to 0 zero
   * - ``axi_awlen_o``, ``axi_arlen_o``
     - out
     - 8
     - 1 (two beats)
   * - ``axi_awsize_o``, ``axi_arsize_o``
     - out
     - 3
     - 5 (32 bytes)
   * - ``axi_awburst_o``, ``axi_arburst_o``
     - out
     - 2
     - INCR
   * - ``axi_awlock_o``, ``axi_arlock_o``
     - out
     - 1
     - 0
   * - ``axi_awcache_o``, ``axi_arcache_o``
     - out
     - 4
     - 0011 (normal, bufferable, modifiable)
   * - ``axi_awprot_o``, ``axi_arprot_o``
     - out
     - 3
     - 000
   * - ``axi_awqos_o``, ``axi_arqos_o``
     - out
     - 4
     - 0
   * - ``axi_awvalid_o``, ``axi_awready_i``, ``axi_arvalid_o``, ``axi_arready_i``
     - out, in
     - 1
     - address handshakes
   * - ``axi_wdata_o``
     - out
     - 256
     - beat 0 holds line bytes 0 to 31
   * - ``axi_wstrb_o``
     - out
     - 32
     - all ones
   * - ``axi_wuser_o``
     - out
     - 4
     - bit ``i`` is the poison of 64-bit word ``i`` of the beat
   * - ``axi_wlast_o``, ``axi_wvalid_o``, ``axi_wready_i``
     - out, in
     - 1
     - write data handshake
   * - ``axi_bid_i``, ``axi_bresp_i``, ``axi_bvalid_i``, ``axi_bready_o``
     - in, out
     - 5, 2, 1, 1
     - write response. SLVERR or DECERR is logged
   * - ``axi_rid_i``, ``axi_rdata_i``, ``axi_rresp_i``, ``axi_rlast_i``, ``axi_rvalid_i``,
       ``axi_rready_o``
     - in, out
     - 5, 256, 2, 1, 1, 1
     - read data. SLVERR or DECERR on either beat makes the whole line an error
   * - ``axi_ruser_i``
     - in
     - 4
     - bit ``i`` is the poison of 64-bit word ``i`` of the beat

The master never has two bursts to the same line outstanding at once, read or write, because
each line has at most one ordered bus transaction. Bursts to different lines complete in any
order the slave chooses. The master accepts R and B beats only after reset has ended.

APB4 register slave
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - port
     - dir
     - width
     - meaning
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - byte offset in the 4 KiB window
   * - ``apb_pwdata_i``, ``apb_pstrb_i``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - read data, zero for a write or an unmapped offset
   * - ``apb_pready_o``
     - out
     - 1
     - high (no wait states) except in reset
   * - ``apb_pslverr_o``
     - out
     - 1
     - the offset is not a listed register or not word aligned; the access has no effect

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 24 10 12 44

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5453444C
     - "TSDL"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major [31:16], minor [15:0]
   * - 0x008
     - ``HWCFG``
     - RO
     - build
     - cores [3:0], threads [7:4], L2 present [8]
   * - 0x010
     - ``LRSC_WINDOW``
     - RW
     - 0x00000080
     - window length in cycles [15:0]
   * - 0x020
     - ``ERR_STATUS``
     - W1C
     - 0
     - one bit per error kind [6:0]: AXI read SLVERR, AXI read DECERR, AXI write SLVERR,
       AXI write DECERR, ECC corrected, ECC uncorrectable, store dropped
   * - 0x024
     - ``ERR_IRQ_EN``
     - RW
     - 0
     - interrupt enable per kind [6:0]
   * - 0x028
     - ``ERR_COUNT``
     - RO, write clears
     - 0
     - errors seen, saturating at all ones
   * - 0x030
     - ``ERR_FIRST_INFO``
     - RO, [31] W1C
     - 0
     - kind [2:0], source [11:8] (core number, 8 for the memory port), valid [31]
   * - 0x034
     - ``ERR_FIRST_ADDR_LO``
     - RO
     - 0
     - address [31:0] of the first error
   * - 0x038
     - ``ERR_FIRST_ADDR_HI``
     - RO
     - 0
     - address [39:32] in [7:0]
   * - 0x100 to 0x3FF
     - reserved windows
     - none
     - none
     - ECC error log (0x100), ECC injection (0x200), maintenance (0x300); answer SLVERR until
       their registers exist

Every error event sets its kind bit in ``ERR_STATUS`` and adds one to ``ERR_COUNT``. Errors
reach the registers one cycle after they are seen. A new error wins over a write-one-to-clear
of its bit in the same cycle, and a write that clears ``ERR_COUNT`` keeps the errors of its
own cycle. The first error is captured while ``ERR_FIRST_INFO.valid`` is clear; writing one to
``valid`` clears and rearms it, and an error in that same cycle is captured. When several
sources report in one cycle, the lowest source number is captured. A write to
``LRSC_WINDOW`` takes effect for windows opened from the next cycle.

Internal bus interface
----------------------

The fabric connects ``NumCores`` L1 agents (agent numbers 0 to ``NumCores`` - 1) and the
memory side (agent ``MemAgent`` = 8). Each agent has a request, an answer, a beat source and a
completion source (memory side); every agent sees the broadcast, the commit, the beat
broadcast and the completion broadcast. A requester names its entry in ``src_tag``: MSHR
``m`` is ``SrcTagMshrBase + m``, victim entry ``v`` is ``SrcTagWbBase + v``.

.. list-table:: Structures
   :header-rows: 1
   :widths: 16 24 60

   * - type
     - fields
     - meaning
   * - ``bus_req_t``
     - valid, cmd, line, src_tag
     - an agent's pending request, held until the grant. It may change or drop before the
       grant; a grant that the agent no longer wants is killed by the agent itself at T+3
   * - ``bus_snoop_t``
     - valid, tid, src, src_tag, cmd, line
     - the broadcast in cycle T; the grant of agent ``src`` is this broadcast
   * - ``bus_sresp_t``
     - valid, tid, shared, owner, kill
     - every agent's answer in cycle T+3, the requester's included
   * - ``bus_commit_t``
     - valid, killed, tid, src, src_tag, cmd, line, shared, owner
     - the commit or kill in cycle T+4, with shared and owner ORed over every agent but the
       requester, and the requester's owner included for CleanShared and CleanInvalid
   * - ``bus_beat_t``
     - valid, tid, beat, err, poison, data
     - a response-channel beat; beat 0 carries line bytes 0 to 31, ``poison`` one bit per
       64-bit word, ``err`` the read error of the whole line
   * - ``bus_cmpl_t``
     - valid, dst, src_tag, err
     - the memory side's acknowledgment of written data, to agent ``dst``'s entry
       ``src_tag``

.. list-table:: One transaction, cycle by cycle
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - event
   * - A1
     - The fabric registers each valid request and its match against the lines at T, T+1 and
       T+2 and against the other requests.
   * - A2
     - One winner: a memory-side BackInvalidate, else the oldest aged requester, else round
       robin. A request that matches a line in the window, or the line or the agent granted in
       the previous cycle, is masked. No grant without a free ID.
   * - T
     - ``bus_snoop_t`` to every agent. The ID is taken.
   * - T+1, T+2
     - Every agent looks the line up and latches its kill conditions (see :doc:`protocol`).
   * - T+3
     - Every agent drives ``bus_sresp_t`` for the ID.
   * - T+4
     - ``bus_commit_t``: ``killed`` if any agent answered kill. A killed transaction frees its
       ID here and its requester ages. A committed transaction that moves no data frees its ID
       here; one that moves data keeps it.
   * - T+5 on
     - The data source presents beat 0 and holds it until the fabric takes it; beat 1 follows
       in the cycle after beat 0 is taken. Each taken beat appears on the beat broadcast one
       cycle later. The ID frees in the cycle the last beat is broadcast.
   * - later
     - For WriteBack and CBO data, the memory side sends ``bus_cmpl_t`` to the requester
       after the data is written (after BRESP in the bus-only build).

The data source of a committed transaction is the agent that answered owner, else the memory
side. For a WriteBack it is the requester, and for CBO data it is the owner, with the memory
side as the receiver. Every receiver takes both beats in any cycle: it reserves its space
before the commit. The ID of a killed or completed transaction can be granted again two cycles
after it frees.

Perform-event record
--------------------

Each L1 drives ``l1_perf_o``, an array of ``PerfSlots`` (4) ``perf_event_t``. The top leaves
it unconnected and the testbench's bound monitors read it. An event is emitted in the cycle
the operation performs.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - kind
     - event
   * - ``PERF_LOAD``
     - a load binds its value (array, line buffer or store-buffer forwarding). ``rdata`` is
       the returned word, ``be`` the request's bytes. A poisoned load is recorded, an errored
       one is not.
   * - ``PERF_STORE``
     - a store-buffer entry is written into a line held E or M, or merged into the line
       buffer of an MSHR at its install. ``wdata`` and ``be`` are the bytes written.
   * - ``PERF_AMO``
     - an AMO writes its result. ``rdata`` is the old word, ``wdata`` the new one.
   * - ``PERF_LR``
     - an LR binds its value, as a load.
   * - ``PERF_SC``
     - a successful SC writes. A failed SC has no event.
   * - ``PERF_ZERO``
     - a cbo.zero zeroes its line. ``addr`` is the line's first word.

``addr`` is the word address (physical address bits 39 to 3) and ``thread`` and ``tag`` are
the request's. Events of one cycle are ordered by slot index, and all of them come after any
commit broadcast in the same cycle. The witness order is the commit order merged with each
L1's event order: an event of cycle ``k`` comes after every commit of cycle ``k`` or earlier.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - two requests of one thread to one line
     - responses and performs in request order
   * - two requests of one thread to different lines
     - order free, except across a fence, an aq or rl operation, and the waits of the ordering
       section
   * - two threads of one core, same word, load and store
     - order free; the load returns the value before or after the store
   * - two threads of one core, stores to one word
     - performed in store-buffer drain order, which is free between threads
   * - an LR/SC window and another local thread's write to its line
     - the write waits until the window closes
   * - two cores, requests to one line in one cycle
     - one is granted (A2 priority), the other is masked while the first is in the window,
       then killed while the first is ordered and not installed, and retried aged. Their
       commit order is the witness order
   * - a snoop's state change and a processor pass on one line in one cycle
     - the snoop's change first, the pass replays
   * - a fill and a processor pass writing one line's state in one cycle
     - the pass first, the fill writes in a later cycle
   * - a commit and the install of an MSHR on the same line
     - cannot happen: the MSHR kills every transaction to its line until its install
   * - two transactions to one line in the window
     - cannot happen: A2 masks the second
   * - a second supply needed while the supply entry is busy
     - the second transaction is killed and retried
   * - a miss to a line in this L1's writeback buffer
     - the miss waits until the entry is freed
   * - beat sources presenting in one cycle
     - round robin among sources with beat 0; a line's beat 1 follows its beat 0 in the next
       cycle
   * - all 64 IDs busy
     - no grant until one frees
   * - the memory side without a free slot
     - it kills the transaction at T+3
   * - BackInvalidate and any L1 request
     - the BackInvalidate wins
   * - the response port: S3 response, line-buffer response, store acknowledgment
     - S3 first, then a line-buffer response that has waited 8 cycles, then core-port
       responses (acknowledgments, errors, fences), then line-buffer responses
   * - an error and a W1C of its status bit in one cycle
     - the bit stays set
