Fulvetta-NPU interface specification
=====================================

Fulvetta-NPU is a tensor-network training accelerator. Host software writes
64-byte commands into a ring in DRAM and starts the block through its APB4
registers. The block fetches the commands over its AXI4 manager, moves
tensors between DRAM and its 1 MiB unified memory, contracts BF16 tensors in
32 engines of 4 x 4 multiply-accumulators with FP32 accumulation, and writes
results back as BF16 or FP32. This document is what a verification engineer
needs: the ports, the registers, the command formats, the numerics and the
ordering rules. The structure behind them is described in the architecture
document.

Every number in this document is for the full build (``NUM_ENGINES`` = 32)
unless a parameter is named.

Parameters
----------

=================== ======= ==================================================
Parameter           Default Meaning
=================== ======= ==================================================
``NUM_ENGINES``     32      Contraction engines, a power of two from 2 to 32.
                            The layout build uses 4.
``LANES``           128     Derived, ``4 * NUM_ENGINES``. Lanes of each
                            distribution network and of the reduction network.
``UMEM_BANKS``      32      Derived, ``NUM_ENGINES``.
``ACC_BANKS``       16      Derived, ``LANES / 8``.
``UMEM_BANK_WORDS`` 2048    Words of 128 bits in each unified-memory bank.
``ACC_ROWS``        512     Rows of the accumulation memory.
``VPU_LANES``       32      Lanes of the vector unit: 8, 16 or 32. The
                            layout build uses 8. Any other value stops
                            elaboration.
=================== ======= ==================================================

The unified memory holds ``UMEM_BANKS * UMEM_BANK_WORDS`` words of 16 bytes
(1 MiB at full size). Word addresses are 16 bits wide in every build. In a
smaller build the addresses above the memory alias onto it (the upper address
bits are ignored).

Ports
-----

There is one clock and one reset. ``i_rst_n`` is synchronous and active low,
and it is also PRESETn of the APB port and ARESETn of the AXI port.

=============== ===== ===== =====================================================
Port            Dir   Width Description
=============== ===== ===== =====================================================
``i_clk``       in    1     Clock, 360 MHz in the reference flow.
``i_rst_n``     in    1     Synchronous reset, active low.
``i_psel``      in    1     APB4 select.
``i_penable``   in    1     APB4 enable.
``i_pwrite``    in    1     APB4 write.
``i_paddr``     in    12    APB4 byte address. Bits [1:0] are ignored.
``i_pwdata``    in    32    APB4 write data.
``i_pstrb``     in    4     APB4 write strobes. Must be all ones, see below.
``i_pprot``     in    3     APB4 protection. Ignored.
``o_prdata``    out   32    APB4 read data.
``o_pready``    out   1     APB4 ready.
``o_pslverr``   out   1     APB4 error response.
``o_irq``       out   1     Level interrupt, high while any enabled cause is set.
``o_awid``      out   4     AXI write address ID, always 0.
``o_awaddr``    out   40    AXI write address.
``o_awlen``     out   8     Beats minus one, at most 31.
``o_awsize``    out   3     Always 5 (32 bytes).
``o_awburst``   out   2     Always INCR.
``o_awcache``   out   4     Always 0011 (normal, non-cacheable, bufferable).
``o_awprot``    out   3     Always 000.
``o_awvalid``   out   1
``i_awready``   in    1
``o_wdata``     out   256
``o_wstrb``     out   32    Exact byte strobes.
``o_wlast``     out   1
``o_wvalid``    out   1
``i_wready``    in    1
``i_bid``       in    4
``i_bresp``     in    2
``i_bvalid``    in    1
``o_bready``    out   1
``o_arid``      out   4     One ID per outstanding read burst.
``o_araddr``    out   40
``o_arlen``     out   8     Beats minus one, at most 15.
``o_arsize``    out   3     Always 5.
``o_arburst``   out   2     Always INCR.
``o_arcache``   out   4     Always 0011.
``o_arprot``    out   3     Always 000.
``o_arvalid``   out   1
``i_arready``   in    1
``i_rid``       in    4
``i_rdata``     in    256
``i_rresp``     in    2
``i_rlast``     in    1
``i_rvalid``    in    1
``o_rready``    out   1
=============== ===== ===== =====================================================

AXI rules that hold at all times:

* At most 16 read bursts are outstanding, each on its own ID, and a read ID is
  reused only after the last beat of its previous burst has been accepted.
  Read data may return out of order across IDs.
* At most 8 write bursts are outstanding, all on ID 0. Write data follows the
  address order, and a write burst's data may start before its address is
  accepted.
* No burst crosses a 4 KiB boundary. Addresses of bursts are aligned to 32
  bytes, and strobes select the bytes. A DMA burst never crosses a 512-byte
  boundary (reads) or a 1 KiB boundary (writes), see Bursts under
  DMA_LOAD and DMA_STORE. Command fetches keep only the 4 KiB rule (see The
  ring), so a fetch of several commands may cross a 512-byte boundary.
* Every W beat of a DMA store has its strobes set for exactly the bytes of
  the command's rows that it holds. Only beats sent after an abort differ
  (see Errors and abort).
* A response with an ID that has no outstanding burst is a protocol error of
  the interconnect. The block's assertions flag it, and its behaviour is then
  undefined.
* ``o_rready`` and ``o_bready`` may be held low for a while, but every
  response is eventually accepted.

APB rules: the completer has no wait states. ``o_pready`` is high in every
access phase, and read data and ``o_pslverr`` are valid in that phase. The
read data is the register's value in the setup phase, the cycle before the
access phase.
``i_pstrb`` must be all ones on a write. A write with any strobe low is
refused with PSLVERR and changes nothing.

Reset
-----

The block has one clock domain, so a reset is always a reset of the whole
block. While ``i_rst_n`` is low:

* ``o_pready``, ``o_pslverr``, ``o_irq``, ``o_arvalid``, ``o_awvalid``,
  ``o_wvalid``, ``o_rready`` and ``o_bready`` are low.
* Every control register and counter returns to its reset value and every
  queue empties. The contents of the unified memory, the accumulation memory
  and the DMA landing buffer are not reset.

The interconnect and the memory behind the AXI port drop their in-flight
transactions in the same reset, because ``i_rst_n`` is their ARESETn. In the
first cycle with ``i_rst_n`` high, an APB access is served normally and the
block may present an AXI request (for example a command fetch if software
enables it in that cycle's access, one cycle later).

Registers
---------

The registers are 32 bits wide at byte offsets in a 4 KiB space. An access to
an offset not listed, a write to a read-only register, or a refused write
answers with PSLVERR. A refused write changes nothing, and a read that answers
with PSLVERR returns zero.

====== ================= ====== ============ =========================================
Offset Name              Access Reset        Contents
====== ================= ====== ============ =========================================
0x000  ``ID``            RO     0x464E5055   Block identifier ("FNPU").
0x004  ``VERSION``       RO     0x00010000   Major [31:16], minor [15:0].
0x008  ``CTRL``          RW     0            [0] ENABLE, [1] ABORT, [2] COUNTER_CLEAR
                                             (write 1, reads 0).
0x00C  ``STATUS``        RO     0x00000001   [0] IDLE, [1] STOPPED, [2] ABORTING,
                                             [3] ABORT_DONE, [4] NAN_SEEN.
0x010  ``IRQ_STATUS``    W1C    0            [0] BARRIER, [1] ERROR, [2] NAN,
                                             [3] ABORT_DONE.
0x014  ``IRQ_ENABLE``    RW     0            Same bits as ``IRQ_STATUS``.
0x018  ``PREC``          RW     0            [1:0] ACT_PREC, [3:2] WGT_PREC,
                                             [5:4] GRAD_PREC, [7:6] ACCUM_PREC.
0x020  ``RING_BASE_LO``  RW     0            Ring base address [31:6]. Bits [5:0]
                                             read as zero.
0x024  ``RING_BASE_HI``  RW     0            Ring base address [39:32] in [7:0].
0x028  ``RING_SIZE``     RW     1            Ring slots, a power of two from 1 to
                                             65536.
0x02C  ``RING_HEAD``     RW     0            Index of the next command software will
                                             write (free-running).
0x030  ``RING_TAIL``     RW     0            Index of the next command the block will
                                             fetch (free-running).
0x040  ``ERR_CODE``      RO     0            [3:0] error code of the first error.
0x044  ``ERR_INDEX``     RO     0            Index of the failing command.
0x048  ``ERR_NEXT``      RO     0            Index of the first command that did not
                                             issue.
0x04C  ``NAN_INDEX``     RO     0            Index of the first command that
                                             reported a NaN.
0x050  ``BARRIER_INDEX`` RO     0            Index of the last completed barrier.
0x054  ``BARRIER_COUNT`` RO     0            Barriers completed since reset.
0x080  ``CYCLES_LO``     RO     0            Cycle counter, bits [31:0].
0x084  ``CYCLES_HI``     RO     0            Bits [63:32], see atomic reads.
0x088  ``MAC_BUSY_LO``   RO     0            Compute steps issued.
0x08C  ``MAC_BUSY_HI``   RO     0
0x090  ``CONFLICT_LO``   RO     0            Bank-conflict wait cycles.
0x094  ``CONFLICT_HI``   RO     0
0x098  ``DMA_STALL_LO``  RO     0            DMA-stall wait cycles.
0x09C  ``DMA_STALL_HI``  RO     0
====== ================= ====== ============ =========================================

Write rules:

* ``PREC`` is accepted only while ``STATUS.IDLE`` is 1, and refused
  otherwise. The register always shows the precision fields that the decoder
  currently applies, so a ``CONFIG`` command changes it too. A field value of
  11 is reserved, and a write containing it is refused.
* ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE`` and ``RING_TAIL`` are
  accepted only while ``CTRL.ENABLE`` is 0. ``RING_SIZE`` refuses a value
  that is not a power of two from 1 to 65536.
* ``RING_HEAD`` is accepted at any time.
* ``CTRL.ABORT`` can only be set while the block is enabled. A write with
  ABORT = 1 while ``CTRL.ENABLE`` is 0 before the write is accepted and leaves
  ABORT clear, so a write of ENABLE = 1 and ABORT = 1 to a disabled block
  enables it and does not abort.
  Writing ``CTRL`` with ABORT = 0 while an abort is in progress and
  ``STATUS.ABORT_DONE`` is 0 leaves ABORT set.

``STATUS.IDLE`` is 1 when no abort is in progress, the block holds no fetched
command that has not retired, no fetch is outstanding, and ``RING_TAIL``
equals ``RING_HEAD`` or ``CTRL.ENABLE`` is 0. It follows these conditions one
cycle later.

Atomic 64-bit reads: reading a ``*_LO`` register copies bits [63:32] of the
same counter, as they were in the same cycle, into a shadow register, and
reading the matching ``*_HI`` register returns the shadow. Software reads LO
and then HI. The counters count from reset and are cleared together by
``CTRL.COUNTER_CLEAR``. They read 0 in the cycle after the access phase of
the clearing write and count from there. ``CYCLES`` counts every cycle out of
reset. The other
three are defined under Counters.

The interrupt ``o_irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, registered. An
``IRQ_STATUS`` bit is set by its event and cleared by writing 1 to it. If the
event and the clearing write fall in the same cycle, the bit stays set.

The ring
--------

Command ``n`` (its index, a 32-bit free-running count) lies in slot
``n mod RING_SIZE`` at byte address ``RING_BASE + 64 * (n mod RING_SIZE)``.
Software writes commands at ``RING_HEAD`` and then advances ``RING_HEAD``.
While ``CTRL.ENABLE`` is 1 and ``RING_TAIL`` differs from ``RING_HEAD``, the
block fetches commands in index order, up to four in one read burst, never
past ``RING_HEAD``, the end of the ring or a 4 KiB boundary, and advances
``RING_TAIL`` when a command's data has arrived. A fetch that was requested
before ``CTRL.ENABLE`` was cleared may still be sent until ``STATUS.IDLE``
reads 1. A slot may be rewritten once
``RING_TAIL`` has passed it. Software must keep ``RING_HEAD - RING_TAIL``
(modulo 2^32) at most ``RING_SIZE``. The behaviour is undefined otherwise.

Every index that the block reports (``ERR_INDEX``, ``ERR_NEXT``,
``NAN_INDEX``, ``BARRIER_INDEX``) is the free-running count, so software can
tell one lap of the ring from the next. The low bits give the slot.

Command format
--------------

A command is 64 bytes, read as sixteen little-endian 32-bit words ``w0`` to
``w15``. Word ``w0`` holds the opcode in bits [3:0]. Unlisted bits are
reserved, should be written as zero and are ignored.

============== ====== =====================================================
Command        Opcode Effect
============== ====== =====================================================
``NOP``        0      Nothing. Retires at once.
``LOOP``       1      Loads one level of the loop nest of later contractions.
``PARAM``      2      Loads scalar parameters of later vector commands.
``CONFIG``     3      Loads the precision fields of later commands.
``CONTRACT``   4      One contraction over the loaded loop nest.
``DMA_LOAD``   5      4-D strided transfer from DRAM to the unified memory.
``DMA_STORE``  6      4-D strided transfer from the unified memory to DRAM.
``VECTOR``     7      One vector-unit operation over a 2-D shape.              
``BARRIER``    8      Waits until every earlier command has retired.
============== ====== =====================================================

Opcodes 9 to 15 are illegal.

Regions
~~~~~~~

``CONTRACT``, ``DMA_LOAD`` and ``DMA_STORE`` declare the memory they read and
write as regions. A region is two words:

============ ======== ===================================================
Word         Bits     Field
============ ======== ===================================================
low          [31:0]   base [31:0], a byte address in the region's space
high         [7:0]    base [39:32]
high         [29:8]   length in 16-byte granules
high         [31:30]  space: 0 none, 1 DRAM, 2 unified memory,
                      3 accumulation memory
============ ======== ===================================================

A region covers the granules ``base / 16`` to ``base / 16 + length - 1`` of
its space. A unified-memory byte address is 16 times the word address. An
accumulation-memory byte address is ``row * 512 + lane * 4``. Two regions
overlap when they are in the same space and share a granule. A region whose
space is 0 is unused. A region with a space other than 0 and a length of 0 is
illegal.

``CONTRACT`` has read regions R0 (``w8``, ``w9``) and R1 (``w10``, ``w11``)
and write regions W0 (``w12``, ``w13``) and W1 (``w14``, ``w15``). The DMA
commands have one read region R0 (``w12``, ``w13``) and one write region W0
(``w14``, ``w15``). Hardware uses regions only to order commands, so a
command that touches memory outside its regions is not detected and is not
ordered against other commands.

LOOP
~~~~

A ``LOOP`` loads level ``L`` (``w0[14:12]``, 0 to 5, 0 innermost) of the
loop nest. Level values 6 and 7 are illegal (illegal field). Every field of
a level is a trip count, an increment or a tail.

======= ======== ========================================================
Word    Bits     Field
======= ======== ========================================================
w1      [15:0]   trip count, 1 to 65535
w1      [16]     PE_REDUCE, the level sums into the PE accumulators (OS)
w1      [17]     ACC_REDUCE, the level sums into the accumulation memory
w2      [15:0]   A block address increment (words, modulo 2^16)
w2      [31:16]  B block address increment
w3      [6:0]    A route offset increment (modulo ``LANES``)
w3      [14:8]   B route offset increment
w3      [24:16]  accumulation row increment (modulo ``ACC_ROWS``)
w3      [28:25]  lane offset increment (accumulation banks, modulo
                 ``ACC_BANKS``)
w4      [15:0]   drain address increment (words)
w4      [17:16]  slot increment (modulo 4)
w4      [19:18]  A hold-entry increment (modulo 4)
w4      [21:20]  B hold-entry increment (modulo 4)
w4      [23:22]  PE index increment (modulo 4)
w5      [4:0]    A valid-rows tail
w5      [12:5]   A valid-columns tail
w5      [17:13]  B valid-rows tail
w5      [25:18]  B valid-columns tail
w6      [7:0]    output-lanes tail
======= ======== ========================================================

A tail of 0 means none. A level with a trip count of 0, or a tail larger than
the field's full value, is illegal.

CONTRACT
~~~~~~~~

======= ======== ========================================================
Word    Bits     Field
======= ======== ========================================================
w0      [13:12]  dataflow mode: 0 OS, 1 WS, 2 IS (3 illegal)
w0      [16]     kind: 0 compute, 1 preload (WS and IS only)
w0      [17]     ACCUMULATE: the first update of an output adds to the row
w0      [18]     DRAIN: finished rows are written to the unified memory
w0      [21:19]  A format
w0      [24:22]  B format
w0      [27:25]  accumulation format
w0      [30:28]  drain format
w1      [15:0]   A base block address (words)
w1      [31:16]  B base block address
w2      [15:0]   A row stride (words)
w2      [31:16]  B row stride
w3      [2:0]    A block rows, log2 (0 to log2(``LANES`` / 8), 4 at
                 full size)
w3      [5:3]    B block rows, log2
w3      [8:6]    A transpose rows, log2 (0 no transpose)
w3      [11:9]   B transpose rows, log2
w3      [13:12]  A pattern, low bits: with w3[28], 0 identity, 1 broadcast,
                 2 row multicast, 3 column multicast, 4 band, 5 grid
                 (6 and 7 illegal)
w3      [15:14]  B pattern, low bits, with w3[29]
w3      [18:16]  A group size, log2
w3      [21:19]  B group size, log2
w3      [24:22]  reduction group, log2 of engines (0 to log2 ``NUM_ENGINES``)
w3      [27:25]  loop depth, 1 to 6 levels
w3      [28]     A pattern, bit 2
w3      [29]     B pattern, bit 2
w4      [6:0]    A route offset
w4      [14:8]   B route offset
w4      [24:16]  accumulation row
w4      [28:25]  lane offset (accumulation banks)
w5      [15:0]   drain address (words)
w5      [31:16]  drain row pitch (words)
w6      [4:0]    A valid rows (1 to 2^(A block rows log2))
w6      [12:5]   A valid columns (1 to ``128 >> A block rows log2``)
w6      [17:13]  B valid rows (1 to 2^(B block rows log2))
w6      [25:18]  B valid columns
w6      [28:26]  A skip size, log2 (band and grid)
w6      [31:29]  B skip size, log2
w7      [7:0]    output lanes of one drain segment, 1 to
                 ``LANES >> (g + G)``
w7      [9:8]    slot base
w7      [11:10]  A hold-entry base
w7      [13:12]  B hold-entry base
w7      [15:14]  PE index base
w7      [18:16]  reduction lanes ``g``, log2 (0: the engine group of
                 w3[24:22])
w7      [21:19]  reduction position ``p``, the lowest lane bit of the group
w7      [22]     PAIR, pair fold in the extra reduction stage
w7      [25:23]  drain segments ``G``, log2
w8-w15  all      regions R0, R1, W0, W1
======= ======== ========================================================

A format field gives a format directly (0 BF16, 1 FP32, 2 INT8) or a
precision class whose ``PREC`` field supplies it (4 activation, 5 weight,
6 gradient, 7 accumulator). Code 3 is reserved. The A and B formats must
resolve to BF16, the accumulation format to FP32, and, when DRAIN is set, the
drain format to BF16 or FP32. Anything else is illegal.

The reduction of a command sums ``2^g`` lanes. With w7[18:16] at 0, ``g`` is
the engine group w3[24:22] and ``p`` is 2 (the group is whole engines, as in
earlier revisions). Otherwise ``g`` is w7[18:16] and ``p`` is w7[21:19]. A
command that leaves every field of w3[29:28], w6[31:26] and w7[25:16] at 0
keeps the meaning it had before these fields existed.

Other illegal contractions: mode 3, preload in OS, a depth of 0 or above 6, a
block rows log2 above log2(``LANES`` / 8), a transpose rows log2 above log2 ``LANES``, a group
size log2 above log2 ``LANES``, pattern 6 or 7, a band or grid route whose
group size plus skip size log2 is above log2 ``LANES``, a reduction group
w3[24:22] above log2 ``NUM_ENGINES``, both w3[24:22] and w7[18:16] set, a
``p + g`` above log2 ``LANES``, a ``p`` other than 0, 2 or
``log2 LANES - g`` when w7[18:16] is set, valid rows or columns of 0 or above
their full value, output lanes of 0 or above ``LANES >> (g + G)``, a lane
offset that puts the last lane written,
``8 * lane_offset + (2^G - 1) * (LANES >> (g + G)) + out_lanes - 1``, beyond
``LANES - 1``, a drain segment that is not whole words or drain segments
that overlap (see Accumulation), a PAIR that breaks the rules under
Reduction, and write regions that overlap the command's read regions.

The lane-offset rule holds for every step, with the levels' lane offset
increments added to the ``CONTRACT``'s lane offset. The decoder checks only
the ``CONTRACT``'s own field, and a step that puts a lane beyond
``LANES - 1`` gives undefined results.

The contraction itself is defined under Contraction.

DMA_LOAD and DMA_STORE
~~~~~~~~~~~~~~~~~~~~~~

======= ======== ========================================================
Word    Bits     Field
======= ======== ========================================================
w1      [31:0]   DRAM byte address [31:0]
w2      [7:0]    DRAM byte address [39:32]
w2      [31:16]  unified-memory word address
w3      [19:0]   row length in bytes, 1 or more
w4      [15:0]   count of dimension 1, 1 or more
w4      [31:16]  count of dimension 2
w5      [15:0]   count of dimension 3
w5      [31:16]  unified-memory stride of dimension 1 (words)
w6      [15:0]   unified-memory stride of dimension 2
w6      [31:16]  unified-memory stride of dimension 3
w7      [31:0]   DRAM stride of dimension 1 (bytes)
w8      [31:0]   DRAM stride of dimension 2
w9      [31:0]   DRAM stride of dimension 3
w12-w15 all      regions R0, W0
======= ======== ========================================================

For ``i3`` from 0 to count3 - 1, ``i2`` from 0 to count2 - 1 and ``i1`` from
0 to count1 - 1 (``i1`` innermost), row ``(i1, i2, i3)`` moves between the
DRAM bytes starting at ``addr + i1 * s1 + i2 * s2 + i3 * s3`` and the words
starting at ``uaddr + i1 * u1 + i2 * u2 + i3 * u3`` (modulo 2^16 and 2^40).
A row occupies ``ceil(row_bytes / 16)`` words. Byte ``b`` of the row is byte
``b mod 16`` of word ``b / 16``.

* ``DMA_LOAD`` writes every word of each row. Bytes of the last word beyond
  the row are written as zero.
* ``DMA_STORE`` writes exactly the row's bytes in DRAM, using byte strobes.

Rows are moved in order, and when two rows of one command write the same
unified-memory word or DRAM byte, the later row's data remains. A row length
of 0, a count of 0, and write regions that overlap read regions are illegal.

Bursts
^^^^^^

The rows of one command form runs in DRAM. A row continues the run of the
row before it (in ``(i1, i2, i3)`` order) when its first byte is the byte
after that row's last byte, modulo 2^40. Otherwise it starts a new run, and
the first row of a command always does. For example, rows of 512 bytes at a
dimension-1 stride of 512 form runs of count1 rows, and with a dimension-2
stride of ``512 * count1`` the whole command is one run. Rows of different
commands never share a run or a burst.

A run is moved through the 32-byte beats that hold its bytes, in address
order and each beat once. Where one row ends inside a beat and the next row
of the run starts in it, that beat is moved once, with the bytes of both
rows (and of any further rows that lie inside it). A load reads whole beats.
A store sets the strobes of exactly the run's bytes in each beat.

The beats of a run are cut into bursts. A burst ends with the first of:

* the last beat of the run,
* the last beat below an address that is a multiple of 512 bytes for a load
  or 1 KiB for a store, so read bursts have at most 16 beats, write bursts
  at most 32, and no burst crosses 4 KiB,
* the beat that holds the last byte of the burst's 32nd row, counting from
  the first row with bytes in the burst as row 1.

The next burst of the run starts with the beat after it. With a row length
equal to the stride, a store of 512-byte rows starting on a 1 KiB boundary
is sent as 32-beat bursts of two rows each. A run of one row is cut as the
row alone, so rows at any other stride keep at least one burst each.

CONFIG, PARAM and BARRIER
~~~~~~~~~~~~~~~~~~~~~~~~~

``CONFIG`` loads ``w1[7:0]`` into the precision fields (the layout of
``PREC``). A reserved field value (11) makes it illegal. Commands decoded
after it use the new fields.

``PARAM`` loads the fifteen words ``w1`` to ``w15`` as FP32 scalars ``P[0]``
to ``P[14]`` of later ``VECTOR`` commands.

``BARRIER`` retires when every earlier command has retired. It then writes
its index to ``BARRIER_INDEX``, increments ``BARRIER_COUNT`` and, if
``w0[8]`` is set, sets ``IRQ_STATUS.BARRIER``.

VECTOR
~~~~~~

======= ======== ========================================================
Word    Bits     Field
======= ======== ========================================================
w0      [7:4]    operation, see Vector unit
w0      [11:8]   scalar base ``p``, the index of the first ``PARAM`` scalar
                 the operation uses
w1      [15:0]   rows, 1 to 65535
w1      [31:16]  columns, 1 to 65535
w2      [15:0]   operand X base (words)
w2      [31:16]  operand X row pitch (words)
w3      all      operand Y, as ``w2``
w4      all      operand U, as ``w2``
w5      all      operand V, as ``w2``
w6      all      operand Z, as ``w2``
w7      all      operand Z2, as ``w2``
w8      all      operand Z3, as ``w2``
w9      [2:0]    X format
w9      [5:3]    Y format
w9      [8:6]    U format
w9      [11:9]   V format
w9      [14:12]  Z format
w9      [17:15]  Z2 format
w9      [20:18]  Z3 format
======= ======== ========================================================

X, Y, U and V are inputs, Z, Z2 and Z3 outputs. Each operation uses the
operands and scalars that the table under Vector unit gives, and the words
and format fields of the other operands are ignored. Formats are coded as in
``CONTRACT`` (a format, or a precision class resolved through ``PREC`` at
decode). The command carries no region words, because its regions follow
from its operands.

A ``VECTOR`` is illegal when, checked in this order:

#. the operation is 15 (illegal field),
#. a used operand's format is reserved or not allowed for its role (illegal
   format),
#. rows or columns are 0, ``p`` plus the operation's scalar count exceeds 15,
   an output with more than one row has a pitch below its row words, or a
   used operand's last word ``base + (rows - 1) * pitch + row_words - 1``
   lies above 0xFFFF (illegal field),
#. an output overlaps an input, other than an in-place output with the same
   base, pitch and row words as that input, or two outputs overlap (region
   overlap).

Two operands overlap when their extents, from ``base`` to their last word,
share a word.

Ordering and retirement
-----------------------

Commands are decoded in index order. ``LOOP``, ``PARAM`` and ``CONFIG`` take
effect in that order, and a decoded ``CONTRACT`` keeps its own copy of the
loop nest and precision fields, so a later ``LOOP`` or ``CONFIG`` never
changes a command already decoded.

``CONTRACT``, ``DMA_LOAD``, ``DMA_STORE`` and ``VECTOR`` enter an eight-entry
scoreboard in index order and issue from its head in index order. The head
issues when no unretired earlier command writes a region that the head reads
or writes, and no unretired earlier command reads a region that the head
writes. Issued commands go to four queues (contraction, DMA load, DMA store,
vector), each taken in order (the vector unit may start the commands it
holds in another order, see "Vector unit"). Commands of different queues
retire out of order:

* a ``DMA_LOAD`` when its last unified-memory write has landed,
* a ``DMA_STORE`` when the write response of its last burst has arrived,
* a ``CONTRACT`` when its last accumulation-memory write and, with DRAIN, its
  last unified-memory write have landed,
* a ``VECTOR`` when its last unified-memory write has landed and every
  earlier ``VECTOR`` has retired.

"Landed" means that any access issued afterwards, from any port, sees the
data. ``NOP`` and ``BARRIER`` do not enter the scoreboard. A ``BARRIER``
waits at the head of decode until every earlier command has retired.

Commands with no conflicting regions may run in any order and at the same
time, and the order of their memory accesses is free. Two commands whose
regions conflict run in index order, the later one starting after the
earlier one has retired.

Numerics
--------

BF16 products are exact. The multiply-accumulate computes ``RN(c + a * b)``
with one round-to-nearest-even to FP32. Every FP32 add in the reduction
network and the accumulation memory rounds to nearest even once. Subnormals
are kept on input and output. Overflow gives infinity of the right sign. Every
NaN result is ``0x7FC00000`` (BF16 ``0x7FC0``), whatever the NaN inputs, and
``x + (-x)`` is ``+0``. ``inf - inf`` and ``0 * inf`` are NaN. Drain to BF16
rounds the FP32 value to nearest even, with the same NaN and infinity rules.

Present bits. Every operand lane and partial-sum lane has a present bit. A
product with an absent operand is absent. An add with one absent operand
returns the other operand bit for bit, and an all-absent sum stays absent. An
absent lane leaves its accumulation-memory element untouched. A drained word
of the unified memory that holds no present lane is not written. A present
word's absent lanes are written as ``+0``.

Contraction
-----------

Steps
~~~~~

A ``CONTRACT`` of depth ``D`` runs the loop levels 0 to ``D - 1`` last loaded
by ``LOOP`` commands, level ``D - 1`` outermost. Each index vector gives one
step, in loop order. For each field with a base in the ``CONTRACT`` and an
increment in each level, the step's value is the base plus the sum over levels
of index times increment, modulo the field's range. The fields are the A and B
block addresses, route offsets and hold entries, the accumulation row, the
lane offset, the drain address, the slot and the PE index.

A valid-rows, valid-columns or output-lanes value starts from the
``CONTRACT``'s full value and becomes the minimum of itself and a level's tail
in every level whose index is at its last value and whose tail is not 0.

``pe_first`` is true when every PE_REDUCE level is at index 0 and
``pe_last`` when every PE_REDUCE level is at its last index. ``acc_first``
and ``acc_last`` follow the ACC_REDUCE levels in the same way. With no such
level, both are true.

Operands
~~~~~~~~

A block is 16 unified-memory words (128 BF16 values) in ``R = 2^rows_log2``
rows of ``16 / R`` words, row ``r`` at ``address + r * stride``. Source lane
``s`` of the block is element ``s mod (128 / R)`` of row ``s / (128 / R)``,
counting elements from the low bits of the row's first word. In a smaller
build the block has ``LANES`` values in ``LANES / 8`` words, and each of its
rows is one or more whole words, so ``R`` is at most ``LANES / 8``. A lane is present when its row is below the valid rows
and its element below the valid columns.

Each operand has four hold entries. A step reads its operand from its hold
entry. The block is fetched only when the entry does not already hold that
block address, as the entry stands after every earlier step of the same
command in loop order. Every entry is emptied when a ``CONTRACT`` starts, so
no data is reused across commands.

Routing. Output lane ``o`` of an operand receives the held lane ``T(q(o))``:

* ``q(o) = o`` for identity,
* ``q(o) = offset`` for broadcast,
* ``q(o) = (offset & ~(G - 1)) | (o & (G - 1))`` for row multicast, which
  copies one group of ``G = 2^group_log2`` consecutive lanes into every group,
* ``q(o) = (o & ~(G - 1)) | (offset & (G - 1))`` for column multicast, which
  gives every lane of a group the same lane of that group,
* ``q(o) = (o & ~M) | (offset & M)`` with ``M = (2^S - 1) * G`` for band,
  which gives every lane the offset's bits in the ``S = skip_log2`` bits
  above the low ``group_log2`` bits and keeps the other bits of ``o``,
* ``q(o) = (offset & H) | ((o >> (group_log2 + S)) * G) | (o & (G - 1))``
  with ``H`` the top ``S`` bits of the lane index for grid, which drops the
  ``S`` bits of ``o`` above its low ``group_log2`` bits and moves the bits
  above them down (for example with ``G = 4`` and ``S = 3``, lane
  ``32 r + 4 c + i`` receives lane ``4 r + i``, so eight consecutive engines
  get the same four values),
* ``T(p)`` is ``p`` when transpose rows log2 ``t`` is 0, and otherwise the
  lane ``r * C + c`` where ``p = c * R + r``, ``R = 2^t`` and ``C = LANES / R``
  (the lanes seen as an R x C matrix, transposed).

The present bit travels with the lane. Engine ``e`` takes lanes ``4e`` to
``4e + 3`` of each operand: lane ``4e + i`` of A is row ``i`` of the engine's
PEs, lane ``4e + j`` of B is column ``j``.

Engine modes
~~~~~~~~~~~~

Each PE ``(i, j)`` of an engine has four accumulators and four stationary
registers, one per slot.

Output-stationary (OS). A step with ``pe_first`` sets the slot's accumulator
of every PE to ``RN(A_i * B_j)`` (absent if an operand is absent), and any
other step sets it to ``RN(acc + A_i * B_j)``. A step with ``pe_last`` ends
the slot's tile: the 16 results of each engine become four updates, one per
PE row ``i``, of accumulation row ``row + i`` with lane ``4e + j`` holding
PE ``(i, j)``, and, with DRAIN, drain address ``drain + i * pitch``.

Weight-stationary (WS). A preload step loads stationary register ``slot`` of
PE ``(pe_index, j)`` with B lane ``4e + j``. A compute step produces, for
each column ``j``, ``((p0 + p1) + p2) + p3`` with ``pi = A_i * B_stat(i, j,
slot)`` and ``p0`` rounded to FP32 first (each add is one MAC rounding), as
one update of lane ``4e + j``.

Input-stationary (IS). A preload step loads stationary register ``slot`` of
PE ``(i, pe_index)`` with A lane ``4e + i``. A compute step produces, for each
row ``i``, ``((p0 + p1) + p2) + p3`` with ``pj = A_stat(i, j, slot) * B_j``,
as one update of lane ``4e + i``.

In WS and IS every compute step gives one update of accumulation row ``row``.
Preload steps give no update.

A step uses only the operands of its mode and kind: both for OS, A for WS
compute and IS preload, B for IS compute and WS preload. The other operand
is neither fetched nor routed, and its fields, still checked at decode,
have no effect.

Preloads and compute steps take effect in index order: a compute step reads
the stationary register that the last earlier preload step of its slot and
PE wrote. A preload overlaps compute commands of its own mode, and host
software keeps the two apart by slots (for example, computing on slots 0 and
1 while slots 2 and 3 are preloaded). A preload waits for the last step of
every earlier compute command that uses its operand's network (OS and IS
compute for a WS preload, OS and WS compute for an IS preload), and a
compute command waits for the last step of every earlier preload. An abort
drops every preload and compute command that has not finished, so after the
restart no step waits for one of them.

Mode changes. With its blocks fetched, a writeback credit for each row it
drains and its stationary operands preloaded, the first compute step of a
new mode issues in the cycle after the last step of the previous mode when
that mode is OS, and 13 cycles after it (12 idle cycles) when that mode is
WS or IS. The 12 cycles are the time the last
step's partial sums take through PE rows (or columns) 1 to 3. After OS, a WS
or IS step also waits while OS drains still queued in the engines would end
after its own result, which needs tiles of fewer than four steps a slot. A
sequence of OS, WS, IS and OS compute commands with tiles of four or more
steps a slot therefore costs 24 idle cycles when the WS and IS preloads are
placed before the first OS command. Steps that wait for a block or a
writeback credit add their waits to that figure. A preload placed between two compute
commands that use its network adds its block fetch and its own steps.

Reduction
~~~~~~~~~

A reduction sums groups of ``2^g`` lanes. The members of a group differ in
the bits ``[p, p + g)`` of the lane index (the field ``r``) and agree in the
others. The lane ``x`` is written ``(r, h, l)`` with ``h`` the bits above the
field and ``l`` the ``p`` bits below it, and the group sum goes to output lane
``h * 2^p + l``. The sum is formed by ``g`` folds. Each fold adds the lower
half to the upper half, lower plus upper, with the highest bit of ``r``
first. For ``g = 2`` the sum is ``(x0 + x2) + (x1 + x3)``, where ``xN`` is the
member with ``r = N``. The reduced vector has ``LANES / 2^g`` lanes. The
engine group of earlier revisions is ``p = 2``: engines
``e = 2^g * k + r`` are summed into output lane ``4k + j``. With ``p`` at
``log2 LANES - g`` the two halves of the lane index are summed as they lie,
and with ``p = 0`` the lanes of one engine (``g`` of 1 or 2) or more are
summed.

With PAIR, which is legal in WS and IS only, the two updates of a pair are
summed once more in the extra stage. In OS a step ends four updates, one per
PE row, so a stage that holds one update could not pair them. The pair is formed by the two indices of loop level 0, which must
have a trip count of 2, neither PE_REDUCE nor ACC_REDUCE, no output-lanes
tail, and accumulation row, lane offset and drain address increments of 0,
and the command must have ``g`` of at least 1. The reduced lanes of the update
with index 0 are held, and those of index 1 are added to them lane by lane,
earlier plus later, with one rounding and the present-bit rules of an add.
Only the sum goes on, with the row, ``acc_first``, ``acc_last`` and drain
address of the later update. Updates of other commands pass the stage
unchanged, and abort drops a held half.

Accumulation
~~~~~~~~~~~~

An update writes reduced lane ``x`` (for ``x`` below the output lanes) to lane
``8 * lane_offset + x`` of its accumulation row. Its operation is overwrite
when ``acc_first`` holds and ACCUMULATE is 0, and accumulate
(``RN(old + new)``) otherwise. An absent lane leaves the element unchanged.

With ``2^G`` drain segments the reduced vector is cut into segments of
``W = LANES >> (g + G)`` lanes, and the update writes lane
``8 * lane_offset + s * W + x`` for every segment ``s`` and every ``x``
below the output lanes.

When DRAIN is set and ``acc_last`` holds, the row is drained after the
update. Segment ``s`` holds lanes ``8 * lane_offset + s * W`` to
``8 * lane_offset + s * W + out_lanes - 1``, converted to the drain format and
written as consecutive values from the drain address plus ``s`` times the
segment spacing (8 BF16 or 4 FP32 values a word). The spacing is
``PE_DIM * pitch`` in OS and ``pitch`` in WS and IS, where pitch is the drain
row pitch. With ``G`` above 0 a segment must be whole words (``out_lanes`` a
multiple of 8 for BF16 and 4 for FP32, and ``W`` as well), and the segments
must not overlap: the spacing is at least the words of one segment, and the
last segment ends within the 2^16 words of the address space. The present lanes of a drain
are those of the update that triggers it. A word is written only when it
holds at least one present lane, and its other positions are written as
``+0``. A drain with no present lane writes nothing. A drained NaN sets ``STATUS.NAN_SEEN`` and
``IRQ_STATUS.NAN``, and the first such command's index goes to
``NAN_INDEX``. Issue does not stop.

Updates of the same row take effect in step order, and a drain reads the row
after every earlier update of the command. The issue stage keeps this order,
so results do not depend on memory timing.

Where requests meet
-------------------

============================================= =========================================================
Case                                          Outcome
============================================= =========================================================
Two commands with overlapping regions         Index order, the later one waits for the earlier to retire.
Two commands with disjoint regions            Order free.
Two rows of one DMA command on one address    The later row wins.
Two rows of one DMA run in one DRAM beat      The beat is moved once, with the bytes of both rows.
Two drains of one CONTRACT on one word        The later step wins.
Updates of one accumulation row               Step order.
Preload and compute step on one slot          Index order.
APB write to ``PREC`` while busy              Refused with PSLVERR, register unchanged.
``CONFIG`` in the ring                        Applies to commands decoded after it.
IRQ event and W1C clear in one cycle          The bit stays set.
Abort and an error in one cycle               Both recorded, abort proceeds.
Two errors                                    The first in time is recorded, later ones only stop issue.
A ``VECTOR`` output in place of its input     Each element is read before it is written.
Two rows of one ``VECTOR`` output on one word Illegal (pitch below the row words).
NaN from drain and vector unit in one cycle   ``NAN_INDEX`` takes the lower command index.
``VECTOR`` commands together in the unit      Regions never conflict, order free, retire in order.
Abort with ``VECTOR`` commands in the unit    All dropped, none reports done or NaN.
============================================= =========================================================

Errors and abort
----------------

A command with an illegal field is marked illegal at decode and the mark
travels with it in index order, so every earlier command still issues. An
error stop happens when an illegal command reaches the head of the
scoreboard, or when a SLVERR or DECERR response arrives for a DMA transfer or
a command fetch. The block then:

* records the code and the failing command's index (for a fetch error the
  index of the first command of the failing burst) in ``ERR_CODE`` and
  ``ERR_INDEX``. Commands of a failing fetch burst ahead of the failing beat
  may still issue, so ``ERR_INDEX`` can name a command that ran,
* stops issuing, lets every issued command finish, and records in
  ``ERR_NEXT`` the index of the first command that did not issue,
* sets ``STATUS.STOPPED`` and ``IRQ_STATUS.ERROR``.

A DMA command that receives an error response still completes its remaining
bursts, and retires. Because a burst holds the bytes of one command only, a
SLVERR or DECERR on any read beat or write response of a burst is recorded
with the index of that burst's command, also where the burst spans several
rows. A command is reported once, with the response of its first failing burst
in issue order (for a read burst, of its first failing beat).
After an error the unified-memory words that the load writes, or the DRAM
bytes that the store writes, are undefined, and all other memory is
unchanged. Error codes: 1 illegal opcode, 2 illegal format,
3 illegal field, 4 region overlap, 8 SLVERR, 9 DECERR,
10 fetch SLVERR, 11 fetch DECERR.

Abort. Writing 1 to ``CTRL.ABORT`` while enabled sets ``STATUS.ABORTING`` and
from the next cycle on:

* no new AXI address phase is issued,
* read data still arriving is accepted and discarded. An error response that
  arrives after the cycle of the abort request is discarded with its data and
  not recorded,
* every write burst whose address was issued completes, and every W beat
  presented after the request has all strobes low (a beat already presented
  keeps its payload until it is accepted, as AXI requires). A burst that
  spans several rows is cut the same way, so each DRAM byte of a cut
  ``DMA_STORE`` holds either its old or its new value, and a beat shared by
  two rows was either sent whole or not at all,
* no unified-memory or accumulation-memory write takes place,
* fetch, decode and issue stop and every queue empties.

An error response that the block accepts (RVALID and RREADY, or BVALID and
BREADY, high) in the cycle of the abort write's access phase or in an
earlier cycle causes an error stop as above, and the abort proceeds. The
error is recorded, unless an earlier one is, and ``STATUS.STOPPED`` and
``IRQ_STATUS.ERROR`` are set no later than ``STATUS.ABORT_DONE``. A response
accepted from the next cycle on is discarded with its data and is not
recorded.

When every outstanding AXI response has arrived and every unit is idle,
``STATUS.ABORT_DONE`` and ``IRQ_STATUS.ABORT_DONE`` are set and ABORTING is
cleared, within 2,000 cycles of the request.

After an error stop or an abort, software writes ``CTRL`` with ENABLE = 0 and
ABORT = 0. This clears ``STATUS.STOPPED``, ``STATUS.ABORT_DONE``,
``ERR_CODE``, ``ERR_INDEX`` and ``ERR_NEXT`` and returns the block to idle.
The ring registers keep their values.

Counters
--------

``MAC_BUSY`` counts cycles in which a compute step is issued to the engines.
``CONFLICT`` counts cycles in which the issue stage has a compute step ready
except for an operand whose fetch lost a bank to any requester, the fetch
port's own collisions included, or except for an earlier preload whose next
step waits for such an operand. ``DMA_STALL`` counts cycles in which the
contraction queue is empty while the scoreboard head is a ``CONTRACT``
waiting on a DMA command, plus cycles of the same two kinds in which the
operand lost a bank to a DMA port. A cycle that fits both counts only as a
DMA stall. A preload that waits for a block beside issuing compute steps
costs no MAC cycle and is not counted.

Utilization. The MAC utilization of a measured window is the work's own
multiply-accumulates divided by 512 times the window's ``CYCLES``. For one
contraction the work is M x K x N, and for the reference layer it is M x K x
N summed over its steps. Products of padded lanes are not counted, and
neither are products that a multicast route repeats on more than one engine.
``MAC_BUSY`` counts issue cycles and is not a utilization. The figure of 85%
applies to the forward and backward passes of the reference layer together.

Bank conflicts. The figure of 3% applies to ``CONFLICT`` over ``CYCLES`` of a
window that holds a contraction as host software plans it, with the engine
grid, block rows, routes and slot tiling of the planning model (document
"Reference TT layer", section "Commands"). Both operands are resident in the
unified memory before the window opens. They are stored at one row pitch from
1 to 64 words, and either both are M-last (N-last for B) or both are K-last.
The window opens with the ``CTRL`` write that sets COUNTER_CLEAR, just before
the ``RING_HEAD`` write that releases the work, and closes when the interrupt
of a barrier behind the work is seen, so it holds the first command fetch. A
contraction of fewer than 1,024 compute steps is repeated in its window, each
copy into its own output, until the window has that many. Other command
streams can stall more. When both fetch ports take a new block in every step,
for example, every bank is needed in every cycle (document "Unified-memory
bank map", section "Two streams at full rate").

Transposed fetches. A contraction planned in this way with a K-last A takes
no more cycles than the same contraction with an M-last A, both from the
decode of its ``CONTRACT`` to its retirement and from its first compute step
to its last.

Vector unit
-----------

The vector unit takes the commands of the vector queue in order and
holds up to eight of them, as many as the scoreboard can issue, so the next
command starts while the previous ones drain. The order in which it starts
the commands it holds is free, and it retires them in vector queue order, so
a command started late can wait to retire for the work of up to seven later
``VECTOR`` commands, whose scoreboard entries stay taken until it has. It
works on tensors of ``rows`` x ``columns`` elements. Each
operand has its own base and row pitch, so a ``VECTOR`` can work in place on
the drained output of a ``CONTRACT`` or on a gradient tile inside a larger
tensor.

Layout
~~~~~~

An element takes ``s`` bytes (1 for INT8, 2 for BF16, 4 for FP32). Element
``c`` of row ``r`` is at byte ``(c * s) mod 16`` of word
``base + r * pitch + (c * s) / 16``, little-endian. A row takes
``row_words = ceil(columns * s / 16)`` words. The scale operands of
``QUANT`` and ``DEQUANT`` hold one FP32 scale per group of 32 columns, so
their rows have ``ceil(columns / 32)`` elements and
``ceil(ceil(columns / 32) / 4)`` words.

An output row is written in whole words. Byte positions of its last word
past the last column are written as zero, and no other word is written.

Conversions
~~~~~~~~~~~

Every operation computes in FP32. A BF16 or INT8 input is converted to FP32
exactly on load. On store, an FP32 value is converted to the output format:

* FP32 is stored as it is, with every NaN as ``0x7FC00000``.
* BF16 is rounded to nearest even, with NaN as ``0x7FC0`` and the overflow
  and subnormal rules of the Numerics section.
* INT8 is rounded to the nearest integer, ties to even, and saturated to
  -128 to 127 (-127 to 127 for ``QUANT`` codes). NaN gives 0 and infinities
  saturate.

Operations
~~~~~~~~~~

``RN(e)`` is the exact value of ``e`` rounded once to FP32, to nearest even,
with the rules of the Numerics section, and ``x``, ``y``, ``u`` and ``v``
are the FP32 values of the inputs X, Y, U and V at the same row and column.
Scalars are ``P[p]``, ``P[p + 1]`` and so on, from the ``PARAM`` in effect
at decode.

=== ========= ========== ========= ======= =====================================
Op  Name      Inputs     Outputs   Scalars Result
=== ========= ========== ========= ======= =====================================
0   COPY      X          Z         0       ``z = x``
1   ADD       X, Y       Z         0       ``z = RN(x + y)``
2   SUB       X, Y       Z         0       ``z = RN(x - y)``
3   MUL       X, Y       Z         0       ``z = RN(x * y)``
4   FMA       X, Y, U    Z         0       ``z = RN(x * y + u)``
5   MIN       X, Y       Z         0       ``z = min(x, y)``
6   MAX       X, Y       Z         0       ``z = max(x, y)``
7   SCALE     X          Z         1       ``z = RN(P[p] * x)``
8   AXPY      X, Y       Z         1       ``z = RN(P[p] * x + y)``
9   DIV       X, Y       Z         0       ``z = RN(x / y)``
10  SQRT      X          Z         0       ``z = RN(sqrt(x))``
11  QUANT     X          Z, Z2     0       INT8 codes and scales, see below
12  DEQUANT   X, Y       Z         0       ``z = RN(x * y[group])``
13  SGD       X, Y, U    Z, Z2     3       see below
14  ADAMW     X, Y, U, V Z, Z2, Z3 7       see below
=== ========= ========== ========= ======= =====================================

``MIN`` and ``MAX`` return NaN when either input is NaN, and order -0 below
+0. ``DIV`` and ``SQRT`` follow IEEE 754 (``x / 0`` is a signed infinity for
finite nonzero ``x``, ``0 / 0``, ``inf / inf`` and the square root of a
negative number other than -0 are NaN, and ``sqrt(-0)`` is -0).

Allowed formats: ``QUANT`` takes X in BF16 or FP32 and writes Z in INT8 and
Z2 in FP32. ``DEQUANT`` takes X in INT8 and Y in FP32 and writes Z in BF16
or FP32. ``SGD`` and ``ADAMW`` take every operand in BF16 or FP32. Every
other operation takes and writes BF16, FP32 or INT8.

SGD with momentum and weight decay takes the weight ``w`` (X), the gradient
``g`` (Y) and the momentum ``m`` (U), with ``P[p]`` the weight decay
``lambda``, ``P[p + 1]`` the momentum ``mu`` and ``P[p + 2]`` the negated
learning rate ``-eta``:

.. code-block:: text

   g1 = RN(lambda * w + g)
   m' = RN(mu * m + g1)                 -> Z2
   w' = RN(-eta * m' + w)               -> Z

AdamW takes ``w`` (X), ``g`` (Y) and the moments ``m`` (U) and ``v`` (V).
Host software folds the step size and the bias corrections of step ``t``
into the scalars, so the unit needs no powers. With learning rate ``eta``,
weight decay ``lambda`` and ``alpha = eta * sqrt(1 - beta2^t) / (1 - beta1^t)``,
the scalars are ``beta1``, ``1 - beta1``, ``beta2``, ``1 - beta2``,
``rho = 1 / alpha``, ``e = epsilon * sqrt(1 - beta2^t) / alpha`` and
``delta = 1 - eta * lambda``, in that order from ``P[p]``:

.. code-block:: text

   m' = RN(beta1 * m + RN((1 - beta1) * g))               -> Z2
   v' = RN(beta2 * v + RN((1 - beta2) * RN(g * g)))       -> Z3
   d  = RN(RN(sqrt(v')) * rho + e)
   q  = RN(m' / d)
   w' = RN(delta * w - q)                                 -> Z

This is ``w' = delta * w - alpha * m' / (sqrt(v') + epsilon * sqrt(1 -
beta2^t))``, the AdamW update with decoupled weight decay, rounded at the
points shown. Every step is one rounding, so the model and the hardware agree
bit for bit.

Quantization
~~~~~~~~~~~~

``QUANT`` splits every row into groups of 32 columns (the last group of a row
may be shorter) and writes one INT8 code per element to Z and one FP32 scale
per group to Z2. For a group with the largest magnitude ``amax``:

* If the group holds a NaN, every code is 0 and the scale is NaN.
* If ``amax`` is 0, every code and the scale are 0.
* Otherwise the scale is ``RN(amax / 127)``. If ``amax`` is below 2^-120,
  where ``127 / amax`` would overflow, the values and ``amax`` are first
  multiplied by 2^64, which is exact. With the results ``x'`` and
  ``amax'``, ``r = RN(127 / amax')`` and each code is ``RN(x' * r)`` stored
  as a ``QUANT`` code (rounded to an integer, ties to even, saturated to
  -127 to 127, NaN as 0).

An infinity in a group therefore gives the scale infinity and codes of 0.
``DEQUANT`` multiplies each code by the scale of its group,
``z = RN(q * s)``.

Ordering, NaN and abort
~~~~~~~~~~~~~~~~~~~~~~~

The regions of a ``VECTOR`` are its used operands' extents in the unified
memory, inputs as read regions and outputs as write regions, so the
scoreboard orders it against every other command as usual. For example a
``DMA_STORE`` of a moment right after an ``ADAMW`` waits for the ``ADAMW``
to retire, and a ``VECTOR`` that reads a drained gradient waits for the
``CONTRACT`` that drains it. Inside one ``VECTOR`` the order of accesses is
free, because an output never overlaps an input except element for element,
and each element is read before it is written.

A ``VECTOR`` with a NaN result in any element it stores (a NaN scale
included, and a NaN that an INT8 output stores as 0, but not the codes of
``QUANT``, whose group scale already carries the NaN) sets
``STATUS.NAN_SEEN`` and ``IRQ_STATUS.NAN`` and, if it is the first command
to report a NaN, writes its index to ``NAN_INDEX``. The report is made when
the command retires, so a command stopped by an abort reports nothing. Issue
does not stop. With several commands in the vector unit each report names the
command that stored the NaN, and the older command's report comes first
when several store a NaN.

On abort the vector unit issues no further unified-memory access, no vector
write lands after the abort, and the unit is idle well within the 2,000
cycles of the abort rule. Every command in the unit is dropped and none
reports done or NaN, also a command whose last write landed in the cycle of
the abort. Every word that a dropped command may write holds either its old
value or the value the command computes for it.

Throughput
~~~~~~~~~~

A beat is up to 32 consecutive columns of one row. The vector unit moves one
operand of one beat per port access: the words of an input beat are read in
one access and those of an output beat written in one, up to 8 words. A
scale row of ``QUANT`` or ``DEQUANT`` is written or read one word, four
groups, per access. The port-bound count of a command is its number of
accesses.

With 32 lanes, compute is pipelined so that every operation, ``ADAMW`` and
``QUANT`` included, runs at the port's rate, so a command takes its
port-bound count plus a fixed fill and drain latency when the port meets no
conflict. A ``VECTOR`` of at least 4,096 accesses that runs alone in the
block must finish within 1.05 times its port-bound count plus 200 cycles,
counted from its issue to its retirement.

Commands back to back overlap, so a sequence pays the fill and drain about
once. Eight ``VECTOR`` commands with no conflicting regions, of mixed
operations, each 1 to 4 beats tall and 1 to 32 columns wide with a few larger
ones among them, issued one after the other with nothing else running, must
finish within 1.05 times the sum of their port-bound counts plus 200 cycles,
counted from the first one's issue to the last one's retirement.

With 8 or 16 lanes, a beat passes through the lanes in ``32 / VPU_LANES``
passes, and the lanes start a pass every ``Lp`` cycles, where ``Lp`` is 2
for ``QUANT``, 3 for ``SGD``, 7 for ``ADAMW`` and 1 for every other
operation. The lane-bound count of a command is its number of beats,
``rows * ceil(columns / 32)``, times ``32 / VPU_LANES`` times ``Lp``, and
its bound count is the larger of its port-bound and lane-bound counts. For
example, a ``COPY`` of 1 x 32 FP32 columns at 8 lanes has a port-bound
count of 2 and a lane-bound count of 4. A ``VECTOR`` of at least 4,096
accesses that runs alone must finish within 1.05 times its bound count plus
200 cycles.

The passes of a beat occupy the lanes' units in dense clusters, so the first
beat of a command whose operation differs from that of the command started
before it may wait for that command's last beat to clear the lanes, at most
the program length of that earlier operation:

============================================= ======== ========
Operation                                     16 lanes 8 lanes
============================================= ======== ========
MIN, MAX                                      5        7
COPY, ADD, SUB, MUL, FMA, SCALE, AXPY,        11       13
DEQUANT
SGD                                           27       33
DIV, SQRT                                     34       36
QUANT                                         45       49
ADAMW                                         113      127
============================================= ======== ========

Eight ``VECTOR`` commands as above must finish within 1.05 times the sum of
their bound counts and of these waits, one for each command whose operation
differs from the one before it in vector queue order, whatever order the
unit starts them in, plus 200 cycles.

Unit interfaces
---------------

The units talk over the interfaces below, with the types of the package
``fnp_pkg``. Every valid/ready pair transfers when both are high, and a
valid payload is held until ready. An interface without ready never stalls,
and its sender keeps credits.

Every ready of the unified memory comes from a register, so it never depends
on a request in the same cycle. Each request port holds one request beyond
the one it is serving, so a requester is taken every cycle while the port
keeps up.

============================= ============ =============================================
Interface                     Handshake    Payload
============================= ============ =============================================
csr to cmd                    levels       ring registers, ``CTRL``, ``PREC`` write
cmd to csr                    pulses       status, error record, barrier, NaN, counter
                                           events
cmd to dma, fetch             valid/ready  40-bit address, command count (1 to 4)
dma to cmd, fetch data        valid/ready  256-bit beats in order, error flag
cmd to dma, load and store    valid/ready  ``dma_cmd_t`` on two queues
dma to cmd                    pulses       done with tag, error with tag and response
dma to umem                   valid/ready  write: 2 words, addresses and enables
                                           read: 2 addresses, data in request
                                           order with a valid, at the earliest
                                           ``UMEM_READ_LATENCY`` later
cmd to umem, fetch A and B    valid/ready  ``fetch_req_t``
umem to dnet, blocks          valid        16 words in request order
cmd to dnet A and B           valid        ``operand_step_t``, invalidate pulse, each
                                           network its own, from the compute or
                                           the preload port
dnet to ce                    valid        4 lanes and present bits per engine
cmd to ce, compute            valid        ``ce_ctl_t`` of a compute step,
                                           ``DNET_LATENCY`` after its operand step
cmd to ce, preload            valid        ``ce_ctl_t`` of a preload step (mode,
                                           slot, PE index), ``DNET_LATENCY`` after
                                           its operand step, in the same cycle as a
                                           compute step or not
ce to rnet                    valid        4 FP32 lanes, present bits, ``acc_update_t``
rnet to acc                   valid        reduced lanes, present bits, ``acc_update_t``
acc to umem, writeback        valid/ready  up to 32 words, an address per word,
                                           word enables
acc to cmd                    pulses       landed with tag, NaN with tag, credit return
cmd to vpu                    valid/ready  ``vpu_cmd_t``, the vector queue
vpu to cmd                    pulses       done with tag, NaN with tag
vpu to umem                   valid/ready  read or write of up to 8 words, addresses,
                                           word enables, read data in order,
                                           done pulse per landed write
============================= ============ =============================================

The vector unit ``fnp_vpu`` (parameter ``LANES``, ``VPU_LANES`` of the top) has these ports besides
``i_clk``, ``i_rst_n`` and ``i_abort``:

=================== ===== ============================ ===========================================
Port                Dir   Type                         Description
=================== ===== ============================ ===========================================
``i_cmd_valid``     in    1                            Vector queue valid.
``i_cmd``           in    ``vpu_cmd_t``                Decoded command, held until accepted.
``o_cmd_ready``     out   1                            Vector queue ready: fewer than eight
                                                       commands held, no abort, and with no
                                                       command held not before ``o_idle``.
``o_done``          out   1                            Pulse, the command's last write has
                                                       landed. Commands report in the order
                                                       they were taken, one a cycle.
``o_done_tag``      out   ``sb_tag_t``                 Its scoreboard tag.
``o_nan``           out   1                            Pulse, the command stored a NaN (once a
                                                       command).
``o_nan_tag``       out   ``sb_tag_t``                 Its scoreboard tag.
``o_idle``          out   1                            No command held and no access outstanding.
``o_vp_valid``      out   1                            Port request valid.
``o_vp_write``      out   1                            Write (1) or read (0).
``o_vp_addr``       out   8 x ``umem_addr_t``          Word addresses.
``o_vp_en``         out   8                            Word enables.
``o_vp_data``       out   8 x 128                      Write data.
``i_vp_ready``      in    1                            Port request ready.
``i_vp_data_valid`` in    1                            Read data of the oldest read, in order.
``i_vp_data``       in    8 x 128                      Read data.
``i_vp_done``       in    1                            Pulse, every word of the oldest write landed.
=================== ===== ============================ ===========================================

The vector port takes one request a cycle when its words meet no other
requester. A vector write word waits only for an earlier vector read of the
same bank row, so a read of an in-place operand always returns the old
data, and queued reads of other rows do not hold it back.
After ``i_abort`` rises the vector unit presents no new request. Under
abort the unified memory still serves every request it has accepted: reads
return their data and every write pulses done, but no write reaches a bank.
