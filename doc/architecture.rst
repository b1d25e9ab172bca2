Fulvetta-NPU architecture
=========================

Fulvetta-NPU runs the contraction chains of tensor-train training. Host
software writes 64-byte commands into a ring in DRAM, and the sequencer
fetches, decodes and orders them. A contraction streams two BF16 operands out
of the unified memory through two distribution networks into the engine
array. Partial sums leave the engines through the reduction network into the
accumulation memory, and finished rows are drained back into the unified
memory as BF16 or FP32. The DMA engine moves tensors between DRAM and the
unified memory. What software and a testbench see at the ports is specified
in the interface specification. This document explains how the block is put
together.

Block diagram
-------------

.. code-block:: text

        APB4                                                 AXI4 (256 bit)
          |                                                        |
     +----+-----+    ring, status     +-----------+  fetch, load,  +----+-----+
     | fnp_csr  |<------------------->|  fnp_cmd  |<-------------->| fnp_dma  |
     +----------+                     | fetch     |  store, done   +----+-----+
                                      | decode    |                     | 2 + 2 words
                                      | scoreboard|   block requests    |
                                      | loops     |----------+    +-----+------------------+
                                      | issue     |          +--->|        fnp_umem        |
                                      +-----+-----+               | 32 banks x 2048 x 128  |
                                            | steps               | XOR hash, round robin  |
                         +------------------+-------------+       +--+--------+---------^--+
                         |                                |          | A      | B       | writeback
                         v                                v          v        v         |
                  +-------------+                  +-------------+                      |
                  | fnp_dnet A  |<---- blocks -----| fnp_dnet B  |<---- blocks          |
                  | hold, T, BF |                  | hold, T, BF |                      |
                  +------+------+                  +------+------+                      |
                         | 128 lanes                      | 128 lanes                   |
                         v                                v                             |
                  +-----------------------------------------------+                     |
                  |   fnp_ce x 32 (4 x 4 PEs, fnp_mac each)       |                     |
                  +-----------------------+-----------------------+                     |
                                          | 128 FP32 lanes + update sideband            |
                                          v                                             |
                                  +---------------+      +--------------------+         |
                                  |   fnp_rnet    |----->|      fnp_acc       |---------+
                                  | T, fold adds  |      | 16 banks, RMW,     |
                                  +---------------+      | drain to BF16/FP32 |
                                                         +--------------------+

Clock and reset
---------------

Everything runs on ``i_clk`` (360 MHz, 2.78 ns at the ASAP7 slow corner).
``i_rst_n`` is synchronous and active low and also resets the AXI and APB
ports, so there is no second reset domain and no crossing. Control state is
reset. Datapath registers that are always written before they are read
(operand lanes, partial sums, RAM contents) are not, and the testbench starts
them from random values to show that nothing depends on them.

Sequencer
---------

``fnp_cmd`` fetches up to four commands per AXI burst through the DMA's read
path and keeps them in a small buffer. The decoder applies ``LOOP``,
``PARAM`` and ``CONFIG`` to its own state and gives every ``CONTRACT`` a full
copy of its loop nest and resolved formats, so a later ``LOOP`` never reaches
back into a command already decoded. An illegal command is marked and moves
on in index order.

The scoreboard keeps eight commands. Each entry holds up to four read and
three write regions (a ``CONTRACT`` uses two of each, a DMA command one of
each). The head issues when no older unretired command has a conflicting
region. Commands retire out of order on completion pulses from the DMA engine
and the accumulation memory, each tagged with the scoreboard entry.

A contraction is expanded by a six-level loop counter. Each level keeps
running sums of its increments, so a step costs adds, never a multiply. The
expander runs at least 16 steps ahead of issue. For each step it decides,
from a copy of the hold-entry tags as they will stand when that step issues,
whether the step installs a new block. If so, a block request goes to the
unified memory at once, so the fetch is well under way before the step
reaches the issue stage.

The issue stage is the only stall point of the contraction path. A step
issues when every block it installs has arrived in staging, it has a
writeback credit for each drained row it causes, its slot was not used by
the previous three steps, no update of the same accumulation row reaches the
accumulation memory within ``ACC_UPDATE_GAP`` cycles of its own, and no mode
change or stationary preload is waiting for the engines to drain. Steps
issue in loop order. An earlier plan had one queue per slot so that a late
operand would not hold the other slots, but that let memory timing change the
order of updates to an accumulation row and let a slot that ran ahead replace
a held block that a delayed slot still needed. In loop order a late operand
still costs only the cycles it is late, because two steps of one slot are
always four steps apart and the PE adder output is forwarded.

Every latency after the issue stage is fixed (``DNET_LATENCY``,
``CE_CHAIN_LATENCY``, ``CE_OS_DRAIN_DELAY``, the reduction network's latency
and the accumulation pipeline), so the issue stage knows the cycle in which
each update reaches the accumulation memory and can space updates of one row.

Unified memory
--------------

The unified memory has one bank per engine, 2048 words of 128 bits each,
behind the single-port RAM wrapper (eight 256 x 128 macros a bank). The
1R1W wrapper returns the old word when a read and a write meet on one
address. Word address ``W`` maps to row
``W[15:5]`` and bank ``W[4:0] ^ (H * W[15:5])``. The matrix ``H``, how it
was chosen, its worst cases and the wait bounds of every port are in the
document "Unified-memory bank map". Every requester
presents at most one word to a bank in a cycle and each bank grants
round-robin, so the wait of every request is bounded. Read data returns at a
fixed latency and each port reassembles its blocks in order.

Distribution networks
---------------------

Each ``fnp_dnet`` receives fetched blocks into a staging queue. A step that
installs a block pops the staging head into its hold entry in the same cycle
in which it uses it, which is why no earlier step can ever see the new data.
The held vector passes the transpose layer, seven butterfly stages of per-lane
2:1 multiplexers (strides 64 down to 1) and the mask stage, which is the
eighth stage of the log2(N) + 1 network. The route bits of every stage come
from the pattern, group size and offset of the step. A pattern in which each
bit of the source lane is either the same bit of the output lane or a
constant routes without conflict, because each stage then only decides
whether its bit is taken from the lane itself or from its partner.

Engines
-------

An engine has 4 x 4 PEs, each with one ``fnp_mac`` (BF16 x BF16 + FP32 in
four pipeline stages, one rounding), four slot accumulators, four stationary
registers and four drain registers. In output-stationary mode the slot number
advances with every step, so a slot's accumulator returns from the adder
exactly when its next step arrives. A tile's last step moves the slot's 16
sums into the drain registers, and the engine sends them out one PE row a
cycle while the next tile runs. In weight- and input-stationary modes the
streaming operand of PE row (or column) ``i`` is delayed by ``4i`` cycles so
that it meets the partial sum from the previous PE, and each engine emits four
chained sums a step.

Reduction network and accumulation memory
-----------------------------------------

The reduction network's transpose layer moves the engine index bits of a
reduction group to the top of the lane index. The following stages fold the
upper half onto the lower half with FP32 adders, the highest stride first, so
the add order is fixed by the group size alone. Stages that a reduction does
not use pass their lanes through a register of the same latency.

The accumulation memory has one 1R1W bank per eight lanes, so an update of a
row touches every bank once and never conflicts. Its read-modify-write
pipeline forwards the newest value of a row until that value has been
written. Drained rows are converted and packed into a writeback buffer whose
free entries are returned to the issue stage as credits.

DMA engine
----------

Reads use one AXI ID per outstanding burst, up to 16. Returning beats land by
ID in a 32-slot landing buffer. A burst is requested only once a landing slot
is reserved for it, because a burst that returns early must never find the
buffer full while an older burst is still owed. The realigner drains slots in
order and turns unaligned DRAM rows into whole unified-memory words. Writes
use one ID, up to eight bursts of up to 32 beats, with exact strobes. On abort
no new address is issued, read data is discarded and every issued write burst
is completed with its strobes low.

Errors and abort
----------------

An illegal command is found at decode but only stops issue when it reaches
the head of the scoreboard, so everything before it completes. An AXI error
stops issue at once. In both cases the commands already issued finish, and
the sequencer records the failing index and the first index that did not
issue. Abort is a level that every unit sees. It blocks every memory write
from the cycle it arrives, empties the queues and waits for the AXI
responses still owed.
