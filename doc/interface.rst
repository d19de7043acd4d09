Interface
=========

``tsd_top`` connects ``NumCores`` cores to memory. You connect each core through one request
channel and one response channel, memory through an AXI4 master, and your system bus through an
APB4 register slave and one interrupt. Everything runs on one clock. Types and constants are those
of ``rtl/tsd_pkg.sv``, and ``sw/tsd_regs.h`` gives the register map as C macros. The design behind
the ports is described in "Tsodilo-L1D specification" and the line states in "Coherence protocol".

Build options
-------------

You choose the build and the number of cores with the two parameters of ``tsd_top``. The ports are
the same in every build.

============ ================================= ================== ==============================
parameter    legal values                      default            meaning
============ ================================= ================== ==============================
``NumCores`` 2 to 8                            8                  cores and L1s. Source and
                                                                  target numbers from
                                                                  ``NumCores`` to 7 name no L1
``Build``    ``BUILD_BUS_ONLY`` (0),           ``BUILD_BUS_ONLY`` the bus-only build ends the
             ``BUILD_L2`` (1)                                     bus at the AXI port, the L2
                                                                  build places ``tsd_l2``
                                                                  between them
============ ================================= ================== ==============================

========= ========================================== ==============================================
build     design file lists                          bound checkers (simulation only)
========= ========================================== ==============================================
bus-only  ``rtl/macros.f``, ``rtl/tsd_bus_only.f``   ``rtl/checkers.f``
L2        ``rtl/macros.f``, ``rtl/tsd_l2.f``         ``rtl/checkers.f``, ``rtl/checkers_l2.f``
========= ========================================== ==============================================

Every path in the lists is relative to the repository root, so run your tools from there.
``rtl/macros.f`` holds the models of the SRAM and register-file macros behind the RAM wrappers.
Leave ``TSD_LAYOUT_MSHRS`` and ``TSD_LAYOUT_L2_MSHRS`` undefined, because they build the reduced
sizes used only for layout. Lint builds ``tsd_top`` with 2 and 8 cores, the elaboration check with
5 and 8, and the tests with 2, 3, 5 and 8. Software finds the build in ``HWCFG``.

The parameters change the ports' behaviour only as follows:

* ``Build = BUILD_L2``: the thread readies and ``apb_pready_o`` stay low for the L2 tag sweep after
  reset, the AXI ID names an L2 MSHR instead of a memory-port slot, error sources 9 to 12 (the L2
  banks) have logs and can be injection targets, ``SCOPE`` L2 is accepted and ``SCOPE`` ALL
  includes the L2, and ``HWCFG.L2`` reads one.
* ``NumCores``: the number of core channels, ``HWCFG.CORES``, and which L1 error logs, injection
  targets and maintenance targets answer without ``PSLVERR``.

Port timing
-----------

Every port is timed against the rising edge of ``clk_i``. The design is synthesized and laid out
for a period of 2.5 ns, with 30 percent of the period left to your logic on each side:

=========================================== ===================================================
ports                                       rule
=========================================== ===================================================
every input but ``clk_i`` (``rst_ni`` too)  arrives at most 750 ps after the rising edge and
                                            holds at least 50 ps after it
every output                                is stable at most 1,750 ps after the rising edge
                                            and does not change earlier than 50 ps after it
=========================================== ===================================================

``rst_ni`` may fall at any time, and the budget applies to its rise and to its paths to the outputs
it gates. Most outputs depend only on state. Two groups also depend on inputs of the same cycle, so
a path through the block from those inputs must fit in the 1 ns between the two budgets:

* ``apb_prdata_o`` and ``apb_pslverr_o`` are decoded from the APB inputs of the access cycle,
  because the slave has no wait states (``apb_pslverr_o`` also from ``apb_pwdata_i`` and
  ``apb_pstrb_i``, which decide whether a write is refused).
* Every thread ready, every valid, ``l1_core_rsp_o``, ``axi_bready_o``, ``axi_rready_o`` and
  ``apb_pready_o`` are gated by the level of ``rst_ni``.

Clock, reset and interrupt
--------------------------

========== === ===== ======== ==========================================================
port       dir width in reset description
========== === ===== ======== ==========================================================
``clk_i``  in  1     running  the only clock, 400 MHz
``rst_ni`` in  1     low      active-low asynchronous reset of the whole block, released
                              through a two-stage synchronizer
``irq_o``  out 1     0        high while any interrupt class is set and enabled,
                              registered
========== === ===== ======== ==========================================================

While ``rst_ni`` is low, no port accepts or offers a transfer: every thread ready,
``l1_core_rsp_valid_o``, every AXI valid and ready output and ``apb_pready_o`` are low, and
``l1_core_rsp_o`` is zero. These outputs are gated combinationally by the level of ``rst_ni`` as
well as by the state behind them, so they hold these values in every cycle in which ``rst_ni`` is
low, also before a clock edge has cleared the flops. ``irq_o`` falls as soon as ``rst_ni`` falls,
because both synchronizer stages clear without a clock edge and reset the register block at once.

Before the first reset every output may hold any value. The "in reset" column of each port table
gives the value while ``rst_ni`` is low. An output given as undefined comes from a register that is
not reset and has no meaning until the first transfer that drives it.

Cycle 0 is the cycle that starts at the second rising clock edge that samples ``rst_ni`` high. The
outputs then leave reset as follows:

====================================== ============================ ============================
output                                 bus-only build               L2 build
====================================== ============================ ============================
every thread ready, ``apb_pready_o``   low in cycle 0, high from    low until the L2 tag sweep
                                       cycle 1                      ends, high from cycle 256
``axi_rready_o``, ``axi_bready_o``     low in cycle 0, may rise     low in cycle 0, may rise
                                       from cycle 1                 from cycle 1
AXI valid outputs, response valids     low until a request needs    low until a request needs
                                       them                         them
====================================== ============================ ============================

After reset every line of every cache is invalid and every register holds its reset value. A
request accepted in the first cycle that its thread is ready is handled like any other: it misses
and is served from memory. A transfer offered while its ready is low waits, as each protocol
allows, and an APB transfer then sees the reset values.

A reset may come at any time, also in mid-traffic, and ends every operation in progress. Requests
accepted before it get no response, dirty data in the caches is lost, and memory holds what was
written to it before the reset. A maintenance operation stops, and ``MAINT_STATUS``, ``ERR_STATUS``
and ``irq_o`` read zero afterwards. AXI bursts in flight are abandoned, so you must reset your AXI
slave with the block, as AXI4 requires. Reset your cores with the block as well, or make them drop
their outstanding requests.

Core request channel
--------------------

One channel per core, index ``c`` in 0 to ``NumCores`` - 1.

=========================== === ======================== ======== =============================
port                        dir type                     in reset description
=========================== === ======================== ======== =============================
``core_l1_req_valid_i[c]``  in  1                        ignored  a request is offered
``core_l1_req_i[c]``        in  ``core_req_t`` (135)     ignored  the request
``l1_core_req_ready_o[c]``  out ``ThreadsPerCore`` (4)   0        bit ``t``: thread ``t`` can
                                                                  take a request this cycle
=========================== === ======================== ======== =============================

A request transfers in a cycle in which ``core_l1_req_valid_i[c]`` is high and the ready bit of the
request's ``thread`` is high. Ready does not depend on valid, so you may pick a thread whose ready
is high and offer its request in that cycle. The channel has no hold rule. A request offered to a
thread whose ready is low does not transfer and has no effect, and in the next cycle you may offer
it again, offer another request or offer nothing.

A thread's ready is low:

* while the thread's queue is full;
* while the store buffer has no entry that the thread may take (its fair share), also for a load;
* from the acceptance of a fence, or of a well-formed aq or rl operation, until its response;
* while a store with aq or rl of the thread waits in the store buffer after its acknowledgment;
* in reset, and in the L2 build during the L2 tag sweep.

Apart from the store buffer's fair share, no other thread's requests lower a thread's ready. The
``tag`` of a request may be used again for the same thread from the cycle after its response.

=================================== ================= ===== ======================================
``core_req_t`` field                bits              width meaning
=================================== ================= ===== ======================================
``thread``                          134:133           2     hardware thread
``tag``                             132:130           3     chosen by the core, unique among the
                                                            thread's outstanding requests
``op``                              129:126           4     ``core_op_e``: ``OP_LOAD`` (0),
                                                            ``OP_STORE`` (1), ``OP_LR`` (2),
                                                            ``OP_SC`` (3), ``OP_AMO`` (4),
                                                            ``OP_CBO_CLEAN`` (5),
                                                            ``OP_CBO_FLUSH`` (6),
                                                            ``OP_CBO_INVAL`` (7),
                                                            ``OP_CBO_ZERO`` (8), ``OP_FENCE`` (9)
``amo_fn``                          125:122           4     ``amo_fn_e`` for ``OP_AMO``:
                                                            ``AMO_SWAP`` (0), ``AMO_ADD`` (1),
                                                            ``AMO_XOR`` (2), ``AMO_AND`` (3),
                                                            ``AMO_OR`` (4), ``AMO_MIN`` (5),
                                                            ``AMO_MAX`` (6), ``AMO_MINU`` (7),
                                                            ``AMO_MAXU`` (8)
``aq``, ``rl``                      121, 120          1, 1  acquire and release
``fence_pred``, ``fence_succ``      119:116, 115:112  4, 4  bits I, O, R, W (``FenceI`` is bit
                                                            3). Every fence is handled as
                                                            ``fence rw,rw``
``addr``                            111:72            40    physical byte address. Bits 2 to 0
                                                            are ignored, and a CBO uses only the
                                                            line address
``be``                              71:64             8     byte enables within the aligned
                                                            64-bit word
``data``                            63:0              64    store, SC or AMO operand in the lanes
                                                            of the enabled bytes
=================================== ================= ===== ======================================

Byte lanes are little-endian: byte ``i`` of the aligned word is ``be[i]`` and ``data`` bits
``8i+7`` to ``8i``, in the request and the response. On the AXI data bus, 64-bit word ``i`` of beat
``b`` (bits ``64i+63`` to ``64i``) holds line bytes ``32b + 8i`` to ``32b + 8i + 7``.

The byte enables of a load or store must form a naturally aligned group of 1, 2, 4 or 8 bytes, and
those of an AMO, LR or SC a naturally aligned group of 4 or 8 bytes (0x0F or 0xF0 for 4 bytes).
CBOs and fences ignore ``be`` and ``data``. A request that breaks this rule, or has an ``op`` or
``amo_fn`` that is not listed, is malformed. It gets one ``RSP_ERROR`` response, has no other
effect and is not logged.

Core response channel
---------------------

=========================== === ===================== ======== ==============================
port                        dir type                  in reset description
=========================== === ===================== ======== ==============================
``l1_core_rsp_valid_o[c]``  out 1                     0        a response, at most one a
                                                               cycle, no backpressure
``l1_core_rsp_o[c]``        out ``core_rsp_t`` (71)   0        the response, all zero while
                                                               its valid is low
=========================== === ===================== ======== ==============================

=============== ======= ===== ===================================================================
``core_rsp_t``  bits    width meaning
=============== ======= ===== ===================================================================
``thread``      70:69   2     of the request
``tag``         68:66   3     of the request
``data``        65:2    64    load, LR and AMO: the aligned memory word, before the AMO for an
                              AMO. Only the enabled bytes are defined. SC: 0 on success, 1 on
                              failure. Stores, CBOs and fences: 0
``status``      1:0     2     ``rsp_status_e``: ``RSP_OKAY`` (0), ``RSP_ERROR`` (1),
                              ``RSP_POISON`` (2). The value 3 is never driven
=============== ======= ===== ===================================================================

``RSP_ERROR`` answers a malformed request, an AXI error on the fill or on a CBO's line write, and
the sticky store error on a fence or rl operation. ``RSP_POISON`` answers a load, LR or AMO when
the word of an enabled byte is poisoned. The data of a response with ``RSP_POISON``, or with
``RSP_ERROR`` for a malformed request or an AXI error, is undefined. An rl operation that answers
``RSP_ERROR`` for the sticky store error returns its data as it would with ``RSP_OKAY``.

Every accepted request gets exactly one response, no earlier than the cycle after its acceptance
and within the bound of the specification's "Response-time bound" section, which gives the bound as
a function of the number of L1s, the longest latency of your AXI slave and ``LRSC_WINDOW``. An
unloaded load hit responds three cycles after its acceptance. Responses of one core follow these
rules (the order in which requests perform is in the specification's "Ordering" section):

* Responses of different threads come in any order.
* Responses of one thread to one line come in request order. Responses of one thread to different
  lines come in any order, except across a fence or an aq or rl operation.
* A store is acknowledged when it enters the store buffer. If the thread has an older request to
  the same line outstanding, the acknowledgment waits for that response.
* A fence responds once every older request of its thread has responded and every older store has
  performed.

AXI4 master
-----------

The master reads and writes whole 64-byte lines, one INCR burst of two 32-byte beats per line.

==================================== === ===== ============ ======================================
port                                 dir width in reset     value or meaning
==================================== === ===== ============ ======================================
``axi_awid_o``, ``axi_arid_o``       out 5     undefined    the write or read slot, 32 of each.
                                                            L2 build: ``8 * b + m`` for MSHR ``m``
                                                            of bank ``b``
``axi_awaddr_o``, ``axi_araddr_o``   out 40    undefined    line address, bits 5 to 0 zero
``axi_awlen_o``, ``axi_arlen_o``     out 8     1            1 (two beats)
``axi_awsize_o``, ``axi_arsize_o``   out 3     5            5 (32 bytes)
``axi_awburst_o``, ``axi_arburst_o`` out 2     INCR         INCR
``axi_awlock_o``, ``axi_arlock_o``   out 1     0            0
``axi_awcache_o``, ``axi_arcache_o`` out 4     0011         0011 (normal, bufferable, modifiable)
``axi_awprot_o``, ``axi_arprot_o``   out 3     000          000
``axi_awqos_o``, ``axi_arqos_o``     out 4     0            0
``axi_awvalid_o``, ``axi_arvalid_o`` out 1     0            address valid
``axi_awready_i``, ``axi_arready_i`` in  1     ignored      address ready
``axi_wdata_o``                      out 256   undefined    beat 0 holds line bytes 0 to 31
``axi_wstrb_o``                      out 32    all ones     all ones
``axi_wuser_o``                      out 4     undefined    bit ``i``: poison of 64-bit word ``i``
``axi_wlast_o``                      out 1     undefined    high on beat 1
``axi_wvalid_o``                     out 1     0            write data valid
``axi_wready_i``                     in  1     ignored      write data ready
``axi_bid_i``                        in  5     ignored      write response ID
``axi_bresp_i``                      in  2     ignored      write response
``axi_bvalid_i``                     in  1     ignored      write response valid
``axi_bready_o``                     out 1     0            write response ready
``axi_rid_i``                        in  5     ignored      read data ID
``axi_rdata_i``                      in  256   ignored      read data
``axi_rresp_i``                      in  2     ignored      read response
``axi_rlast_i``                      in  1     ignored      not used
``axi_ruser_i``                      in  4     ignored      bit ``i``: poison of 64-bit word ``i``
``axi_rvalid_i``                     in  1     ignored      read data valid
``axi_rready_o``                     out 1     0            read data ready
==================================== === ===== ============ ======================================

Every valid output is held until its ready, with a stable payload. Write data comes in the order of
the write addresses. Your slave must accept a W beat that arrives ahead of its AW as well as one
that follows it, as AXI4 allows. The master counts two beats for every read burst and ignores
``axi_rlast_i``, so your slave must return exactly two.

The master reads only bit 1 of ``axi_rresp_i`` and ``axi_bresp_i``, so an EXOKAY, which it never
asks for, is taken as OKAY. An SLVERR or DECERR on either read beat makes the whole line an error.
A read burst with DECERR on either beat is logged as a DECERR, and one with SLVERR alone as an
SLVERR. A write error is logged as its BRESP says.

No ID has more than one read and one write burst outstanding, so your slave may complete bursts in
any order and interleave the read beats of different IDs. The master never has two bursts to one
line outstanding, read or write, because each line has at most one ordered bus transaction and an
L2 MSHR holds its line and its victim line until their bursts are done. The master holds
``axi_rready_o`` or ``axi_bready_o`` low for at most three cycles in a row, and only while an AXI
error waits for the error log.

APB4 register slave
-------------------

============================================ === ===== ======== ================================
port                                         dir width in reset meaning
============================================ === ===== ======== ================================
``apb_psel_i``, ``apb_penable_i``            in  1     ignored  APB4 control
``apb_pwrite_i``                             in  1     ignored  APB4 control
``apb_paddr_i``                              in  12    ignored  byte offset in the 4 KiB window
``apb_pwdata_i``, ``apb_pstrb_i``            in  32, 4 ignored  write data and byte strobes
``apb_pprot_i``                              in  3     ignored  ignored
``apb_prdata_o``                             out 32    0        read data in the access cycle of
                                                                a read, zero otherwise and for
                                                                an unmapped offset
``apb_pready_o``                             out 1     0        high except in reset and during
                                                                the L2 tag sweep
``apb_pslverr_o``                            out 1     0        refused access, in the access
                                                                cycle
============================================ === ===== ======== ================================

While ``apb_pready_o`` is high, a transfer completes in its first access cycle, and
``apb_prdata_o`` and ``apb_pslverr_o`` are valid in that cycle only. While it is low, you must hold
the transfer as APB4 requires.

Register map
------------

Every register is 32 bits wide at a word-aligned offset. ``sw/tsd_regs.h`` gives every offset,
field, access type and reset value below. Its ``TSD_REGS_TABLE`` lists the fixed registers for a
test to walk, ``TSD_LOG_TABLE`` the registers of one log block, and ``tsd_log_present`` says which
logs the build has.

====== ===========================================================================================
access meaning
====== ===========================================================================================
RO     read only. A write is ignored and ends without ``PSLVERR``
RW     read and write
W1C    read, and writing one to a bit clears it
W1S    reads as zero, and writing one starts an action
WC     read, and a write clears the field when any byte of the field has its strobe set,
       whatever the data
====== ===========================================================================================

Writes change only bytes whose ``PSTRB`` bit is set, and W1C, W1S and WC act only through such
bytes. Bits not named are reserved, read as zero and ignore writes.

``PSLVERR`` is asserted, and the access has no other effect and reads as zero, in exactly these
cases:

* the offset is not word aligned or names no register;
* the offset is in the log of a source that the build does not have (an L1 with a core number of
  ``NumCores`` or more, or an L2 bank in the bus-only build);
* a write to ``INJ_CTRL`` sets ``ARM`` while an injection is armed, or with a ``TARGET`` that is
  not an L1 or L2 bank of the build;
* a write to ``MAINT_CTRL``, ``MAINT_ADDR_LO`` or ``MAINT_ADDR_HI`` while ``MAINT_STATUS.BUSY`` is
  one;
* a write to ``MAINT_CTRL`` sets ``START`` with ``OP`` 3, or with a ``SCOPE`` and ``TARGET`` that
  name a cache the build does not have.

Identification, configuration and interrupt summary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ===================== ============ ========== ===========================================
offset name                  access       reset      fields
====== ===================== ============ ========== ===========================================
0x000  ``ID``                RO           0x5453444C "TSDL"
0x004  ``VERSION``           RO           0x00010000 ``MAJOR`` [31:16], ``MINOR`` [15:0]
0x008  ``HWCFG``             RO           build      ``CORES`` [3:0], ``THREADS`` [7:4] (4),
                                                     ``L2`` [8]. 0x048 for eight cores,
                                                     bus-only
0x010  ``LRSC_WINDOW``       RW           0x00000080 ``CYCLES`` [15:0], forward-progress window.
                                                     With 0 no window opens, an LR still sets
                                                     its reservation, and an SC has no
                                                     guarantee of success
0x020  ``ERR_STATUS``        W1C          0          one bit per interrupt class [7:0]
0x024  ``ERR_IRQ_EN``        RW           0          enable per class [7:0]
0x028  ``ERR_COUNT``         WC           0          errors of every source, saturating at
                                                     0xFFFFFFFF
0x030  ``ERR_FIRST_INFO``    RO, [31] W1C 0          ``KIND`` [2:0], ``SRC`` [11:8],
                                                     ``VALID`` [31]
0x034  ``ERR_FIRST_ADDR_LO`` RO           0          address [31:0] of the first error of any
                                                     source
0x038  ``ERR_FIRST_ADDR_HI`` RO           0          address [39:32] in [7:0]
====== ===================== ============ ========== ===========================================

Interrupt classes are the bits of ``ERR_STATUS`` and ``ERR_IRQ_EN``. Classes 0 to 6 are the error
kinds (``err_kind_e``), which ``KIND`` fields use as well.

=== ================= ======================================================================
bit class             set by
=== ================= ======================================================================
0   ``AXI_RD_SLVERR`` an SLVERR on an AXI read burst
1   ``AXI_RD_DECERR`` a DECERR on an AXI read burst
2   ``AXI_WR_SLVERR`` an SLVERR on an AXI write response
3   ``AXI_WR_DECERR`` a DECERR on an AXI write response
4   ``ECC_CORR``      a correctable ECC error in an L1 or L2 data array
5   ``ECC_UNCORR``    an uncorrectable ECC error, a poisoned word included
6   ``STORE_DROP``    an acknowledged store dropped because its fill failed
7   ``MAINT_DONE``    the end of a maintenance operation (the same bit as
                      ``MAINT_STATUS.DONE``, so writing one to either clears both)
=== ================= ======================================================================

``irq_o`` is a level, high while any bit of ``ERR_STATUS`` with its enable set is one. It follows
``ERR_STATUS`` and ``ERR_IRQ_EN`` one cycle later. You clear it by writing one to the pending bits
or by clearing their enables.

Error logs
~~~~~~~~~~

Every error has one source, whose number is used in ``SRC`` fields, in the log offsets and in
``INJ_CTRL.TARGET``: 0 to 7 for the L1 of that core, 8 for the AXI port (``ErrSrcAxi``), and 9 to
12 for L2 banks 0 to 3 in the L2 build (``ErrSrcL2Base``). Source ``s`` has four registers at
``0x400 + 0x20 * s``, so the 13 blocks fill 0x400 to 0x59F. Offsets 0x10 to 0x1C of each block are
reserved and answer ``PSLVERR``.

====== ================ ================ ===== ===================================================
offset name             access           reset fields
====== ================ ================ ===== ===================================================
+0x00  ``LOG_INFO``     RO, [31:30] W1C  0     ``KIND`` [2:0], ``ORIGIN`` [5:4], ``SYNDROME``
                                               [15:8], ``OVERFLOW`` [30], ``VALID`` [31]
+0x04  ``LOG_ADDR_LO``  RO               0     address [31:0] of the first error
+0x08  ``LOG_ADDR_HI``  RO               0     address [39:32] in [7:0]
+0x0C  ``LOG_COUNT``    WC per field     0     ``CORR`` [15:0], ``UNCORR`` [31:16], each
                                               saturating at 0xFFFF
====== ================ ================ ===== ===================================================

``CORR`` counts errors of kind ``ECC_CORR`` and ``UNCORR`` every other kind, also while ``VALID``
is set. The capture (``KIND``, ``ORIGIN``, ``SYNDROME`` and the address) takes the first error
while ``VALID`` is zero and sets ``VALID``. An error that finds ``VALID`` set is counted, not
captured, and sets ``OVERFLOW``. ``OVERFLOW`` is also set when a source had to drop errors before
they reached the log (specification, "Register block"), and dropped errors are not counted. Writing
one to ``VALID`` clears ``VALID``, ``OVERFLOW`` and the captured fields. Writing one to
``OVERFLOW`` clears only ``OVERFLOW``.

``SYNDROME`` holds the 8-bit SECDED syndrome of an ECC error (0xFF for a word stored poisoned), the
AXI ``RRESP`` or ``BRESP`` in [9:8] for an AXI error, and zero for a dropped store. The address is
that of the 64-bit word for an ECC error or a dropped store, and of the line for an AXI error.

===== ========== ==============================================================================
value ``ORIGIN`` path that found the error
===== ========== ==============================================================================
0     ``PIPE``   an L1 pipeline read (load, partial store, AMO) or an L2 read that answers a
                 request
1     ``COPY``   a read that moves a line out: an L1 copy-out or supply, an L2 victim or
                 cleaning read, a maintenance read
2     ``MEM``    a memory response: an AXI read or write response, or a failed fill
===== ========== ==============================================================================

Errors reach the registers one cycle after they are seen. A new error wins over a W1C of its bit in
the same cycle, an error in the cycle of a write that clears ``VALID`` is captured after the clear
(after a clear of ``OVERFLOW`` alone it sets ``OVERFLOW`` again), and a write that clears
``ERR_COUNT`` or a ``LOG_COUNT`` field keeps the errors of its own cycle. ``ERR_FIRST_INFO`` and
the two ``ERR_FIRST_ADDR`` registers work as a log capture without ``OVERFLOW``, and take the
lowest source number when several report in one cycle.

To handle an error interrupt, set the classes you want in ``ERR_IRQ_EN`` and, when ``irq_o`` rises:

#. Read ``ERR_STATUS``, and ``ERR_FIRST_INFO`` with its address for the first error of any source
   since the summary was rearmed.
#. Read the log of every source the build has. For a log whose ``VALID`` is one, read
   ``LOG_ADDR_LO``, ``LOG_ADDR_HI`` and ``LOG_COUNT``. The capture does not change while ``VALID``
   is one, so these reads belong to the captured error.
#. Write ``LOG_INFO`` with bit 31 set to rearm each log you read. If you keep the counts in
   software, clear ``LOG_COUNT`` with all four strobes set. An error that arrives between the read
   and the clear is lost from the count.
#. Write ``ERR_FIRST_INFO`` with bit 31 set, then write the handled classes to ``ERR_STATUS``.
   ``irq_o`` falls one cycle after the bits clear unless another enabled class is set.

Only the logs show corrected errors, errors found by copy-outs, supplies and maintenance reads, and
AXI errors on victim writes. A dropped store reaches its thread only as the sticky store error of
its next fence or rl operation, so its address is only in the log.

Error injection
~~~~~~~~~~~~~~~

====== ================ ============ ===== =======================================================
offset name             access       reset fields
====== ================ ============ ===== =======================================================
0x600  ``INJ_CTRL``     RW           0     ``TARGET`` [3:0], ``WORD`` [6:4], ``DOUBLE`` [7],
                                           ``BIT0`` [14:8], ``BIT1`` [22:16], ``ARM`` [31]
0x604  ``INJ_STATUS``   RO, [31] W1C 0     ``SET`` [7:0], ``WAY`` [11:8], ``TARGET`` [19:16],
                                           ``FIRED`` [31]
====== ================ ============ ===== =======================================================

Setting ``ARM`` arms a one-shot flip of codeword bit ``BIT0``, and of ``BIT1`` as well when
``DOUBLE`` is one, in the next data-array write of source ``TARGET`` that writes 64-bit word
``WORD`` of a line. In an L1, ``WORD`` [2] selects the data bank (address bit 5), so the flip lands
in the next row write of that bank, whatever line it belongs to (a fill, a store, an AMO or the
write-back of a corrected word). Codeword bits 0 to 63 are data and 64 to 71 check bits. A position
of 72 or more flips nothing, and ``BIT0`` equal to ``BIT1`` flips one bit.

When the flip is written, ``INJ_STATUS`` records the set, way and target and sets ``FIRED``, and
``ARM`` returns to zero within 3 cycles. For an L2 bank the set is the hashed set index
(specification, "Shared L2"). A write that clears ``ARM`` disarms an injection that has not fired.
Write the other fields while ``ARM`` is zero. A write whose byte-3 strobe is low keeps ``ARM``, so
such a write while armed changes the armed injection. Arming does not clear ``FIRED``. A done pulse
wins over a write of ``INJ_CTRL`` in the same cycle, so ``ARM`` clears and a write that sets
``ARM`` then ends with ``PSLVERR``.

Maintenance engine
~~~~~~~~~~~~~~~~~~

====== =================== ============ ===== ==================================================
offset name                access       reset fields
====== =================== ============ ===== ==================================================
0x700  ``MAINT_CTRL``      RW, [31] W1S 0     ``OP`` [1:0], ``SCOPE`` [5:4], ``TARGET``
                                              [11:8], ``START`` [31]
0x704  ``MAINT_ADDR_LO``   RW           0     line address [31:6], [5:0] read as zero
0x708  ``MAINT_ADDR_HI``   RW           0     line address [39:32] in [7:0]
0x70C  ``MAINT_STATUS``    RO, [1] W1C  0     ``BUSY`` [0], ``DONE`` [1]
====== =================== ============ ===== ==================================================

========= ===== ===============================================================================
field     value meaning
========= ===== ===============================================================================
``OP``    0     ``INVALIDATE``: lines go to I and dirty data is discarded
\         1     ``CLEAN``: dirty data is written to memory and lines stay valid and clean
\         2     ``FLUSH``: dirty data is written to memory and lines go to I
``SCOPE`` 0     ``L1``: every line of the L1 of core ``TARGET``
\         1     ``L2``: every line of the L2 (L2 build)
\         2     ``LINE``: the line at ``MAINT_ADDR``, through the L1 of core ``TARGET``
\         3     ``ALL``: every L1, then the L2 in the L2 build
========= ===== ===============================================================================

Writing ``START`` starts the operation with ``OP``, ``SCOPE`` and ``TARGET`` as the write leaves
them (a byte whose strobe is low supplies its stored fields) and sets ``BUSY`` in the next cycle.
When the operation finishes, ``BUSY`` falls and ``DONE`` and ``ERR_STATUS.MAINT_DONE`` are set in
the same cycle. A new ``START`` does not clear ``DONE``. The engine has no time-out, and
``MAINT_STATUS`` reports no errors. Errors the operation finds are logged like any other (origin
``COPY`` for its reads, the AXI port for its writes). The behaviour of each operation and its
outcome under core traffic are in the specification's "Maintenance" section.

To run an operation:

#. Wait until ``BUSY`` is zero, and clear ``DONE`` if it is one.
#. For ``SCOPE`` LINE, write ``MAINT_ADDR_LO`` and ``MAINT_ADDR_HI``.
#. For ``CLEAN`` or ``FLUSH`` of whole caches, quiesce the other cores (below).
#. Write ``MAINT_CTRL`` with ``OP``, ``SCOPE``, ``TARGET`` and ``START`` and all four strobes set.
   ``PSLVERR`` tells you the operation was refused.
#. Wait for ``DONE`` by polling or through class 7 and ``irq_o``, then clear ``DONE``. Read the
   error logs if you need the errors the operation found.

``INVALIDATE`` discards dirty data. Use ``FLUSH`` where the data must reach memory.

Each L1 walks its own lines, and the walks of different L1s do not see each other. A dirty line
that moves by a cache-to-cache transfer during the operation, from an L1 whose walk has not reached
it into one whose walk has passed it, is cleaned by neither walk, for ``SCOPE`` L1 and ALL, with or
without the L2. Before you start ``CLEAN`` or ``FLUSH`` of whole caches and rely on memory
afterwards, you must therefore stop the stores of every other core and let it complete a fence, and
the core that writes ``START`` completes a fence first as well. Without this, memory after ``DONE``
is at least as new as the last store before ``START`` only for lines whose dirty data stayed in one
L1. ``SCOPE`` LINE and the CBOs are coherent and need no quiet system.

Internally the register block drives a ``maint_req_t`` (``start``, ``op``, ``one_line``, ``line``)
into every L1 (``regs_l1_maint_i``) and every L2 bank. ``start`` is a one-cycle pulse, and each
share answers with a one-cycle done pulse (``l1_regs_maint_done_o``, ``bank_regs_maint_done_o``). A
share is started again only after its done pulse. A write to ``LRSC_WINDOW`` takes effect for
windows opened from the next cycle.

Internal bus interface
----------------------

The bus between the L1s, the fabric and the memory side is internal to ``tsd_top``. You see it only
through bound monitors, and its cycle names (A1, A2, T to T+4) are used in "Where requests meet".
The fabric connects L1 agents 0 to ``NumCores`` - 1 and the memory side (agent ``MemAgent`` = 8). A
requester names its entry in ``src_tag``: MSHR ``m`` is ``SrcTagMshrBase + m`` (0 to 7) and victim
entry ``v`` is ``SrcTagWbBase + v`` (8 to 11).

================ ============================ =====================================================
type             fields                       meaning
================ ============================ =====================================================
``bus_req_t``    valid, cmd, line, src_tag,   an agent's request, held until the grant. It may
                 victim_valid, victim_line    change or drop before the grant, and the agent
                                              kills an unwanted grant itself at T+3. A miss
                                              that evicted a clean line carries it as its
                                              clean-eviction notice
``bus_snoop_t``  valid, tid, src, src_tag,    the broadcast in cycle T, which is the grant of
                 cmd, line                    agent ``src``
``bus_sresp_t``  valid, tid, shared, owner,   every agent's answer at T+3, the requester's
                 kill, snarf                  included. Snarf marks an L1 that takes this
                                              ReadShared's response as its fill if it commits
``bus_commit_t`` valid, killed, tid, src,     the commit or kill at T+4. Shared and owner are
                 src_tag, cmd, line, shared,  ORed over every agent but the requester, and the
                 owner, snarf, victim_valid,  requester's owner counts for CleanShared and
                 victim_line                  CleanInvalid. ``snarf`` has the snarf answer of
                                              every L1 but the requester, and the victim fields
                                              repeat the request's notice. Only the memory side
                                              reads these three
``bus_beat_t``   valid, tid, beat, err,       a response-channel beat. Beat 0 carries line bytes
                 poison, data                 0 to 31, ``poison`` one bit per 64-bit word, ``err``
                                              the read error of the whole line
``bus_cmpl_t``   valid, dst, src_tag, err     the memory side's acknowledgment of written data
================ ============================ =====================================================

========= ===========================================================================================
cycle     event
========= ===========================================================================================
A1        The fabric registers each request and its match against the lines at T to T+2 and the
          other requests.
A2        One winner: a memory-side BackInvalidate, else the oldest aged requester, else round
          robin. A request matching a line in the window or the line granted in the previous cycle
          is masked, and so is an L1 granted in the previous cycle. No grant without a free ID.
T         ``bus_snoop_t`` to every agent, ID taken.
T+1, T+2  Every agent looks the line up and latches its kill conditions ("Coherence protocol").
T+3       Every agent drives ``bus_sresp_t``.
T+4       ``bus_commit_t``, killed if any agent answered kill or the fabric's line order kills it.
          A killed transaction frees its ID and its requester ages. A committed transaction
          that moves no data frees its ID.
T+5 on    The data source presents beat 0 and holds it until taken. Beat 1 follows in the cycle
          after beat 0 is taken. A taken beat appears on the beat broadcast one cycle later, and
          the ID frees in the cycle the last beat is broadcast.
later     For WriteBack and CBO data, ``bus_cmpl_t`` to the requester after the data is written
          (after BRESP in the bus-only build).
========= ===========================================================================================

The data source is the agent that answered owner, else the memory side. For a WriteBack it is the
requester, and for CBO data the owner, with the memory side as receiver. Every receiver takes both
beats in any cycle, because it reserves space before the commit. A freed ID can be granted again
two cycles later.

The memory side shows two requests, ``mem_bus_req_i`` (head) and ``mem_bus_next_i`` (next). Next is
valid only with a head, and both are held unchanged until the head's grant is seen. In the next
cycle the former next becomes the head. A new request may enter as next whenever next is empty. The
fabric can grant next in the cycle in which the head's grant is seen, so the memory side is granted
at most twice in a row. A memory side without a queue ties ``mem_bus_next_i`` to zero.

L2 bank interface
-----------------

In the L2 build the memory-side agent is ``tsd_l2``, and each of its four banks (``tsd_l2_bank``,
parameter ``BankId`` 0 to 3) sees the bus as an agent does. The bank's ports are listed so that a
bank can be tested alone. Types are those of ``rtl/tsd_pkg.sv`` and ``rtl/l2/tsd_l2_pkg.sv``. A
port held until its ready keeps its value while ready is low.

================================ === ==================================================================
port                             dir meaning
================================ === ==================================================================
``clk_i``, ``rst_ni``            in  clock and the synchronized reset
``bus_bank_snoop_i``             in  every broadcast (``bus_snoop_t``), at T
``bank_bus_sresp_o``             out the answer to every broadcast (``bus_sresp_t``) at T+3: kill for
                                     the bank's own lines only, shared and owner always 0
``bus_bank_commit_i``            in  every commit or kill (``bus_commit_t``), at T+4
``bank_bus_req_o``               out a BackInvalidate (``bus_req_t``) with the MSHR number as
                                     ``src_tag``, held until ready, then awaiting its commit or kill
``bus_bank_req_ready_i``         in  its ready
``bank_bus_beat_o``              out a response-channel beat (``bus_beat_t``), held until ready. Beat
                                     1 comes in the cycle after beat 0 is taken
``bus_bank_beat_ready_i``        in  its ready
``bus_bank_beat_i``              in  the beat broadcast
``bank_bus_cmpl_o``              out a completion (``bus_cmpl_t``), held until ready
``bus_bank_cmpl_ready_i``        in  its ready
``bank_mem_rd_o``                out an AXI read of one line (``l2_rd_req_t``), held until ready
``mem_bank_rd_ready_i``          in  its ready
``mem_bank_rd_i``                in  read data of the bank's IDs (``l2_rd_beat_t``), taken in any
                                     cycle
``bank_mem_wr_o``                out a write beat (``l2_wr_beat_t``), held until ready. Beat 0 comes
                                     first with the address, beat 1 of the same ID before any other
                                     line
``mem_bank_wr_ready_i``          in  its ready
``mem_bank_wrsp_i``              in  write response of the bank's IDs (``l2_wr_rsp_t``), taken in
                                     any cycle
``bank_regs_err_o``              out an ECC error event (``err_event_t``), at most one a cycle, source
                                     ``ErrSrcL2Base + BankId``
``regs_bank_inj_i``              in  injection control (``inj_ctrl_t``)
``bank_regs_inj_done_o``         out injection done pulse (``inj_done_t``)
``regs_bank_maint_i``            in  maintenance start (``maint_req_t``). The bank ignores
                                     ``one_line`` starts
``bank_regs_maint_done_o``       out maintenance done, once the walk and every write it started have
                                     finished
``bank_top_sweep_o``             out high from reset until the tag sweep has written its last set
================================ === ==================================================================

==================== ========================================= =====================================
L2 type              fields                                    meaning
==================== ========================================= =====================================
``l2_rd_req_t``      valid, id (5), line (34)                  read of a line, ID ``8 * BankId + m``
``l2_rd_beat_t``     valid, id, beat, resp (2), poison (4),    one read beat with RRESP and RUSER.
                     data (256)                                Beats of one ID come in order
``l2_wr_beat_t``     valid, id, line, beat, poison (4),        one write beat, ``poison`` to WUSER
                     data (256)
``l2_wr_rsp_t``      valid, id, resp (2)                       one write response with its BRESP
==================== ========================================= =====================================

``tsd_l2`` ORs the banks' kill bits into ``mem_bus_sresp_o``, queues their BackInvalidates for the
fabric, passes beats and completions on round robin, routes read data and write responses to the
bank named by ID bits 4 and 3, logs AXI errors as source 8, and drives ``l2_top_sweep_o`` while any
bank sweeps. A read beat reaches its bank in the cycle after its R handshake with its own RRESP and
RUSER, so a bank can see beat 0 without an error and beat 1 with one. The bank's MSHR gathers the
line's error over both beats.

Perform-event record
--------------------

Each L1 drives ``l1_perf_o``, an array of ``PerfSlots`` (4) ``perf_event_t``. The top leaves it
unconnected and the testbench's monitors read it. An event is emitted in the cycle the operation
performs.

=============== ==================================================================================
kind            event
=============== ==================================================================================
``PERF_LOAD``   a load binds its value (array, line buffer or forwarding). ``rdata`` is the
                returned word, ``be`` the request's bytes. A poisoned load is recorded, an errored
                one is not
``PERF_STORE``  a store-buffer entry is written into a line held E or M, or merged into an MSHR's
                line buffer at its install. ``wdata`` and ``be`` are the bytes written
``PERF_AMO``    an AMO writes its result. ``rdata`` is the old word, ``wdata`` the new one
``PERF_LR``     an LR binds its value, as a load
``PERF_SC``     a successful SC writes. A failed SC has no event
``PERF_ZERO``   a cbo.zero zeroes its line. ``addr`` is the line's first word
=============== ==================================================================================

``src`` is ``PERF_SRC_ARRAY`` for the data array, ``PERF_SRC_LBUF`` for the line buffer of the MSHR
named by ``mshr`` (zero otherwise), and ``PERF_SRC_FORWARD`` for a load that took at least one byte
from the store buffer. ``addr`` is the word address (physical address bits 39 to 3), and ``thread``
and ``tag`` are the request's. Slots 0 and 1 hold events of the MSHR line buffers (slot 1 only for
an atomic served from one), slot 2 a load of S3 or an atomic run from the pipeline, and slot 3 a
store of S3. Events of one cycle are ordered by slot and come after every commit of that cycle or
earlier. The witness order is the commit order merged with each L1's event order.

Where requests meet
-------------------

The tables give the outcome where requests meet on one address or resource, or state that the order
is free. A free order still keeps the witness order of the specification's "Ordering" section, so
every load returns the latest store to its bytes in that order.

One thread
~~~~~~~~~~

============================================ ======================================================
meeting                                      outcome
============================================ ======================================================
two requests to one line                     responses and performs in request order
two requests to different lines              order free, except across a fence, an aq or rl
                                             operation and the waits of the specification's
                                             "Ordering" section
atomic or CBO, older request to its line     the atomic or CBO waits for that response
LR or SC, older atomic or CBO to any line    the LR or SC waits for that response
atomic or CBO, older store-buffer entry      the atomic or CBO waits until the entry has performed
SC and the thread's reservation              one reservation per thread, on the 64-byte line of
                                             its last LR. An SC to any word of that line can
                                             succeed while it stands, and an SC to another line
                                             fails (answers 1) without a bus request
rl operation and the sticky store error      answers ``RSP_ERROR`` and still performs its own
                                             access, with its data as for ``RSP_OKAY``
============================================ ======================================================

Threads of one core
~~~~~~~~~~~~~~~~~~~

============================================ ======================================================
meeting                                      outcome
============================================ ======================================================
load and store of two threads to one word    order free. The load returns the value before or
                                             after the store
stores of two threads to one word            in store-buffer drain order, free between threads
load merged beside another thread's writes   targets are served in arrival order, so the load
                                             sees the store and AMO targets ahead of it only
LR/SC of two threads on one line             both LRs may set a reservation. While one thread's
                                             window is open, the other thread's SC, stores, AMOs
                                             and CBOs to the line replay. The window's SC
                                             succeeds inside the window, and its write ends the
                                             other reservation, so that thread's SC fails
window and a local write to its line         the write waits until the window closes
AMO and a pass to another word of its row    the pass waits until the AMO's row write lands
atomic or CBO and an MSHR on its line        waits for the MSHR's install, never joins it
CBO or miss and a victim entry of its line   waits until the entry is freed
snoop and processor state writes, one line   the snoop's change first, the pass replays
fill and processor state writes, one line    the pass first, the fill writes later
the response port                            the atomic write stage or S3 first (never both), then
                                             a line-buffer response that has waited 8 cycles,
                                             then local responses (acknowledgments, errors,
                                             fences), then line-buffer responses
============================================ ======================================================

Cores on the bus
~~~~~~~~~~~~~~~~

============================================ ======================================================
meeting                                      outcome
============================================ ======================================================
two cores, one line, one cycle               one is granted (A2 priority). The other is masked
                                             while the first is in the window, killed while the
                                             first is ordered and not installed, and retried
                                             aged. The commit order is the witness order
two cores, LR/SC on one line                 which core holds the line first is free. Its LR opens
                                             a window, and the other core's request is killed at
                                             T+3 and retried until the window closes, then
                                             commits and ends the reservation. An LR/SC pair whose
                                             SC follows the LR inside the window with no request
                                             of the thread between them succeeds, within the
                                             livelock bound of the specification's "Atomics unit"
window and another agent's transaction       killed at T+3 and retried. No new window opens on the
                                             line until it has committed
CBO and another thread's or core's store     order free, divided by the CBO's commit. When a
                                             cbo.clean or cbo.flush responds, memory holds every
                                             store that performed before the commit. A cbo.inval
                                             discards such a store unless it was written back
                                             first. A later store fetches the line again where the
                                             CBO removed it
cbo.clean or cbo.flush, own dirty copy       the copy goes to memory at the commit, and the CBO
                                             answers after the acknowledgment. After a cbo.clean
                                             the line stays valid and clean, E when no other cache
                                             answered shared, else S, and is not written again
                                             until a new store
reservation and a local cbo.flush or inval   the commit of a cbo.flush or cbo.inval from this core
                                             clears every reservation on the line in this L1,
                                             the CBO's own thread included, so a following SC
                                             fails and writes nothing. A cbo.clean keeps the
                                             reservation
commit and install of an MSHR on its line    cannot happen: the MSHR kills until its install
two transactions to one line in the window   cannot happen: A2 masks the second
L1 request, another L1's older record        killed by the fabric at T+3 when another L1 holds an
                                             older line-order record on its line, and its L1
                                             takes a record behind when it holds none. WriteBacks and
                                             memory-side requests are never killed by the order
second supply while the supply entry is busy the second transaction is killed and retried
beat sources presenting in one cycle         round robin among beat-0 sources. Beat 1 follows its
                                             beat 0 in the next cycle
all 64 IDs busy                              no grant until one frees
memory side without a free slot              it kills the transaction at T+3
BackInvalidate and an L1 request             the BackInvalidate wins, also as the memory side's
                                             next request in the cycle after its head's grant. On
                                             the line just granted neither is granted
============================================ ======================================================

Errors, maintenance and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================ ======================================================
meeting                                      outcome
============================================ ======================================================
fill error, targets of several threads       every MSHR that takes the beats, snarfers included,
                                             fails as a whole. Each load, AMO, LR, SC and CBO
                                             target answers ``RSP_ERROR``. Each store target is
                                             dropped, ``STORE_DROP`` is logged with its address
                                             and its thread's sticky error is set. Nothing is
                                             installed, so the next access reads memory again.
                                             Source 8 logs the AXI error once
error and a W1C of its status bit            the bit stays set
error and a clear of its log or a count      captured and counted after the clear
error while the log's capture is full        counted, not captured, ``OVERFLOW`` set
maintenance pass and core request, one line  order free. The request sees the line before the pass
                                             or as the pass leaves it
walk pass and core passes, no free MSHR      the MSHR goes to the oldest refused pass. The walk
                                             waits behind at most 24 others
armed injection and data-array writes        the first write containing the chosen word. An L2
                                             bank flips the first in its pipeline order
reset and any request, transfer or operation the reset wins. No request accepted before it
                                             responds, and an operation started in the same
                                             cycle does not run
============================================ ======================================================

L2 build
~~~~~~~~

============================================ ======================================================
meeting                                      outcome
============================================ ======================================================
request to a line an L2 MSHR holds           killed at T+3 and retried, while the line is filled,
                                             evicted, written or cleaned
request needing a busy L2 MSHR or hit queue  killed at T+3 and retried
cbo.clean or cbo.flush, line dirty in the L2 killed while the L2 writes the line to memory, then
                                             committed on a retry
BackInvalidate, line in transition in an L1  killed by that L1 and issued again, winning
                                             arbitration each time
two L2 misses in one set                     each takes its own victim way. A way held by an MSHR
                                             is never a victim
============================================ ======================================================

