Interface
=========

``tsd_top`` connects ``NumCores`` cores to memory. You connect each core through one
request channel and one response channel, memory through an AXI4 master, and your system bus
through an APB4 register slave and one interrupt. Everything runs on one clock. The types and
constants named here are those of ``rtl/tsd_pkg.sv``, and ``sw/tsd_regs.h`` gives the register
map as C macros. The behaviour behind the ports is in :doc:`specification` and
:doc:`protocol`.

Build options
-------------

You choose the build and the number of cores with the two parameters of ``tsd_top``. The ports
are the same in every build.

.. list-table::
   :header-rows: 1
   :widths: 14 30 18 38

   * - parameter
     - legal values
     - default
     - meaning
   * - ``NumCores``
     - 2 to 8
     - 8
     - number of cores and L1s. Source and target numbers from ``NumCores`` to 7 name no L1
       of the build
   * - ``Build``
     - ``BUILD_BUS_ONLY`` (0), ``BUILD_L2`` (1)
     - ``BUILD_BUS_ONLY``
     - ``BUILD_BUS_ONLY`` ends the bus at the AXI port. ``BUILD_L2`` places the shared L2
       (``tsd_l2``) between the bus and the AXI port

Each build has its own file list. Every path in the lists is relative to the repository root,
so run your tools from there.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - build
     - design
     - bound checkers (simulation only)
   * - bus-only
     - ``rtl/macros.f``, ``rtl/tsd_bus_only.f``
     - ``rtl/checkers.f``
   * - L2
     - ``rtl/macros.f``, ``rtl/tsd_l2.f``
     - ``rtl/checkers.f``, ``rtl/checkers_l2.f``

The project's lint builds ``tsd_top`` with 2 and 8 cores, its elaboration checks with 8 and 5,
and its tests with 2, 3, 5 and 8. What has not yet run at 3 to 7 cores is listed among the
checks not yet run in "Known issues".

``rtl/macros.f`` holds the models of the SRAM and register-file macros that the RAM wrappers
instantiate. Leave the defines ``TSD_LAYOUT_MSHRS`` and ``TSD_LAYOUT_L2_MSHRS`` undefined,
because they build the reduced sizes used only for layout runs. Software finds the build in
``HWCFG`` (register map).

The two parameters change what you see at the ports in these places only, each described in
its own section:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - option
     - effect at the ports
   * - ``Build = BUILD_L2``
     - the thread readies and ``apb_pready_o`` stay low for the L2 tag sweep after reset. The
       AXI ID names an L2 MSHR instead of a memory-port slot. Error sources 9 to 12 (the L2
       banks) have logs and can be injection targets, and maintenance ``SCOPE`` L2 is accepted
       and ``SCOPE`` ALL includes the L2. ``HWCFG.L2`` reads one
   * - ``NumCores``
     - the number of request and response channels, ``HWCFG.CORES``, and which L1 error logs,
       injection targets and maintenance targets answer without ``PSLVERR``

Port timing
-----------

Every port is timed against the rising edge of ``clk_i``. The design is synthesized, and its
blocks are laid out, for a period of 2.5 ns with 30 percent of the period left to your logic
on each side. ``rst_ni``
may fall at any time, and the budget applies to its rise and to its paths to the outputs that
it gates:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ports
     - rule
   * - every input but ``clk_i``, ``rst_ni`` included
     - arrives at most 750 ps after the rising edge and holds at least 50 ps after it
   * - every output
     - is stable at most 1,750 ps after the rising edge (750 ps before the next one) and does
       not change earlier than 50 ps after it

Most outputs depend only on the state of the block. Two groups also depend on inputs of the
same cycle, so a path through the block from those inputs must fit in the 1 ns between the
two budgets. ``apb_prdata_o`` and ``apb_pslverr_o`` are decoded from the APB inputs of the
access cycle, because the slave has no wait states (``apb_pslverr_o`` also from
``apb_pwdata_i`` and ``apb_pstrb_i``, which decide whether a write is refused). Every thread
ready, every valid, ``axi_bready_o``, ``axi_rready_o`` and ``apb_pready_o`` are gated by the
level of ``rst_ni`` (see below).

Clock, reset and interrupt
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 16 50

   * - port
     - dir
     - width
     - in reset
     - description
   * - ``clk_i``
     - in
     - 1
     - running
     - the only clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - low
     - active-low asynchronous reset of the whole block, released synchronously inside
   * - ``irq_o``
     - out
     - 1
     - 0
     - high while any interrupt class is both set and enabled, registered (register map)

The reset is asserted asynchronously and released through a two-stage synchronizer. While
``rst_ni`` is low, no port accepts or offers a transfer: every thread ready,
``l1_core_rsp_valid_o``, every AXI valid and ready output and ``apb_pready_o`` are low.
These outputs are gated by the level of ``rst_ni`` itself as well as by the state behind them,
so they are low in every cycle in which ``rst_ni`` is low, also before a clock edge has
cleared the flops behind them. Note that this gate is combinational from ``rst_ni`` to the
outputs. ``irq_o`` is low as soon as ``rst_ni`` falls as well, because both stages of the
synchronizer clear without a clock edge and reset the register block at once.

Before the first reset every output may hold any value. The "in reset" column of each port
table gives the value of every output while ``rst_ni`` is low. An output given as undefined
comes from a register that is not reset, and its value has no meaning until the first
transfer that drives it.

Cycle 0 is the cycle that starts at the second rising clock edge that samples ``rst_ni``
high. From then on the outputs leave reset as follows:

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - output
     - bus-only build
     - L2 build
   * - every thread ready
     - low in cycle 0, high from cycle 1
     - low until the L2 tag sweep ends, high from cycle 256
   * - ``apb_pready_o``
     - low in cycle 0, high from cycle 1
     - low until the L2 tag sweep ends, high from cycle 256
   * - ``axi_rready_o``, ``axi_bready_o``
     - low in cycle 0, may rise from cycle 1
     - low in cycle 0, may rise from cycle 1
   * - AXI valid outputs, ``l1_core_rsp_valid_o``
     - low until a request needs them
     - low until a request needs them

After reset every line of every cache is invalid and every register holds its reset value. A
request accepted in the first cycle that its thread is ready is handled like any other. It
misses, and it is served from memory. An APB transfer offered before ``apb_pready_o`` rises
waits for it and then sees the reset values. A transfer offered while its ready is low simply
waits, as each protocol allows.

The reset may come at any time, also in mid-traffic, and it ends every operation in progress.
Requests accepted before it get no response, dirty data in the caches is lost, and memory
holds what was written to it before the reset. A maintenance operation in progress stops, and
``MAINT_STATUS``, ``ERR_STATUS`` and ``irq_o`` read zero afterwards. AXI bursts in flight are
abandoned, so you must reset your AXI slave together with the block, as AXI4 requires. Reset
your cores with the block as well, or make them drop their outstanding requests. An APB
transfer held through the reset completes when ``apb_pready_o`` rises, on the registers at
their reset values.

Core request channel
--------------------

One channel per core, index ``c`` in 0 to ``NumCores`` - 1.

.. list-table::
   :header-rows: 1
   :widths: 26 7 17 12 38

   * - port
     - dir
     - type
     - in reset
     - description
   * - ``core_l1_req_valid_i[c]``
     - in
     - 1
     - ignored
     - a request is offered
   * - ``core_l1_req_i[c]``
     - in
     - ``core_req_t`` (135 bits)
     - ignored
     - the request
   * - ``l1_core_req_ready_o[c][t]``
     - out
     - ``ThreadsPerCore`` (4)
     - 0
     - thread ``t`` can take a request in this cycle

A request transfers in a cycle where ``core_l1_req_valid_i[c]`` is high and
``l1_core_req_ready_o[c][thread]`` is high for the request's ``thread`` field. Ready does not
depend on valid in the same cycle, so you may pick a thread whose ready is high and offer its
request in that cycle. The channel has no hold rule. A request offered to a thread whose ready
is low does not transfer and has no effect, and in the next cycle you may offer it again,
offer another request of any thread, or offer nothing.

Ready of one thread never depends on another thread's requests except through shared
resources that every thread may be refused equally (the store buffer's fair share). A thread's
ready is low while the thread's queue is full, while the store buffer has no entry that the
thread may take, from the acceptance of a fence or of a well-formed aq or rl operation of the
thread until its response, while a store with aq or rl of the thread waits in the store buffer
after its acknowledgment, in reset, and in the L2 build during the L2 tag sweep. These
conditions hold for every operation, so a thread whose store-buffer share is used up takes no
load either. The ``tag`` of a
request may be used again for the same thread from the cycle after its response.

.. list-table:: ``core_req_t``
   :header-rows: 1
   :widths: 16 12 10 62

   * - field
     - bits
     - width
     - meaning
   * - ``thread``
     - 134:133
     - 2
     - hardware thread
   * - ``tag``
     - 132:130
     - 3
     - chosen by the core, unique among the thread's outstanding requests, returned in the
       response
   * - ``op``
     - 129:126
     - 4
     - ``core_op_e``: ``OP_LOAD`` (0), ``OP_STORE`` (1), ``OP_LR`` (2), ``OP_SC`` (3),
       ``OP_AMO`` (4), ``OP_CBO_CLEAN`` (5), ``OP_CBO_FLUSH`` (6), ``OP_CBO_INVAL`` (7),
       ``OP_CBO_ZERO`` (8), ``OP_FENCE`` (9)
   * - ``amo_fn``
     - 125:122
     - 4
     - ``amo_fn_e``, for ``OP_AMO``: ``AMO_SWAP`` (0), ``AMO_ADD`` (1), ``AMO_XOR`` (2),
       ``AMO_AND`` (3), ``AMO_OR`` (4), ``AMO_MIN`` (5), ``AMO_MAX`` (6), ``AMO_MINU`` (7),
       ``AMO_MAXU`` (8)
   * - ``aq``, ``rl``
     - 121, 120
     - 1 each
     - acquire and release
   * - ``fence_pred``, ``fence_succ``
     - 119:116, 115:112
     - 4 each
     - for ``OP_FENCE``: bits I, O, R, W (``FenceI`` is bit 3). Every fence is handled as
       ``fence rw,rw``
   * - ``addr``
     - 111:72
     - 40
     - physical byte address. Bits 2 to 0 are ignored (the byte enables select bytes). For a
       CBO only the line address counts
   * - ``be``
     - 71:64
     - 8
     - byte enables within the aligned 64-bit word
   * - ``data``
     - 63:0
     - 64
     - store, SC or AMO operand, in the byte lanes of the enabled bytes

Byte lanes are little-endian. The byte at offset ``i`` of the aligned word is ``be[i]`` and
``data`` bits ``8i+7`` to ``8i``, in the request and in the response. On the AXI data bus
64-bit word ``i`` of beat ``b`` (bits ``64i+63`` to ``64i``) holds line bytes ``32b + 8i`` to
``32b + 8i + 7`` in the same order. A 4-byte AMO, LR or SC uses byte enables 0x0F or 0xF0 and
its operand in those lanes. A
request is malformed if its byte enables are not a naturally aligned group of 1, 2, 4 or 8
bytes (loads and stores), or not 4 or 8 bytes (AMO, LR, SC), or if ``op`` or ``amo_fn`` is
not a listed value. CBOs and fences ignore ``be`` and ``data``. A malformed request gets one
``RSP_ERROR`` response and has no other effect.

Core response channel
---------------------

.. list-table::
   :header-rows: 1
   :widths: 26 7 17 12 38

   * - port
     - dir
     - type
     - in reset
     - description
   * - ``l1_core_rsp_valid_o[c]``
     - out
     - 1
     - 0
     - a response, one a cycle at most, no backpressure
   * - ``l1_core_rsp_o[c]``
     - out
     - ``core_rsp_t`` (71 bits)
     - 0
     - the response, all zero in every cycle in which its valid is low

.. list-table:: ``core_rsp_t``
   :header-rows: 1
   :widths: 16 12 10 62

   * - field
     - bits
     - width
     - meaning
   * - ``thread``, ``tag``
     - 70:69, 68:66
     - 2, 3
     - of the request
   * - ``data``
     - 65:2
     - 64
     - load, LR and AMO: the aligned memory word, before the AMO for an AMO. Only the enabled
       bytes are defined. SC: 0 on success, 1 on failure. Stores, CBOs and fences: 0
   * - ``status``
     - 1:0
     - 2
     - ``rsp_status_e``: ``RSP_OKAY`` (0), ``RSP_ERROR`` (1) for a malformed request, an AXI
       error on the fill or on a CBO's line write, or the sticky store error on a fence or rl
       operation, and ``RSP_POISON`` (2) when an enabled byte's word is poisoned. The value 3
       is never driven

The data of a response with ``RSP_POISON``, or with ``RSP_ERROR`` for a malformed request or an
AXI error, has no defined value. An rl operation that answers ``RSP_ERROR`` for the sticky
store error returns its data as it would with ``RSP_OKAY``.

Every accepted request gets exactly one response, which comes no earlier than the cycle after
its acceptance and within the bound of the specification's "Response-time bound" section.
That section gives the bound as a formula of the number of L1s, the longest latency of your
AXI slave and ``LRSC_WINDOW``, so you can compute it for your configuration, and gives its
value for two and eight L1s. An
unloaded load hit responds three cycles after its acceptance. The responses of one core follow
these rules, and the specification's "Ordering" section gives the order in which the requests
perform:

* Responses of different threads come in any order.
* Responses of one thread to one line come in request order. Responses of one thread to
  different lines come in any order, except across a fence or an aq or rl operation.
* A store is acknowledged when it enters the store buffer. If the thread has an older request
  to the same line outstanding, the acknowledgment waits for that response.
* A fence responds once every older request of its thread has responded and every older store
  has performed.

AXI4 master
-----------

The AXI4 master reads and writes whole 64-byte lines, one burst of two 32-byte beats per
line.

.. list-table::
   :header-rows: 1
   :widths: 24 7 9 14 46

   * - port
     - dir
     - width
     - in reset
     - value or meaning
   * - ``axi_awid_o``, ``axi_arid_o``
     - out
     - 5
     - undefined
     - the write or read slot, 32 of each. In the L2 build the ID is ``8 * b + m`` for MSHR
       ``m`` of L2 bank ``b``
   * - ``axi_awaddr_o``, ``axi_araddr_o``
     - out
     - 40
     - undefined, bits 5 to 0 zero
     - line address, bits 5 to 0 zero
   * - ``axi_awlen_o``, ``axi_arlen_o``
     - out
     - 8
     - 1
     - 1 (two beats)
   * - ``axi_awsize_o``, ``axi_arsize_o``
     - out
     - 3
     - 5
     - 5 (32 bytes)
   * - ``axi_awburst_o``, ``axi_arburst_o``
     - out
     - 2
     - INCR
     - INCR
   * - ``axi_awlock_o``, ``axi_arlock_o``
     - out
     - 1
     - 0
     - 0
   * - ``axi_awcache_o``, ``axi_arcache_o``
     - out
     - 4
     - 0011
     - 0011 (normal, bufferable, modifiable)
   * - ``axi_awprot_o``, ``axi_arprot_o``
     - out
     - 3
     - 000
     - 000
   * - ``axi_awqos_o``, ``axi_arqos_o``
     - out
     - 4
     - 0
     - 0
   * - ``axi_awvalid_o``, ``axi_arvalid_o``
     - out
     - 1
     - 0
     - address valid
   * - ``axi_awready_i``, ``axi_arready_i``
     - in
     - 1
     - ignored
     - address ready
   * - ``axi_wdata_o``
     - out
     - 256
     - undefined
     - beat 0 holds line bytes 0 to 31
   * - ``axi_wstrb_o``
     - out
     - 32
     - all ones
     - all ones
   * - ``axi_wuser_o``
     - out
     - 4
     - undefined
     - bit ``i`` is the poison of 64-bit word ``i`` of the beat
   * - ``axi_wlast_o``
     - out
     - 1
     - undefined
     - high on beat 1
   * - ``axi_wvalid_o``
     - out
     - 1
     - 0
     - write data valid
   * - ``axi_wready_i``
     - in
     - 1
     - ignored
     - write data ready
   * - ``axi_bid_i``, ``axi_bresp_i``, ``axi_bvalid_i``
     - in
     - 5, 2, 1
     - ignored
     - write response. SLVERR or DECERR is logged
   * - ``axi_bready_o``
     - out
     - 1
     - 0
     - write response ready
   * - ``axi_rid_i``, ``axi_rdata_i``, ``axi_rresp_i``, ``axi_rvalid_i``
     - in
     - 5, 256, 2, 1
     - ignored
     - read data. SLVERR or DECERR on either beat makes the whole line an error
   * - ``axi_rlast_i``
     - in
     - 1
     - ignored
     - not used. The master counts two beats for every read burst, so your slave must
       return exactly two
   * - ``axi_ruser_i``
     - in
     - 4
     - ignored
     - bit ``i`` is the poison of 64-bit word ``i`` of the beat
   * - ``axi_rready_o``
     - out
     - 1
     - 0
     - read data ready

Every valid output is held until its ready, and the payload of its channel does not change
while it waits. Write data comes in the order of the write addresses. Your slave must accept
a W beat that arrives ahead of its AW as well as one that follows it, as AXI4 allows.

The master reads only bit 1 of ``axi_rresp_i`` and ``axi_bresp_i``, so an EXOKAY, which it
never asks for, is taken as OKAY. A read burst with DECERR on either beat is logged as a
DECERR, and one with SLVERR alone as an SLVERR. A write error is logged as its BRESP says.

No ID has more than one read and one write burst outstanding, so your slave may complete
bursts in any order and interleave the read beats of different IDs. The master never has two
bursts to the same line outstanding at once, read or write, because each line has at most one
ordered bus transaction, and in the L2 build because an L2 MSHR holds its line and its victim
line until their bursts are done. The master may hold ``axi_rready_o`` or ``axi_bready_o``
low for at most three cycles in a row, in either build, and only while an AXI error waits for
the error log. It accepts R and B beats only after reset has ended.

APB4 register slave
-------------------

.. list-table::
   :header-rows: 1
   :widths: 28 7 9 12 44

   * - port
     - dir
     - width
     - in reset
     - meaning
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - ignored
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - ignored
     - byte offset in the 4 KiB window
   * - ``apb_pwdata_i``, ``apb_pstrb_i``
     - in
     - 32, 4
     - ignored
     - write data and byte strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - ignored
     - ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - 0
     - read data in the access cycle of a read, zero in every other cycle and for an unmapped
       offset
   * - ``apb_pready_o``
     - out
     - 1
     - 0
     - high (no wait states) except in reset and during the L2 tag sweep
   * - ``apb_pslverr_o``
     - out
     - 1
     - 0
     - asserted in the access cycle in the cases listed under the register map, and the
       access then has no effect

The slave follows APB4. While ``apb_pready_o`` is high, a transfer completes in its first
access cycle, with no wait states. ``apb_prdata_o`` and ``apb_pslverr_o`` are valid in that
cycle only. While ``apb_pready_o`` is low, you must hold the transfer as APB4 requires.

Register map
------------

Every register is 32 bits wide at a word-aligned offset. The map has five groups: identification
and configuration, the interrupt summary, one error log per source, error injection and the
maintenance engine. ``sw/tsd_regs.h`` gives every offset, field, access type and reset value
below as C macros. Its ``TSD_REGS_TABLE`` lists the fixed registers for a test to walk, and
``TSD_LOG_TABLE`` the registers of one log block.

Access types:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - type
     - meaning
   * - RO
     - read only. A write is ignored and ends without ``PSLVERR``
   * - RW
     - read and write. Bytes whose strobe is low keep their value
   * - W1C
     - read, and writing one to a bit clears it. Writing zero has no effect
   * - W1S
     - reads as zero, and writing one starts an action
   * - WC
     - read, and a write clears the field when any byte of the field has its strobe set,
       whatever the data

A write to a RW register only changes the bytes whose ``PSTRB`` bit is set, and the W1C, W1S
and WC actions only happen through bytes whose strobe is set. Bits not named in a table are
reserved. They read as zero and ignore writes.

``PSLVERR`` is asserted, and the access has no other effect, in exactly these cases:

* The offset is not word aligned, or names no register in the tables below.
* The offset is in the error log of a source that the build does not have (an L1 with a core
  number of ``NumCores`` or more, or an L2 bank in the bus-only build).
* A write to ``INJ_CTRL`` sets ``ARM`` while an injection is already armed, or sets ``ARM``
  with a ``TARGET`` that is not an L1 or L2 bank of the build.
* A write to ``MAINT_CTRL``, ``MAINT_ADDR_LO`` or ``MAINT_ADDR_HI`` while ``MAINT_STATUS.BUSY``
  is one.
* A write to ``MAINT_CTRL`` sets ``START`` with an ``OP`` of 3, or with a ``SCOPE`` and
  ``TARGET`` that name a cache the build does not have.

Such an access reads as zero. A read of a register that the build has never ends with
``PSLVERR``.

Identification, configuration and interrupt summary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 14 12 42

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
     - ``MAJOR`` [31:16], ``MINOR`` [15:0]
   * - 0x008
     - ``HWCFG``
     - RO
     - build
     - ``CORES`` [3:0] (``NumCores``), ``THREADS`` [7:4] (4), ``L2`` [8] (one in the L2
       build). The value is 0x048 with eight cores in the bus-only build
   * - 0x010
     - ``LRSC_WINDOW``
     - RW
     - 0x00000080
     - ``CYCLES`` [15:0], forward-progress window length. With 0 no window opens, an LR
       still sets its reservation, and an SC has no guarantee of success
   * - 0x020
     - ``ERR_STATUS``
     - W1C
     - 0
     - one bit per interrupt class [7:0] (table below)
   * - 0x024
     - ``ERR_IRQ_EN``
     - RW
     - 0
     - interrupt enable per class [7:0]
   * - 0x028
     - ``ERR_COUNT``
     - WC
     - 0
     - errors seen from every source, saturating at 0xFFFFFFFF
   * - 0x030
     - ``ERR_FIRST_INFO``
     - RO, [31] W1C
     - 0
     - ``KIND`` [2:0], ``SRC`` [11:8], ``VALID`` [31]
   * - 0x034
     - ``ERR_FIRST_ADDR_LO``
     - RO
     - 0
     - address [31:0] of the first error of any source
   * - 0x038
     - ``ERR_FIRST_ADDR_HI``
     - RO
     - 0
     - address [39:32] in [7:0]

Interrupt classes, the bits of ``ERR_STATUS`` and ``ERR_IRQ_EN``. Classes 0 to 6 are the error
kinds (``err_kind_e``), and ``ERR_FIRST_INFO.KIND`` uses the same numbers.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - bit
     - class
     - set by
   * - 0
     - ``AXI_RD_SLVERR``
     - an SLVERR on an AXI read burst
   * - 1
     - ``AXI_RD_DECERR``
     - a DECERR on an AXI read burst
   * - 2
     - ``AXI_WR_SLVERR``
     - an SLVERR on an AXI write response
   * - 3
     - ``AXI_WR_DECERR``
     - a DECERR on an AXI write response
   * - 4
     - ``ECC_CORR``
     - a correctable ECC error in an L1 or L2 data array
   * - 5
     - ``ECC_UNCORR``
     - an uncorrectable ECC error, a poisoned word included
   * - 6
     - ``STORE_DROP``
     - an acknowledged store dropped because its fill failed
   * - 7
     - ``MAINT_DONE``
     - the end of a maintenance operation (the same bit as ``MAINT_STATUS.DONE``)

``irq_o`` is high while any bit of ``ERR_STATUS`` with its ``ERR_IRQ_EN`` bit set is one. It
follows ``ERR_STATUS`` and ``ERR_IRQ_EN`` one cycle later. It is a level, and you clear it by
writing one to the pending bits of ``ERR_STATUS`` or by clearing their enables. Bit 7 of
``ERR_STATUS`` and ``MAINT_STATUS.DONE`` are the same bit, so writing one to either clears
both.

Error sources
~~~~~~~~~~~~~

Every error comes from one source, and the source number is the one used in
``ERR_FIRST_INFO.SRC``, in the log offsets and in ``INJ_CTRL.TARGET``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - source
     - unit
   * - 0 to 7
     - the L1 of that core number
   * - 8
     - the AXI port
   * - 9 to 12
     - L2 bank 0 to 3 (L2 build)

Error log of one source
~~~~~~~~~~~~~~~~~~~~~~~

Source ``s`` has four registers in the block at ``0x400 + 0x20 * s``, so the 13 blocks fill
0x400 to 0x59F. Offsets 0x10 to 0x1C of each block are reserved and answer ``PSLVERR``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 16 8 48

   * - offset
     - name
     - access
     - reset
     - fields
   * - +0x00
     - ``LOG_INFO``
     - RO, [31:30] W1C
     - 0
     - ``KIND`` [2:0], ``ORIGIN`` [5:4], ``SYNDROME`` [15:8], ``OVERFLOW`` [30], ``VALID`` [31]
   * - +0x04
     - ``LOG_ADDR_LO``
     - RO
     - 0
     - address [31:0] of the first error
   * - +0x08
     - ``LOG_ADDR_HI``
     - RO
     - 0
     - address [39:32] in [7:0]
   * - +0x0C
     - ``LOG_COUNT``
     - WC per field
     - 0
     - ``CORR`` [15:0], ``UNCORR`` [31:16], each saturating at 0xFFFF

``LOG_COUNT.CORR`` counts errors of kind ``ECC_CORR``. ``LOG_COUNT.UNCORR`` counts every other
kind. Both counts go on counting while ``VALID`` is set.

The capture (``KIND``, ``ORIGIN``, ``SYNDROME`` and the address) takes the first error while
``VALID`` is zero and sets ``VALID``. An error that finds ``VALID`` set is counted but not
captured, and sets ``OVERFLOW``. ``OVERFLOW`` is also set when a source reports that it had to
drop errors before they reached the log (specification, "Register block"). Dropped errors
are not counted. Writing one to ``VALID`` clears ``VALID``, ``OVERFLOW`` and the
captured fields and rearms the capture. Writing one to ``OVERFLOW`` clears only ``OVERFLOW``.
An error in the cycle of such a write is captured (after a clear of ``VALID``) or sets
``OVERFLOW`` again (after a clear of ``OVERFLOW`` alone), and it is always counted.

``SYNDROME`` holds the 8-bit SECDED syndrome of an ECC error (0xFF for a word stored poisoned),
the AXI ``RRESP`` or ``BRESP`` in [9:8] for an AXI error, and zero for a dropped store. The
address is the physical address of the 64-bit word for an ECC error and a dropped store, and
of the line for an AXI error. ``ORIGIN`` says which path found the error:

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - value
     - origin
     - path
   * - 0
     - ``PIPE``
     - an L1 pipeline read (load, partial store, AMO) or an L2 read that answers a request
   * - 1
     - ``COPY``
     - a read that moves a line out: an L1 copy-out or supply, an L2 victim or maintenance
       write-back
   * - 2
     - ``MEM``
     - a memory response: an AXI read or write response, or a fill that failed

Reading the error logs
~~~~~~~~~~~~~~~~~~~~~~

You can poll the logs or let ``irq_o`` tell you of an error. To take interrupts, set the
classes you want in ``ERR_IRQ_EN``. When ``irq_o`` rises, handle the errors as follows:

#. Read ``ERR_STATUS`` for the classes that are set. ``ERR_FIRST_INFO`` and
   ``ERR_FIRST_ADDR_LO`` and ``ERR_FIRST_ADDR_HI`` name the first error of any source since
   the summary capture was last rearmed.
#. Read the log of every source that the build has (``HWCFG`` gives the cores and the L2, and
   ``tsd_log_present`` in the register header decides it for you). A log whose ``VALID`` is
   zero has captured nothing. For a log whose ``VALID`` is one, read ``LOG_ADDR_LO``,
   ``LOG_ADDR_HI`` and ``LOG_COUNT``. The capture does not change while ``VALID`` is one, so
   these reads belong to the error in ``LOG_INFO``. ``OVERFLOW`` tells you that errors came
   after the captured one or were dropped by the source. ``LOG_COUNT`` holds every error
   counted since its last clear, the captured one included.
#. Write ``LOG_INFO`` with bit 31 set to rearm each log that you have read. If you keep the
   counts in software, clear ``LOG_COUNT`` by a write with all four strobes set. An error
   that arrives between your read of a count and its clear is lost from the count.
#. Write ``ERR_FIRST_INFO`` with bit 31 set to rearm the summary capture.
#. Write the classes that you have handled to ``ERR_STATUS``. ``irq_o`` falls one cycle after
   the bits clear, unless another enabled class is set or a new error has set a class again.

An uncorrectable error also reaches the thread that reads the word as ``RSP_POISON``, and an
AXI error on a fill reaches every waiting thread as ``RSP_ERROR``. Only the log shows
corrected errors, errors found by copy-outs, supplies and maintenance reads, and AXI errors
on victim writes. A dropped store reaches its thread only as the sticky store error of its
next fence or rl operation, so the log is the only place that gives its address.

Error injection
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 16 8 48

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x600
     - ``INJ_CTRL``
     - RW
     - 0
     - ``TARGET`` [3:0], ``WORD`` [6:4], ``DOUBLE`` [7], ``BIT0`` [14:8], ``BIT1`` [22:16],
       ``ARM`` [31]
   * - 0x604
     - ``INJ_STATUS``
     - RO, [31] W1C
     - 0
     - ``SET`` [7:0], ``WAY`` [11:8], ``TARGET`` [19:16], ``FIRED`` [31]

Setting ``ARM`` arms a one-shot flip of codeword bit ``BIT0``, and of bit ``BIT1`` as well when
``DOUBLE`` is one, in the next data-array write of source ``TARGET`` (an L1 or an L2 bank) that
writes 64-bit word ``WORD`` of a line. In an L1, ``WORD`` [2] selects the data bank (address
bit 5), so the flip lands in the next row write of that bank, whatever line it belongs to:
a fill, a store, an AMO or the write-back of a corrected word. Bits 0 to 63 of a codeword are
the data bits and 64 to 71 its check bits. A position of 72 or more flips nothing. ``BIT0``
equal to ``BIT1`` flips one bit.

When the flip is written, ``ARM`` returns to zero, ``INJ_STATUS`` records the set and way of
the row and the target, and ``FIRED`` is set. For an L2 bank the set is the bank's hashed set
index, not the low line-address bits (see the shared L2 in the specification). ``ARM`` falls within 3 cycles of the write. A
write that clears ``ARM`` disarms an injection that has not yet fired. Write the other
``INJ_CTRL`` fields while ``ARM`` is zero. A write whose strobe of byte 3 is low keeps ``ARM``
as it is, so such a write while ``ARM`` is one changes the armed injection. Arming does not clear
``FIRED``, which is cleared only by writing one to it.

Maintenance engine
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 16 8 48

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x700
     - ``MAINT_CTRL``
     - RW, [31] W1S
     - 0
     - ``OP`` [1:0], ``SCOPE`` [5:4], ``TARGET`` [11:8], ``START`` [31]
   * - 0x704
     - ``MAINT_ADDR_LO``
     - RW
     - 0
     - line address bits [31:6], with [5:0] reading as zero
   * - 0x708
     - ``MAINT_ADDR_HI``
     - RW
     - 0
     - line address bits [39:32] in [7:0]
   * - 0x70C
     - ``MAINT_STATUS``
     - RO, [1] W1C
     - 0
     - ``BUSY`` [0], ``DONE`` [1]

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - field
     - value
     - meaning
   * - ``OP``
     - 0
     - ``INVALIDATE``: lines go to I and dirty data is discarded
   * -
     - 1
     - ``CLEAN``: dirty data is written to memory and lines stay valid and clean
   * -
     - 2
     - ``FLUSH``: dirty data is written to memory and lines go to I
   * - ``SCOPE``
     - 0
     - ``L1``: every line of the L1 of core ``TARGET``
   * -
     - 1
     - ``L2``: every line of the L2 (L2 build)
   * -
     - 2
     - ``LINE``: the line at ``MAINT_ADDR``, through the L1 of core ``TARGET``
   * -
     - 3
     - ``ALL``: every L1, then the L2 in the L2 build (every L1 alone in the bus-only build)

Writing ``START`` as one with the operation fields in the same write starts the operation and
sets ``BUSY`` in the next cycle. The operation takes ``OP``, ``SCOPE`` and ``TARGET`` as the
write leaves them in ``MAINT_CTRL``, so a byte whose strobe is low supplies its stored fields.
``BUSY`` falls and ``DONE`` (with ``ERR_STATUS.MAINT_DONE``) is
set in the same cycle when the operation has finished. A new ``START`` does not clear
``DONE``, so you clear it (write one) before you start the next operation. The behaviour of each operation, and
its outcome where it meets core traffic, is in the specification's "Maintenance" section. A
``CLEAN`` or ``FLUSH`` of whole caches is complete only on a quiet system (see "Cleaning
whole caches" below).

Inside the subsystem the register block drives a ``maint_req_t`` (``start``, ``op``,
``one_line``, ``line``) into every L1 (``regs_l1_maint_i``) and every L2 bank. ``start`` is a
one-cycle pulse to each share of the operation, and each share answers with a one-cycle done
pulse (``l1_regs_maint_done_o`` for an L1, ``bank_regs_maint_done_o`` for an L2 bank) when it
has finished. An L1 takes a new start only after its done pulse, and the register block
starts an L2 bank again only after its done pulse.

Register timing
~~~~~~~~~~~~~~~

Errors reach the registers one cycle after they are seen. A new error wins over a
write-one-to-clear of its bit in the same cycle, and a write that clears ``ERR_COUNT`` or a
``LOG_COUNT`` field keeps the errors of its own cycle. The summary capture in
``ERR_FIRST_INFO`` works as a log capture without ``OVERFLOW``. When several sources report in
one cycle, it takes the lowest source number. A write to ``LRSC_WINDOW`` takes effect for
windows opened from the next cycle.

Running a maintenance operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One operation runs at a time. To run one:

#. Read ``MAINT_STATUS`` and wait until ``BUSY`` is zero. If ``DONE`` is one, write one to it
   to clear it.
#. For ``SCOPE`` LINE, write the line address to ``MAINT_ADDR_LO`` and ``MAINT_ADDR_HI``.
#. For ``CLEAN`` or ``FLUSH`` of whole caches, quiesce the other cores first (see "Cleaning
   whole caches" below).
#. Write ``MAINT_CTRL`` with ``OP``, ``SCOPE``, ``TARGET`` and ``START`` in one write with all
   four strobes set. ``PSLVERR`` tells you that the operation was refused and did not start.
#. Wait for ``DONE``, by polling ``MAINT_STATUS`` or by enabling class 7 in ``ERR_IRQ_EN``
   and waiting for ``irq_o``. Then write one to ``DONE``.

The engine has no time-out. ``BUSY`` stays high until every cache that takes part has
finished its share, and a share that waits for core traffic finishes within the limits of the
specification's "Maintenance" section. ``MAINT_STATUS`` reports no errors. Errors that the
operation finds are logged like any other (origin ``COPY`` for its reads, and the AXI port
for its writes), so read the error logs after ``DONE`` if you need to know of them.

``INVALIDATE`` discards dirty data without writing it. Use ``FLUSH`` where the data must
reach memory. Core traffic may go on during any operation, with the outcomes of the
specification's "Maintenance" section.

Cleaning whole caches
~~~~~~~~~~~~~~~~~~~~~

Each L1 walks its own lines, and the walks of different L1s do not see each other. A dirty
line that moves by a cache-to-cache transfer during the operation, from an L1 whose walk has
not reached it into an L1 whose walk has already passed it, is cleaned by neither walk. This
holds for ``SCOPE`` L1 and ``SCOPE`` ALL, with or without the L2.

Before you start ``CLEAN`` or ``FLUSH`` of whole caches and rely on memory afterwards, you must
quiesce every other core. Stop its stores and let it complete a fence, so that every store
has performed. The core that writes ``START`` completes a fence of its own first as well. Then
write ``START`` and wait for ``DONE``. This is the same rule as for
set-and-way cache operations on other processors. Without it, memory after ``DONE`` is at
least as new as the last store before ``START`` only for lines whose dirty data stayed in one
L1. The one-line operations (``SCOPE`` LINE) and the CBOs are coherent and need no quiet
system.

Internal bus interface
----------------------

The bus between the L1s, the fabric and the memory side is internal to ``tsd_top``. You see
it only through bound monitors in your testbench, and the cycle names defined here (A1, A2 and
T to T+4) are used in the tables under "Where requests meet".

The fabric connects ``NumCores`` L1 agents (agent numbers 0 to ``NumCores`` - 1) and the
memory side (agent ``MemAgent`` = 8). Each agent has a request, an answer, a beat source and a
completion source (memory side). Every agent sees the broadcast, the commit, the beat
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
       grant. A grant that the agent no longer wants is killed by the agent itself at T+3. The
       memory side shows two, its head and the next request, under the queue rules below
   * - ``bus_snoop_t``
     - valid, tid, src, src_tag, cmd, line
     - the broadcast in cycle T. The grant of agent ``src`` is this broadcast
   * - ``bus_sresp_t``
     - valid, tid, shared, owner, kill
     - every agent's answer in cycle T+3, the requester's included
   * - ``bus_commit_t``
     - valid, killed, tid, src, src_tag, cmd, line, shared, owner
     - the commit or kill in cycle T+4, with shared and owner ORed over every agent but the
       requester, and the requester's owner included for CleanShared and CleanInvalid
   * - ``bus_beat_t``
     - valid, tid, beat, err, poison, data
     - a response-channel beat. Beat 0 carries line bytes 0 to 31, ``poison`` one bit per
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
       robin. A request that matches a line in the window or the line granted in the previous
       cycle is masked, and so is an L1 granted in the previous cycle. No grant without a free
       ID.
   * - T
     - ``bus_snoop_t`` to every agent. The ID is taken.
   * - T+1, T+2
     - Every agent looks the line up and latches its kill conditions (see :doc:`protocol`).
   * - T+3
     - Every agent drives ``bus_sresp_t`` for the ID.
   * - T+4
     - ``bus_commit_t``: ``killed`` if any agent answered kill or the fabric's line order kills
       it (see the specification's "Bus fabric" section). A killed transaction frees its
       ID here and its requester ages. A committed transaction that moves no data frees its ID
       here, and one that moves data keeps it.
   * - T+5 on
     - The data source presents beat 0 and holds it until the fabric takes it. Beat 1 follows
       in the cycle after beat 0 is taken. Each taken beat appears on the beat broadcast one
       cycle later. The ID frees in the cycle the last beat is broadcast.
   * - later
     - For WriteBack and CBO data, the memory side sends ``bus_cmpl_t`` to the requester
       after the data is written (after BRESP in the bus-only build).

The memory side's queue has two places, ``mem_bus_req_i`` (the head) and ``mem_bus_next_i``
(the next request). Next is valid only while the head is. Both are held unchanged until the
grant is seen, which is always the head's. In the cycle after the grant is seen, the memory side
shows its former next request as the head. If next was empty, the head is then empty or a
new request. A new request can enter as next in any cycle in which next is empty. The fabric can grant the next request in
the cycle in which the head's grant is seen, so the memory side is granted at most twice in a
row. A memory side without a queue ties ``mem_bus_next_i`` to zero.

The data source of a committed transaction is the agent that answered owner, else the memory
side. For a WriteBack it is the requester, and for CBO data it is the owner, with the memory
side as the receiver. Every receiver takes both beats in any cycle, because it reserves its space
before the commit. The ID of a killed or completed transaction can be granted again two cycles
after it frees.

L2 bank interface
-----------------

In the L2 build the memory-side agent is ``tsd_l2``, and its four banks (``tsd_l2_bank``,
parameter ``BankId`` 0 to 3) each see the bus as an agent does. The bank's ports are listed
here so that a bank can be tested alone. Types are those of ``rtl/tsd_pkg.sv`` and
``rtl/l2/tsd_l2_pkg.sv``. A port held until its ready keeps its value while ready is low.

.. list-table::
   :header-rows: 1
   :widths: 28 8 16 48

   * - port
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock and the synchronized reset
   * - ``bus_bank_snoop_i``
     - in
     - ``bus_snoop_t``
     - every broadcast, in cycle T
   * - ``bank_bus_sresp_o``
     - out
     - ``bus_sresp_t``
     - the answer to every broadcast in cycle T+3: valid, its ID, kill for the bank's own
       lines only, shared and owner always 0
   * - ``bus_bank_commit_i``
     - in
     - ``bus_commit_t``
     - every commit or kill, in cycle T+4
   * - ``bank_bus_req_o``, ``bus_bank_req_ready_i``
     - out, in
     - ``bus_req_t``, 1
     - a BackInvalidate, with the MSHR number as ``src_tag``, held until ready. After ready
       the bank waits for its commit or kill
   * - ``bank_bus_beat_o``, ``bus_bank_beat_ready_i``
     - out, in
     - ``bus_beat_t``, 1
     - a beat to the response channel, held until ready. Beat 1 of a line is presented in
       the cycle after beat 0 is taken
   * - ``bus_bank_beat_i``
     - in
     - ``bus_beat_t``
     - the beat broadcast
   * - ``bank_bus_cmpl_o``, ``bus_bank_cmpl_ready_i``
     - out, in
     - ``bus_cmpl_t``, 1
     - a completion for written data, held until ready
   * - ``bank_mem_rd_o``, ``mem_bank_rd_ready_i``
     - out, in
     - ``l2_rd_req_t``, 1
     - an AXI read of one line, held until ready
   * - ``mem_bank_rd_i``
     - in
     - ``l2_rd_beat_t``
     - read data of the bank's own IDs, taken in any cycle
   * - ``bank_mem_wr_o``, ``mem_bank_wr_ready_i``
     - out, in
     - ``l2_wr_beat_t``, 1
     - a write beat, held until ready. Beat 0 of a line comes first with the address, and
       beat 1 of the same ID follows before any other line
   * - ``mem_bank_wrsp_i``
     - in
     - ``l2_wr_rsp_t``
     - write response of the bank's own IDs, taken in any cycle
   * - ``bank_regs_err_o``
     - out
     - ``err_event_t``
     - an ECC error event, one a cycle at most, source ``ErrSrcL2Base + BankId``
   * - ``regs_bank_inj_i``, ``bank_regs_inj_done_o``
     - in, out
     - ``inj_ctrl_t``, ``inj_done_t``
     - error injection into the bank's next data-array write, and its done pulse
   * - ``regs_bank_maint_i``, ``bank_regs_maint_done_o``
     - in, out
     - ``maint_req_t``, 1
     - maintenance start and done. The bank ignores ``one_line`` starts and answers a whole-L2
       start when its walk and every write it started have finished.
   * - ``bank_top_sweep_o``
     - out
     - 1
     - high from reset until the bank's tag sweep has written its last set

.. list-table:: L2 structures (``tsd_l2_pkg``)
   :header-rows: 1
   :widths: 18 34 48

   * - type
     - fields
     - meaning
   * - ``l2_rd_req_t``
     - valid, id (5), line (34)
     - read of a whole line, ID ``8 * BankId + m``
   * - ``l2_rd_beat_t``
     - valid, id, beat, resp (2), poison (4), data (256)
     - one AXI read beat with its RRESP and RUSER. Beats of one ID come in order
   * - ``l2_wr_beat_t``
     - valid, id, line, beat, poison (4), data (256)
     - one write beat, ``poison`` goes to WUSER
   * - ``l2_wr_rsp_t``
     - valid, id, resp (2)
     - one write response with its BRESP

``tsd_l2`` ORs the banks' kill bits into ``mem_bus_sresp_o``, presents at most one bank
request at a time to the fabric and holds it until the grant, passes beats and completions
on round robin, routes read data and write responses to the bank named by ID bits 4 and 3,
logs AXI errors as source 8, and drives ``l2_top_sweep_o`` high while any bank sweeps. Its
reads and writes go through the same AXI read and write engines as the memory port's. A read
beat reaches its bank in the cycle after its R handshake, with its own RRESP and RUSER, so a
bank can see beat 0 without an error and beat 1 with one. The bank's MSHR gathers the
line's error over both beats.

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

``src`` says where the word was taken or put: ``PERF_SRC_ARRAY`` for the data array,
``PERF_SRC_LBUF`` for the line buffer of the MSHR that ``mshr`` names (a merged or first
target served at the install), and ``PERF_SRC_FORWARD`` for a load that took at least one
of its bytes from the store buffer. ``mshr`` is zero unless ``src`` is ``PERF_SRC_LBUF``.
``addr`` is the word address (physical address bits 39 to 3) and ``thread`` and ``tag`` are
the request's. Slots 0 and 1 hold events of the MSHR line buffers (slot 1 only for an atomic
served from one), slot 2 a load of S3 or an atomic run from the pipeline, and slot 3 a store of
S3. Events of one cycle are ordered by slot index, and all of them come after any commit
broadcast in the same cycle. The witness order is the commit order merged with each
L1's event order. An event of cycle ``k`` comes after every commit of cycle ``k`` or earlier.

Where requests meet
-------------------

Where requests meet on one address or resource, the tables below give the outcome or state
that the order is free. A free order still keeps the witness order of the specification's
"Ordering" section, so every load returns the latest store to its bytes in that order.

One thread
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - two requests of one thread to one line
     - responses and performs in request order
   * - two requests of one thread to different lines
     - order free, except across a fence, an aq or rl operation, and the waits of the
       specification's "Ordering" section
   * - an atomic or CBO and an older request of its thread to its line
     - the atomic or CBO waits for that request's response
   * - an LR or SC and an older atomic or CBO of its thread to any line
     - the LR or SC waits for that response
   * - an atomic or CBO and an older store-buffer entry of its thread
     - the atomic or CBO waits until the entry has performed
   * - an SC and the thread's reservation
     - a thread holds one reservation, on the 64-byte line of its last LR. An SC to any word of
       that line can succeed while the reservation stands, and an SC to another line fails
       (answers 1) without a bus request
   * - an rl operation and the thread's sticky store error
     - the operation answers ``RSP_ERROR`` for the earlier dropped store and still performs its
       own access. An rl store writes its data, and an rl AMO, LR or SC acts and returns its
       data as with ``RSP_OKAY``

Threads of one core
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - two threads of one core, same word, load and store
     - order free. The load returns the value before or after the store
   * - two threads of one core, stores to one word
     - performed in store-buffer drain order, which is free between threads
   * - a load of one thread merged into an MSHR that holds store or AMO targets of another
       thread
     - the targets are served in arrival order from the line buffer, so the load returns the
       line with the writes of the targets ahead of it and without those behind it
   * - two threads of one core, LR/SC on one line
     - both LRs may set a reservation. While one thread's window is open, the other thread's
       SC, stores, AMOs and CBOs to the line replay. The window's own SC succeeds when it
       comes inside the window, and its write ends the other thread's reservation, so that
       thread's SC then fails
   * - an LR/SC window and another local thread's write to its line
     - the write waits until the window closes
   * - an AMO and a pass to another word of its row
     - the pass waits until the AMO's row write has landed
   * - an atomic or CBO and an MSHR on its line
     - the atomic or CBO waits for the MSHR's install. It never joins the MSHR
   * - a CBO and a victim entry of its line in this cache
     - the CBO waits until the entry is freed
   * - a miss to a line with a victim entry in this L1's writeback buffer
     - the miss waits until the entry is freed
   * - a snoop's state change and a processor pass on one line in one cycle
     - the snoop's change first, the pass replays
   * - a fill and a processor pass writing one line's state in one cycle
     - the pass first, the fill writes in a later cycle
   * - the response port: atomic write stage, S3 response, line-buffer response, store
       acknowledgment
     - the atomic write stage or S3 first (the pipeline never lets both answer in one
       cycle), then a line-buffer response that has waited 8 cycles, then core-port responses
       (acknowledgments, errors, fences), then line-buffer responses

Cores on the bus
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - two cores, requests to one line in one cycle
     - one is granted (A2 priority), the other is masked while the first is in the window,
       then killed while the first is ordered and not installed, and retried aged. Their
       commit order is the witness order
   * - two cores, LR/SC on one line
     - which core holds the line first is free. Its LR opens a window, and the other core's
       ReadUnique or Upgrade is killed at T+3 and retried until the window closes. That
       commit then takes the line and ends the first core's reservation. An LR/SC pair whose
       SC follows its LR inside the window, with no other request of the thread between
       them, succeeds. At least one SC succeeds or one killed request completes within the
       livelock bound of the specification's "Atomics unit" section
   * - an LR/SC window and another agent's transaction to its line
     - the transaction is killed at T+3 and retried. No new window opens on the line until it
       has committed
   * - a CBO and a store of another thread or core to its line
     - order free, and the CBO's commit divides the two cases. When a cbo.clean or cbo.flush
       responds, memory holds the line as it stood at the commit or newer, so it has every
       store that performed before the commit. A cbo.inval discards such a store unless it
       was written back first. A store that performs after the commit fetches the line again
       where the CBO removed it
   * - a cbo.clean or cbo.flush and this cache's own dirty copy of the line
     - the copy is supplied to memory at the CBO's commit, and the CBO answers after the
       memory side's acknowledgment
   * - a cbo.clean and this cache's own dirty copy of the line, after the copy
     - the line stays valid and clean. It is E when no other cache answered shared at the
       commit, else S. It is not written to memory again until a new store makes it dirty
   * - a thread's reservation and a cbo.flush or cbo.inval of its line from this core,
       its own thread included
     - the CBO's commit clears every reservation on the line in this L1, so a following SC
       fails (answers 1) and writes nothing. A cbo.clean keeps the line and the reservation
   * - a commit and the install of an MSHR on the same line
     - cannot happen, because the MSHR kills every transaction to its line until its install
   * - two transactions to one line in the window
     - cannot happen, because A2 masks the second
   * - an L1 request to a line on which another L1's killed request is recorded by the line
       order with no older record of the first L1
     - the fabric kills it at T+3 with no agent answering kill, and its L1 takes a record behind
       the others when it holds none. WriteBacks and the memory side's requests are not killed
       by the order
   * - a second supply needed while the supply entry is busy
     - the second transaction is killed and retried
   * - beat sources presenting in one cycle
     - round robin among sources with beat 0. A line's beat 1 follows its beat 0 in the next
       cycle
   * - all 64 IDs busy
     - no grant until one frees
   * - the memory side without a free slot
     - it kills the transaction at T+3
   * - BackInvalidate and any L1 request
     - the BackInvalidate wins
   * - the memory side's next request and an L1 request in the cycle after the memory side's
       grant
     - the next request, if it is a BackInvalidate, wins as any BackInvalidate does. On the
       line just granted neither is granted, because A2 masks that line

Errors, maintenance and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - an SLVERR or DECERR on a fill whose MSHR holds merged targets of several threads
     - every MSHR that takes the transaction's beats, snarfers included, fails as a whole.
       Each load, AMO, LR, SC and CBO target answers ``RSP_ERROR``. Each store target is dropped,
       ``STORE_DROP`` is logged with its address and its thread's sticky store error is set.
       The line is not installed, so the next access misses and reads memory again. The AXI
       error is logged once, by source 8
   * - an error and a W1C of its status bit in one cycle
     - the bit stays set
   * - an error and a write that clears its log's ``VALID`` or a count in one cycle
     - the error is captured and counted after the clear
   * - an error found at a source while its log capture is full
     - counted, not captured, and ``OVERFLOW`` is set
   * - a maintenance pass and a core request on one line
     - order free. The request sees the line before the pass or as the pass leaves it
       (specification, "Maintenance")
   * - a maintenance walk pass and core passes that need a new MSHR when none is free
     - the MSHR goes to the oldest refused one. The walk waits behind at most 24 others
       (specification, "Maintenance")
   * - an armed injection and the target's data-array writes
     - the first write that contains the chosen word takes the flip. An L1 bank takes at most
       one write a cycle, and an L2 bank flips the first write in its own pipeline order
   * - a done pulse of an injection and a write of ``INJ_CTRL`` in one cycle
     - the done pulse wins. ``ARM`` clears, and a write that sets ``ARM`` ends with
       ``PSLVERR``
   * - a reset and any request, transfer or maintenance operation in progress
     - the reset wins. No request accepted before the reset responds, and a maintenance
       operation in progress, or started in the same cycle, stops or does not run (see
       "Clock, reset and interrupt")

L2 build
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - meeting
     - outcome
   * - a request to a line an L2 MSHR holds (being filled, evicted, written or
       cleaned)
     - killed at T+3 and retried
   * - a request that needs an L2 MSHR or hit-queue entry when none is free
     - killed at T+3 and retried
   * - cbo.clean or cbo.flush on a line dirty in the L2
     - killed at T+3 while the L2 writes the line to memory, then committed on a retry
   * - BackInvalidate of a line an L1 has in transition
     - killed by that L1 and issued again. It wins arbitration every time
   * - two L2 misses in one set
     - each takes its own victim way. A way held by an MSHR is never a victim
