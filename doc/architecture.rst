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

A reset may last a single cycle, so the assertions never compare what came
before a reset with what follows it. A check that reads an earlier cycle
(``$past``, ``$stable`` or a delay in its sequence) holds off until the edges
it looks back over have all passed out of reset. The count of those edges
comes from ``fnp_cycles_since_reset``, a flop beside the design's own, so it
sees the reset at the same edge as they do. Registers and counters kept only
for checks are reset like control state.

Sequencer
---------

``fnp_cmd`` fetches up to four commands per AXI burst through the DMA's read
path and keeps them in a small buffer, which decode reads through two output
registers. Commands still returning at a CTRL clear or a ``RING_TAIL`` write
are counted as stale and dropped when they arrive. A fetch request that the
DMA engine has not yet taken at a ``RING_TAIL`` write stays presented, as the
handshake requires, and its commands are counted as stale with the others. The count is in whole
commands, so a command whose first beat has arrived and whose second is
still on its way is dropped as a whole. Under abort the DMA engine still
delivers the fetch bursts it has issued, and the fetcher follows them only
to report an error response taken before the abort (see Error reports
under DMA engine), dropping their commands. It zeroes its request credit when
the abort starts, and its stale count and beat position in the first cycle
after the abort, which also forgets a request that the engine had taken but
not yet issued. The decoder applies ``LOOP``,
``PARAM`` and ``CONFIG`` to its own state and gives every ``CONTRACT`` a full
copy of its loop nest and resolved formats, so a later ``LOOP`` never reaches
back into a command already decoded. An illegal command is marked and moves
on in index order.

The scoreboard keeps eight commands. Each entry holds up to four read and
three write regions (a ``CONTRACT`` uses two of each, a DMA command one of
each). A new entry compares its regions with the older unretired entries in
the cycle after its allocation, and it cannot issue before that compare is
registered. The entries taken into the compare are those live and not
retiring in the allocation cycle, and a retirement in the compare cycle is
masked out of the result, so no dependency outlives its retirement. The head
issues when none of its dependencies is left. Commands retire out of order on completion pulses from the DMA engine
and the accumulation memory, each tagged with the scoreboard entry.

A contraction is expanded by a six-level loop counter. Each level keeps
running sums of its increments, so a step costs adds, never a multiply. The
expander runs up to 32 steps ahead of issue, with 32 staging credits per
operand, and the issue stage keeps its steps in a RAM behind a four-entry
flop head. The expander takes the next ``CONTRACT`` in the cycle of the
previous command's last step, so consecutive commands whose regions the
scoreboard lets through issue without a gap, and a command's hold-entry
invalidate goes out with its first step rather than a cycle ahead of it.
For each step it decides,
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
issue in loop order. One queue per slot would keep a late operand from
holding the other slots, but it would let memory timing change the order of
updates to an accumulation row and let a slot that ran ahead replace a held
block that a delayed slot still needed. In loop order a late operand
still costs only the cycles it is late, because two steps of one slot are
always four steps apart and the PE adder output is forwarded.

Every latency after the issue stage is fixed (``DNET_LATENCY``,
``CE_CHAIN_LATENCY``, ``CE_OS_DRAIN_DELAY``, the reduction network's latency
and the accumulation pipeline), so the issue stage knows the cycle in which
each update reaches the accumulation memory and can space updates of one row.

Unified memory
--------------

The unified memory has one bank per engine, 2048 words of 128 bits each,
behind the single-port RAM wrapper (eight 256 x 128 macros a bank). Word
address ``W`` maps to row ``W[15:5]`` and bank ``W[4:0] ^ (H * W[15:5])``.
The matrix ``H``, how it was chosen and its worst cases are in the document
"Unified-memory bank map". Six requesters share the banks: fetch A and B,
writeback, DMA read, DMA write and the vector port. Each bank does one access
a cycle.

No queue in the memory holds a data word. Read requests leave only addresses
and tags in the bank queues, and the bank's read port writes each word
straight into the block assembly of its requester. A write request waits in
a two-entry buffer of its port, and each bank takes a
word from the buffer in the cycle it grants it. Every ready that leaves the
unit comes from a register, so no path runs from the bank arbitration into
another unit.

Reads
~~~~~

A read port gives every accepted request a tag, which is also the request's
row in the port's assembly RAM. A request enters the dispatch register when a
tag is free and the dispatch register is empty or finishing. The fetch stage
(``fnp_umem_fetch_gen``) and the DMA read port keep a skid register in front
of it, so their ready is a register, and a request that finds the dispatch
register busy waits there without adding a cycle to an idle port. In the next
cycle the dispatch
register splits it into words and pushes each word into the queue that the
port keeps at the word's bank, up to four words into one bank a cycle (two for
the DMA read and vector ports). An entry holds the bank row, the tag and the
word index (20 bits for a fetch port). A word named twice is read twice, so
every word has its own column.

Each cycle every bank picks one candidate among the queue heads of the four
read ports and the words presented by the three writing ports (the vector port
reads or writes). The pick is round-robin over the six requesters, except that
when both fetch ports are candidates and one head is younger than the other,
the younger one waits. Age is the distance of the head's tag from the oldest
tag still outstanding in that port. On a tie both contend, so the oldest
request of either fetch port never waits for the other.

The winner is registered in front of the RAM, and two cycles after the
grant the bank's read data is written into the requester's assembly at the
word's tag and column. A fetch port's assembly has 16 columns of two lanes,
and each lane is a 1R1W RAM of 32 rows of 128 bits, so a column can take two
words in one cycle. A word is a candidate at its bank only while it holds a
lane of its column for that cycle. The heads of one column at different
banks always have different tags, and a head holds a lane when fewer than two
heads of its column are older (none for the DMA read and vector ports). Every
pair of banks is compared once, and a count per bank that stops at two gives
the lane. The oldest request of a port therefore always holds lane 0. Each
queue keeps its head entry, its free space and its valid flag in registers,
and the port keeps the age of every head in a register. The ages of the
three possible next heads (the kept head, the entry behind it and the first
pushed word) are formed before the grant, which only picks one, so the loop
from a grant to the next cycle's requests starts at the age compares. The DMA
read and vector ports have one lane a column, and their assemblies are
32-row register-file macros.

A fetch block of consecutive words (one row, or rows that follow each other
without a gap) that starts 1 to 15 words after the previous block of the same
port, also consecutive, does not read the words the two share. The port keeps
its last block in an output register and takes those words from it, shifted
by the distance. A stride-1 walk therefore reads one new word a block instead
of sixteen. The previous block must have been read with no write anywhere in
the memory since, so any granted write turns reuse off, from the cycle after
its grant, until a block has read all of its words again. A block taken in
the grant cycle reads its other words after the write has landed, as if it
had been taken one cycle earlier. Reset and abort turn it off in the same way,
because a requester may drop its outstanding blocks on abort and the first
block after the restart must not lean on them. Every word that the new block
takes over must also have been enabled in the previous block, since a
disabled word leaves zero in the output register.

An arrival mask per tag records which words have been written. When every
enabled word of the oldest request has arrived, its row is read from every
lane and the block leaves the port in the next cycle, each word from the
lane it was written into.

Without a conflict, read data leaves six cycles after acceptance:

=====  ========================================================
Cycle  Step
=====  ========================================================
0      Request accepted
1      Dispatch register pushes the words into the bank queues
2      Bank grants the queue head
3      Access register drives the RAM
4      RAM read data is written into the assembly
5      Oldest request is complete, assembly row read
6      Block or read data at the port
=====  ========================================================

``UMEM_READ_LATENCY`` therefore stays 6.

Writes
~~~~~~

Writeback, DMA write and vector requests enter a two-entry buffer
(``fnp_umem_write_buffer``). Ready is the buffer not being full, so a
requester hands over one request a cycle while the buffer drains and sees
nothing of the banks. The bank of every word is computed from its address on
the way into the buffer and stored beside it. The banks and word enables (for
the vector port also the write flag and the addresses, which the row check
reads) sit in two slots of their own, read through copies of the data's
pointer, one for every 16 field bits, so the select that lies on the bank
requests drives only these fields and not the wide data. The vector port's
row check does not wait for that select: it compares the addresses of both
slots, each from its own registers, and a one-hot copy of the pointer picks
the result. The accept, which comes late from the grants, loads
only the pointers and valid flags. A bank request then leaves the buffer
through that select, a 5-bit compare and a wide OR. The buffer behaves exactly
as a two-entry FIFO. For each bank the buffered request offers its
lowest-numbered enabled word that has not been granted yet, and the bank takes
the data from the buffer in the cycle it grants the word. The buffer moves to
its next request in the cycle the last enabled word is granted. The done pulse
follows two cycles after that grant, three cycles after the requester's
handshake when nothing else asks for the banks. Words granted before the last
one are already in their RAMs, so another port can see part of a write before
its done pulse. While abort is high, a write in the access register is dropped
at the RAM.

A vector request, read or write, passes the same buffer, so vector reads
take one cycle more than the other read ports. A buffered vector write is
presented to the banks once the vector port has a free tag and no older read
is left in its dispatch register after that cycle. This write permission is
a register, so nothing of the dispatch register's progress reaches the bank
arbitration in the cycle it is made. The register is set for the next cycle
when a tag will be free and the dispatch register will then be empty or
finishing. For a read accepted in this cycle we cannot know yet whether it
finishes in the next one, because that depends on the next cycle's grants,
so it counts as finishing only when each of its banks gets at most two of
its words (one push) and has room for them after this cycle's pushes, with
pops not counted. Pushes only ever use the registered room, so the room
left is never negative. The write can therefore start a cycle later than
the dispatch register would allow, never earlier. Alternating reads and
writes therefore keep one access a cycle while each read fits one push a
bank and the queues have room for it. A write takes its tag in the cycle
its last word is granted, so no tag is claimed while it is presented, and
once set the permission stays set until then: no read is accepted behind
the write, so the dispatch register only empties and tags are only freed.

Each word of the write waits only while a vector read of the same bank row
is still in the dispatch register or in the vector port's queue at that
bank, so an in-place update reads every word before it writes it. The row
check starts from registers only: the buffer head with its stored banks,
the dispatch register and the queue entries.

The vector port has one place in each bank's arbitration, for a read head
or a write word. The write word goes first unless the read head belongs to
the oldest outstanding request of the port. Every read in the dispatch
register or a queue is older than the buffered write, and nothing behind
the write is accepted before its last word is granted, so the loads that
run ahead of an in-place operation do not hold its writes back, and the
oldest read keeps its bound. Vector reads and writes share one ring of
eight tags, so read data and done pulses leave in acceptance order, and a
write holds its tag until it is the oldest. Alternating 8-word reads and
writes at distinct addresses are accepted one a cycle when they meet no
conflict (the unit testbench asks for at least 0.95 accesses a cycle).

Depths and bounds
~~~~~~~~~~~~~~~~~

============== ===== ============ ========= ===========
Port           Words Tags         Queue     Lanes
============== ===== ============ ========= ===========
Fetch A, B     16    32           16 a bank 2 a column
DMA read       2     8            4 a bank  1 a column
Vector         8     8            4 a bank  1 a column
Writeback      32    none         buffer    none
DMA write      2     none         buffer    none
============== ===== ============ ========= ===========

Three wait bounds are RTL assertions, and the request proof checks the
second with two banks:

* A port's place at a bank is granted within six cycles (``NUM_PORTS``) of
  holding a candidate there, because the round robin can serve the five
  other requesters first when both fetch heads tie in age. A fetch head that
  the age rule holds back is not covered by this bound but by the next, and
  neither is a vector read head that is not its port's oldest request, since
  the vector port's place goes to a write word first.
* The oldest request of a read port, the vector port included, finishes
  within ``6 * WORDS + 8`` cycles of becoming the oldest, because its words
  are at their queue heads, always hold their lanes and, at the vector port,
  go ahead of every write word.
* A writeback or DMA write request is accepted within ``6 * WORDS + 8``
  cycles of reaching the head of its buffer. A vector write first waits for
  a tag and for the reads ahead of it, so its bound is the second one, from
  the cycle it becomes the vector port's oldest request.

Budget
~~~~~~

The 32 banks supply 32 words a cycle, and two fetch ports that each take a
new block every step ask for all 32. Only a bank that is busy every cycle
keeps up, so the bank map must spread the two streams evenly and the
arbitration must serve the words that are needed soonest. The age order, the
two lanes, the reuse of the previous block and the queue depth of 16 were
chosen with a cycle model of the queues, and the document "Unified-memory
bank map" gives the model's comparison and the stride sweeps. With one lane
a column, the 16 columns of a fetch port become a second resource that is as
busy as the banks, and the model stalls several times as often.

The fetch queues hold addresses and tags, about 20,000 bits at full size,
and no fetch data. A large share of the unit's cells are multiplexers: those that
bring a bank's word to an assembly lane (64 lanes of 128 bits, each choosing
among 32 banks) and those that bring a buffered word to each bank. The unit
stays above the aim of well under 500,000 cells (its count is in the README,
section "Measured results"), because the three changes that would cut these
most each cost throughput in the fetch-path cycle model (``make
umem-stream``, 353 stall cycles as built): choosing the lane by a bank bit
(about 60,000 cells less) gives 535 stall cycles, two pushes a bank instead
of four 1,504, and one lane a column 1,936. The fetch assemblies add 128
register-file macros of 64 x 64 bits, two for each lane, and the DMA read
and vector assemblies 20 more.

The timing of the unit rests on a few choices. Every bank request of a
writing port starts at a register: a buffer register, the vector port's
write permission register or the registers of the row check. The fetch stage
decodes the row shift as a request enters it, into one-hot flops of its own
for every word, which keeps that decode off the path into a fetch port's
dispatch register. The write buffers keep the request fields
apart from the data (see Writes), and a write port picks the first open word
of each bank with a prefix OR, with the bank request and the left-over flag
formed beside it. The unit's margins, alone and in the full-size run, are
given in the README, section "Measured results".

Distribution networks
---------------------

Each ``fnp_dnet`` receives fetched blocks into a staging queue. A step that
installs a block pops the staging head into its hold entry in the same cycle
in which it uses it, which is why no earlier step can ever see the new data.
Abort empties the staging queue and the hold entries, and blocks that the
unified memory still returns while the abort is held are dropped, so the
next command installs only its own blocks. The held vector passes the transpose layer, seven butterfly stages of per-lane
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

Every delayed stage takes its control from the engine's step history, which
holds the last 16 steps in a shift line. The stage of PE row (or column)
``i`` reads entry ``4i - 1`` (the step issued ``4i`` cycles earlier), so each
tap is a fixed wire. A ring with a read pointer would put the pointer's
fan-out over every tap on the path into the update output. The engine's
worst paths lie in the MAC, and its margins, alone and in the full-size run,
are given in the README, section "Measured results".

The MAC's four stages are operand capture, decode with multiply and addend
alignment, add and leading-zero count, and normalize and round. The first
stage only registers the operands, because the engine's mode and slot selects
in front of it already take most of the cycle. The addend enters at the first
stage like the operands, so the accumulate loop (addend in to sum out) is
exactly ``MAC_LATENCY`` cycles, the four slots that a PE interleaves.

Reduction network and accumulation memory
-----------------------------------------

The reduction network's transpose layer moves the engine index bits of a
reduction group to the top of the lane index. The following stages fold the
upper half onto the lower half with FP32 adders, the highest stride first, so
the add order is fixed by the group size alone. Stages that a reduction does
not use pass their lanes through a register of the same latency. Every FP32
adder here and in the accumulation memory takes ``FADD_LATENCY`` (3) cycles.
It orders the operands by exponent and aligns both significands, keeping
the smaller one, then adds and counts leading zeros, then normalizes and
rounds. With equal exponents the
difference can come out negative, and the adder then takes the reversed
difference, which avoids a full magnitude compare in the first stage.

The accumulation memory has one 1R1W bank per eight lanes, so an update of a
row touches every bank once and never conflicts. An update is registered on
entry, because its row read drives the read enables of every macro, and the
old row is registered again before the adders, because the macro-row select
and the forward select leave no time for the adders' first stage. A drained
block therefore reaches the writeback buffer ten cycles after its update.
The read-modify-write pipeline forwards the newest value of a row until that
value has been written. A write that lands in the cycle of the update's row
read, or in the cycle after, is taken into the old-row register, and a write
in the cycle in which the update enters the adders is taken straight from
the adder outputs. Drained rows are converted and packed into a writeback buffer of
``WB_ENTRIES`` (64) blocks, whose free entries are returned to the issue
stage as credits. A drained row of several segments is still one block and
one credit, because every word carries its own address. The segment bases
(drain address plus segment times segment stride) are registered a stage
before each word adds its place in its segment. With 8 entries a 16-row tile
waited about one writeback round trip for credits. The buffer fills the
64-word depth of its macros.

Engine tiling
-------------

This section was written as a plan and reviewed before its RTL (design
review rows 27 to 37). The RTL now builds the part that output-stationary
work needs, which is all that the reference layer uses at ranks 8 and 32:
the engine grid with band and grid routes, slot tiling with K split,
drain segments with writeback addresses per word, reductions over a lane-bit
field at positions 0, 2 and ``log2 LANES - g`` with adders in every fold
stage, the pair fold of the extra stage, 64 writeback entries, the
invalidate with the first step and the next ``CONTRACT`` taken in the last
step's cycle, and for WS and IS the preload path beside the compute path
with the network and slot orders, mode changes without emptying the
engines and the output compare that stands for the map of engine output
cycles. Where the built design departs from the reviewed plan, the
subsections below say so. ``make test-top_perf_b2b_ws`` and
``test-top_perf_b2b_is`` miss their targets, by 67 and 18 idle cycles,
and every one of those cycles is a
compute step that waits for a writeback credit (see the first bullet under
"Issue without idle cycles"). Figures called planned come from the planning
model (``python3 dv/model/fnp_tiling.py``), not from a measurement. What
the RTL reaches is the figure of ``make test-top_perf_ttlayer``: 92.8%
combined, 89.2% forward and 94.7% backward, against the planning model's
91.2%, 96.2% and 94.5%, with the per-step figures in the document
"Reference TT layer".

The reference layer loses most of its cycles for three reasons. Every step
fills the 32 engines with the same 4 x 4 outer product shape, so a narrow
or K-last operand leaves engines idle or makes the multicast routes repeat
products. A 16-row tile's drained rows need 16 writeback credits, and with
8 entries the tile's third slot waits about one writeback round trip (60
cycles from issue to a landed row) for the first credits, about 65 idle
cycles before the next tile (``WB_ENTRIES`` is 64, see "Issue without idle
cycles"). And the
reduction network can only add whole engines, at the low engine bits.
The plan lets host software cut the engine array into a grid per command,
keeps the issue stage busy across tiles and commands, and lets the reduction
group sit anywhere in the lane index.

Engine grid
~~~~~~~~~~~

The five bits of the engine index are split into three fields: ``er``
(``Er`` engines), ``ec`` (``Ec`` engines) and ``ek`` (``Ek`` engines), each a
power of two with ``Er * Ec * Ek = 32``. The command does not name the
fields. They follow from the route patterns of the two operands, which is
why no engine needs to know its place in the grid. Engine ``(er, ec, ek)``
takes A lanes of group ``(er, ek)`` and B lanes of group ``(ec, ek)``:

==== =============================== =============================== ==================
Mode A lane ``i`` (PE row ``i``)     B lane ``j`` (PE column ``j``)  Outputs a step
==== =============================== =============================== ==================
OS   ``A[4 er + i, ek]``             ``B[ek, 4 ec + j]``             ``4 Er x 4 Ec``,
                                                                     ``Ek`` k
WS   ``A[er, 4 ek + i]`` streamed    preload of PE row ``p``:        ``Er`` rows of
                                     ``B[4 ek + p, 4 ec + j]``       ``4 Ec``
IS   preload of PE column ``p``:     ``B[4 ek + j, ec]`` streamed    ``Ec`` columns of
     ``A[4 er + i, 4 ek + p]``                                       ``4 Er``
==== =============================== =============================== ==================

Indices are relative to the step's block offsets. With ``Ek = 1`` this is
the plain ``Er x Ec`` grid: every engine computes different products, and
a narrow operand (8 output columns, or a K-last B with at most 16 rows in a
block) is matched by a small ``Ec`` and a large ``Er``, so no route repeats
a product. With ``Ek > 1`` the ``Ek`` engines of one ``(er, ec)`` take
different k, and the reduction network sums them. OS then covers the steps
whose two operands are both K-last (B1, B3, B6), where a plain grid gets
only 16 distinct rows from each block and cannot use more than 16 engines.

The order of ``er`` and ``ec`` in the engine index is fixed by the mode,
and ``ek`` may sit anywhere. In OS and WS the lane of an engine's output is
the PE column ``j``, so ``ec`` sits below ``er``. The reduced lanes are then
``(j, ec, er)``, and a drained row is ``Er`` segments of ``4 Ec``
consecutive output values, one output row each. In IS the lane of an
engine's output is the PE row ``i``, so ``er`` sits below ``ec``, the
reduced lanes are ``(i, er, ec)``, and a drained row is ``Ec`` segments of
``4 Er`` values. For example, IS with ``Er = Ec = 2`` drains segments of 8
lanes, the first holding rows 0 to 7 of column 0. The OS order would have
put rows 0 to 3 of two columns into that segment.

Route patterns
~~~~~~~~~~~~~~

Two patterns join identity, broadcast and the two multicasts. Like those,
their route bits come from the pattern, two sizes and the offset, and the
transpose layer in front is unchanged. ``L`` is the group size log2 of
today, ``S`` is a new skip size log2, and ``L + S`` is at most log2
``LANES`` (7 at full size, 4 in the 16-lane proofs and the four-engine
build):

* band, ``q(o) = (o & ~M) | (offset & M)`` with ``M = (2^S - 1) << L``,
  which gives every lane the same offset bits in a band of ``S`` bits above
  the low ``L`` bits and keeps the bits above the band,
* grid, ``q(o) = (offset & H) | ((o >> (L + S)) << L) | (o & (2^L - 1))``
  with ``H`` the top ``S`` lane bits, which drops the ``S`` bits above the
  low ``L`` bits of the output lane and moves the bits above them down.

Grid is what gives one operand to a row of engines while the other one
varies. For example with ``Ec = 8`` the A lane of engine ``e = 8 er + ec``
is ``o = 32 er + 4 ec + i``, and grid with ``L = 2``, ``S = 3`` turns it into
``4 er + i``, so every engine of row ``er`` receives the same four A values.

A butterfly stage of stride ``2^k`` decides, on the lane ``x`` it outputs,
whether ``x`` takes its partner ``x ^ 2^k``. Along the path of output lane
``o``, the bits of ``x`` from ``k`` up are still those of ``o`` and the bits
below ``k`` are already those of the source, because the stages run from the
highest stride down. A route is therefore conflict-free when every source
bit ``k`` is a constant or a copy of an output bit at position ``k`` or
higher. Band copies every bit to its own position, as the existing patterns
do, so its stage bit is ``M[k] && offset[k] != x[k]``. Grid copies output
bit ``k + S`` to source bit ``k`` for ``L <= k < log2 LANES - S``, so its
stage bit is ``x[k] != x[k + S]``. That is a constant of the lane position
and the value of ``S``, so it costs a small multiplexer of constants per
lane and stage, and the 2:1 data multiplexers stay as they are. From
``log2 LANES - S`` up the stage bit is ``offset[k] != x[k]``, and below
``L`` it is 0. The route proof (``dnet_route``, unbounded at 16 lanes) adds
both patterns with every ``L`` and ``S``, and the route reference of the
model gets the two formulas.

Slots and K split
~~~~~~~~~~~~~~~~~

In OS the four slots take four output blocks of ``4 Er x 4 Ec``, one after
the other in every group of four steps, as today. Host software picks
whether they lie along M or along N (the loop level of the slot increments
the A or the B block address).

When the number of output blocks is not a multiple of four, the remaining
blocks go to a command of their own whose slots split K. A block split into
``P`` parts (four when one or three blocks remain, two when two remain)
gives part ``q`` the k-steps ``q``, ``q + P``, ``q + 2P`` and so on. The
part level is then the innermost level, with a trip count of ``P``,
ACC_REDUCE set, a row increment of 0 and a k increment of one k-step, and
the k level above it advances ``P`` k-steps. The first part overwrites the
accumulation rows, the others add to them in slot order, and the last one
drains. For example M = 12, K = 5, N = 8 on a 4 x 8 x 1 grid is a single
block of five k-steps. Slot 0 takes k-steps 0 and 4 and slots 1 to 3 take
one each, whereas runs of two k-steps a slot would leave slot 3 with only
absent k.

Every part must hold a present k, and K is split only when a command has
at least ``P`` k-steps. An update without a present lane changes nothing,
and a drain takes its present lanes from the update that triggers it, so an
empty first part would leave old data in the rows and an empty last part
would never drain them. The decoder cannot tell which k are present, so this
is a rule for host software, and the planning model checks it on every plan
(``python3 dv/model/fnp_tiling.py --check``). We did not take a drain's
present lanes from the row instead, because that needs a present bit for
every element of the accumulation memory and changes today's drain rule.

Drain segments
~~~~~~~~~~~~~~

A drained row (an OS row, or a WS or IS chain update) may hold several
output rows. The new CONTRACT field drain segments log2 (``G``) cuts the
reduced vector of ``LANES >> g`` lanes into ``2^G`` segments of
``LANES >> (g + G)`` lanes. Segment ``s`` of a row is written from drain
address ``+ s * PE_DIM * pitch`` in OS (segment ``er`` holds output row
``4 er + i``) and ``+ s * pitch`` in WS and IS, where pitch is the drain row
pitch that today applies to OS only. The output lanes value and its tail
count the lanes of one segment, so an update writes lanes
``s * (LANES >> (g + G)) + x`` for every segment ``s`` and every ``x`` below
the output lanes. The accumulation memory turns a drained row into one
writeback request whose words carry their own addresses, so a row costs one
credit whatever its segment count, and the unified memory's write port,
which already picks a bank per word, takes the address from the word instead
of adding the word index to one base.

With ``G`` above 0 a command must also keep two rules, or it is illegal:

* A segment is whole words (a multiple of 8 BF16 or 4 FP32 lanes).
* The segments of a row do not overlap. The segment spacing
  (``PE_DIM * pitch`` in OS, pitch in WS and IS) is at least the number of
  words that the output lanes fill, and ``2^G - 1`` spacings plus those
  words fit in the 2^16 words of the address space, so that no segment wraps
  onto another. OS with ``G = 2`` and a pitch of 0, for example, would put
  the four segments of a row on the same words of one request.

Drains of different updates can still meet on a word, and the later step
wins, as today.

Reduction in lanes
~~~~~~~~~~~~~~~~~~

A reduction group becomes ``2^g`` lanes, ``g`` from 1 to log2 ``LANES``,
whose index bits are the field ``[p, p + g)`` of the lane index, so
``p + g`` is at most log2 ``LANES``. The transpose layer moves that field to
the top bits and the other bits down in their order, and the fold stages
then add the upper half onto the lower half with the highest stride first,
exactly as today. The add order is therefore still fixed by ``g`` alone
(for ``g = 2`` the sum is ``(x0 + x2) + (x1 + x3)`` over the group members
``x``). Today's engine groups are the case ``p = 2``, and a command that
leaves the new fields at 0 keeps its meaning. The stride-2 and stride-1
stages get their adders (2 and 1) and fold when ``g`` is 6 or 7, which is
the case when a group includes lane-in-engine bits.

The extra stage becomes a pair fold for commands with PAIR. The two updates
of a pair come from the two indices of loop level 0. That level must have a
trip count of 2, neither PE_REDUCE nor ACC_REDUCE, no output-lanes tail,
and accumulation row, lane offset and drain address increments of 0, so the
two updates have the same row, lanes, flags and drain address. The stage
keeps the reduced lanes of the update with index 0 and adds those of the
update with index 1 to them lane by lane, earlier plus later, with one
rounding and the present-bit rules of an add. Only the sum goes on, with the
row, ``acc_first``, ``acc_last`` and drain address of the later update, so
the accumulation memory sees one update and a drain takes its present lanes
from the sum. A pair therefore never spans two commands. Updates of other
commands that reach the stage between the two halves pass it unchanged, and
abort drops a held half. PAIR needs a reduction (``g >= 1``), so the stage
needs adders on 64 lanes only, and a command whose PAIR breaks any of these
conditions is illegal.

PAIR serves WS and IS commands that stream two slots with two halves of K
for the same output rows in consecutive steps, and it halves their
accumulation updates. The lane proof (``rnet_lanes``) is extended to every
``(p, g)`` and to PAIR, and still checks that every partial-sum lane reaches
exactly one output.

Note that the lanes of one engine always hold different outputs in every
mode, because an engine gets four A and four B values a step and A lane
``i`` is shared by PE row ``i``. A column of a WS engine can therefore not
take a K range of its own, and a narrow N in WS is better taken by IS, or by
OS or WS with K split over engines (``Ek``). The lane-in-engine groups are
kept because they make the network uniform and cost only three adders.

Issue without idle cycles
~~~~~~~~~~~~~~~~~~~~~~~~~

The issue stage keeps its rules and loses its waits:

* ``WB_ENTRIES`` is 64. A credit is still taken at issue and returned when
  the row has landed, and the round trip is about 60 cycles, so 64 credits
  cover the tiles in flight down to tiles of 16 cycles
  (``16 * ceil(60 / 16) = 64``). The buffer holds 64 entries of 32 words
  and their addresses in the 1R1W RAM wrapper. That figure holds for OS
  drains. A WS or IS chain update reaches the reduction network 12 cycles
  later, and a stream of them that drains a row every step, as in
  ``make test-top_perf_b2b_is``, needs about 73 credits, so it waits for
  credits on about one step in eight after the first 64. A trial with 128
  entries (not taken in) gave 6 idle cycles in that test and 11 in
  ``test-top_perf_b2b_ws``, where every step also fetches a 16-word A block
  and the bank load of fetch and writeback together stalls some blocks. With the untiled plan of the
  reference layer, 32 entries instead of 8 took ``make
  test-top_perf_ttlayer`` from 20.7% to 24.9% combined.
* The invalidate of a command's hold entries is applied in the cycle of its
  first step, since the distribution network already empties the entries
  before a same-cycle install. Before, this cost one cycle per command.
* The loop expander starts the next ``CONTRACT`` as soon as the previous one
  has been expanded, so its first blocks are fetched while the previous
  command still computes, and its first step issues in the cycle after the
  previous command's last step. The scoreboard already lets commands with
  disjoint regions through. Host software takes accumulation rows in turn
  (as the reference layer does today), so consecutive commands never share
  a row region, and the slot, drain-register and ``ACC_UPDATE_GAP`` rules of
  the issue stage apply across commands as they do inside one, because their
  history is not reset between commands.
* In OS a tile's drain leaves one PE row a cycle while the next tile runs.
  A tile of four slots and ``k`` steps a slot ends 16 rows, so the reduction
  network is never the limit while ``k >= 4``. With ``k < 4`` a tile takes
  16 cycles.
* A mode change does not wait for the engines to empty. The engine has no
  mode register: every operation takes its mode from its own step in the
  engine's step history, at issue as well as when its result leaves the MAC,
  so operations of two modes can share a MAC pipeline. What must not happen
  is two operations entering one PE in the same cycle. A WS step issued in
  cycle ``u`` uses PE row ``i`` in cycle ``u + 4i``, an IS step PE column
  ``j`` in cycle ``u + 4j``, and an OS step every PE in its own cycle. The
  issue stage therefore keeps one count per stationary mode, the cycles
  until the last WS (IS) step has left PE row (column) 3, and a step of
  another mode waits until that count is zero. A step of another mode
  follows WS or IS after ``(PE_DIM - 1) * MAC_LATENCY`` (12) idle cycles,
  and WS or IS follows OS without an idle cycle.
* The reduction network takes one vector a cycle, and an engine sends one.
  OS drains already follow one another in the order the issue stage
  computes for them, and the PE rule above puts every OS drain after the
  chain results of earlier WS and IS steps (an OS step issues 13 or more
  cycles after the last of them, and its first row leaves 10 cycles after
  issue against 22 for a chain result). So the map of engine output cycles
  reduces to one compare: a WS or IS step waits while the end of the OS
  drains still queued in the engines falls after its own chain result.
  With tiles of four or more steps a slot this never holds.

Stationary preload
~~~~~~~~~~~~~~~~~~

Preload commands (kind 1) get their own expander and their own issue port.
A WS preload writes the stationary registers through the B network while a
WS compute step reads A through the A network, and IS is the mirror image,
so a preload can share a cycle with compute steps of its own mode. Host
software puts sets in turn into two pairs of slots: while slots 0 and 1
compute, slots 2 and 3 are loaded, four preload steps per slot (one PE row
or column a step).

A step now uses only the networks of its mode and kind: both for OS, A for
WS compute and IS preload, B for IS compute and WS preload. A step neither
fetches nor installs a block on a network it does not use, and it drives
neither that network's step valid nor its invalidate. Each network has its
own step valid and invalidate, and the engines take the compute control and
the preload control on two ports, each ``DNET_LATENCY`` after its operand
step.

A dispatcher between the scoreboard's contraction queue and the two
expanders takes ``CONTRACT`` commands in index order and sends each to the
compute or the preload expander. The preload path is a second loop expander,
a second operand stage with its own hold-entry tags and staging credits, an
eight-step queue and a small issue stage. Both expanders are the same module.
A command counts as finished when its last step has issued. Two orders keep
the two paths apart.

Network order. At any time only one path has blocks requested, staged or
held for issue on a network. The dispatcher holds a preload until every
earlier compute command that uses its network has finished, and a compute
command until every earlier preload on a network it uses has finished. An
OS compute uses both networks, a WS preload follows an IS compute and an IS
preload follows a WS compute, so a preload overlaps only compute commands of
its own mode. On each network, the requests, staging entries, invalidates
and steps then follow command index order, and a block that arrives belongs
to the one path that has requests outstanding there. Each operand stage
starts a command with the hold-entry tags of its networks empty, which is
what the network does at that command's first step. The later command
expands, and so fetches, only after the last step of the earlier one, so
that no network carries the blocks of both paths at once. That costs one block fetch (about 11 cycles)
and the preload's own steps wherever a preload has to follow a compute
command on the same network, which host software avoids by placing the
preloads of a mode ahead of the compute commands of the other modes (see
the mode-change cost in the interface specification).

Slot order. A preload step that writes slot ``s`` issues only after every
earlier compute command that reads slot ``s`` has finished, and once no
compute step in flight still reads the slot. The dispatcher derives the
slots that a WS or IS compute command reads from its slot base, the slot
increments and the trip counts (level ``l`` adds the multiples
``k * increment`` for ``k`` below ``min(trip, 4)``, modulo 4, and the sets
of the levels are added), so a command on slots 0 and 1 does not hold a
preload of slots 2 and 3. The dispatcher counts, per slot, the compute commands dispatched that read it,
and the compute issue stage counts those that have finished. A preload
takes the dispatched counts of its slots as tickets, and a preload step of
slot ``s`` waits until the finished count of ``s`` equals its ticket. For
example, in the sequence compute on slots 0 and 1 (c1), preload of slots 2
and 3 (c2), compute on 2 and 3 (c3) and preload of 0 and 1 (c4), c2 runs
alongside c1, but c4 waits for the last step of c1 even while c1 waits for
a late block and has no step in flight. The counters are 4 bits wide,
because at most eight commands are in the scoreboard between dispatch and
retirement. A CTRL clear and an abort set every count back to zero, together
with the staging credits, the hold-entry tags and the queues of both paths,
because a ticket that counted an aborted command would otherwise hold its
step forever.

The compute issue stage also keeps, per slot, the cycles until the last
issued compute step that reads it has read PE row (or column) 3, and the
mode of that step. A preload step that writes PE row (column) ``p`` issues
when that count is at most ``(PE_DIM - 1 - p) * MAC_LATENCY`` if the step
was of the preload's own mode, since row ``p`` of that compute step is read
``p * MAC_LATENCY`` cycles after its issue and a write in the cycle of the
read still lets the read see the old value. If the step was of the other
mode, the count must be zero. An IS preload of column ``p`` writes the PEs
``(0..3, p)``, and a WS step reads PE row ``i`` ``4i`` cycles after its
issue, so it reads one of those PEs in every line up to row 3. Such a
preload follows a WS compute command on the A network anyway, so the wait
overlaps its block fetch.

A compute command takes, as its ticket, the count of preloads dispatched
before it, and its first step issues only when the count of finished
preloads has reached that ticket. It therefore issues after the last step of
every earlier preload, not only of those that write its slots. Within one pair of slot sets the earlier preloads are exactly those
of its own slots.

Transposed fetches
~~~~~~~~~~~~~~~~~~

A transposed block reads 16 rows, and the bank map bounds its worst bank
load at 4 words against 1 for a plain block. The issue stage lets the first
step of a command that starts on idle engines (an empty step queue and no
step in the engines) go no earlier than ``UMEM_READ_LATENCY + 4`` cycles
after its first block request, whatever the shape. A plain idle start loses
one cycle, and a transposed first block that loses one bank cycle starts with
it. A transposed first block whose worst bank holds n words starts n - 2
cycles after a plain one, 2 cycles at the worst load of 4.

That evens out the start only. The run-ahead of the expander hides the
latency of later blocks, not a shortfall of bank bandwidth. When both fetch
ports take a new block every step, bank conflicts cost transposed fetches
more than plain ones, even with the step and staging queues 32 deep as this
plan assumes. In a trial with both queues at 32, ``make
test-top_perf_stride`` measured 3.9% to 4.2% at transposed strides 2, 17,
31 and 33 against 0 at plain stride 2, and ``make perf-sweep-stress`` measured
9.0% at transposed stride 44 (document "Unified-memory bank map", section
"Stride sweeps in the RTL"). The plan has no bank map or queue argument that
closes this gap, so the requirement that transposed fetches take the same
cycles as plain ones is still open under the plan for every contraction
that needs a new transposed block each step. The steps of the reference
layer fetch far less than that (see Budgets), and the planning model can
add a stall term for them.

Where planned contractions wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced the planned windows that miss (``make test-top_perf_stride_plan``
and ``make test-top_perf_transpose_contract`` at strides 1, 32, 33 and 64)
with a monitor of the issue stage, the operand stage and both fetch ports.
Four things set their figures.

Command fetch. The fetch buffer holds eight commands, and the fetcher never
asks for more than the buffer can take, so at 250 cycles of memory latency
it brings about one command every 31 cycles. A dense copy has four commands,
so a plain copy of 32 steps takes 139 cycles (4,444 for the window) and a
transposed copy of 16 steps about 135 (8,620). Every copy therefore starts
on idle engines, behind the idle-start floor, with no blocks fetched ahead.

Idle starts. In such a start the first blocks of both ports are requested
together. Once a word of a port has lost a bank, its own collisions
included, every cycle that the head step then waits for that port counts as
a conflict until a block arrives. The transposed misses are made of these
starts. At stride 1 the rows overlap, so a transposed A block names 7
distinct words 16 times (one word 4 times) and a B block 9 words 16 times,
and every naming is a read of its own. The B port takes a request a cycle,
but its blocks leave about one every 5 cycles, and the steps follow them.
At stride 64 a B block of 8 rows puts 2 words in each of 8 banks, and the B
port again delivers a block every 2 to 5 cycles until the step queue has
filled. The copies lose 7, 4.5 and 5 conflict cycles each at strides 1, 33
and 64.

Plain stride 64. The A and B blocks of the first steps of each copy fall
into the same 8 banks, 2 words a bank each, so those steps issue about one
every 4 cycles. Later blocks spread over the other banks and arrive one a
cycle. That start cost 12 conflict cycles a copy, 384 in the window, while every
A block was fetched twice; with each K half of A in its own hold entry the
window has 240.

Fetch-ahead depth. A block is requested when its step passes the operand
stage, so the fetch runs ahead of issue by the steps in the step queue. The
expander makes one step a cycle, as fast as steps issue, so the queue holds
only the steps gained while the first step waited (about 10, the idle-start
floor) plus one for every later stall, not the 32 that the queue and the
staging credits allow. In the planned 64 x 128 x 128 at stride 32 every wait
of the K-last run is on A, at steps 1 to 3, around step 578 and around step
1,090. Each is a step that needs a new transposed A block (16 rows at stride
32, 2 words a bank) while the queue holds 10 to 23 steps and the operand
stage has 1 or 2 A blocks outstanding. Those 14 cycles, against 4 waits in the
M-last run, make its 11-cycle loss. Deeper queues do not change this. A
deeper fetch-ahead needs block requests that run ahead of the step
expansion, for example a second expander that walks only the steps that
install a block.

Trial of a deeper command buffer. With 64 commands in the buffer (a trial
that was not kept) the dense copies run back to back. A plain window then
takes 1,413 to 3,123 cycles instead of 4,444, and a transposed one 1,594 to
1,664 instead of 8,620, so the first command fetch is a sixth of the window
and the steps meet the banks at full rate. ``make
test-top_perf_stride_plan`` measured these conflict cycles, as a count and
over the window's cycles:

====== ================ ================ ================ ================
Stride Dense plain      Dense plain      Dense transposed Dense transposed
       8 commands       64 commands      8 commands       64 commands
====== ================ ================ ================ ================
1      32 (0.72%)       49 (3.44%)       448 (5.20%)      269 (16.17%)
2      64 (1.44%)       38 (2.69%)       32 (0.37%)       52 (3.25%)
3      336 (7.56%)      309 (18.35%)     128 (1.48%)      64 (4.00%)
4      112 (2.52%)      85 (5.82%)       0                33 (2.06%)
7      304 (6.84%)      319 (18.81%)     64 (0.74%)       33 (2.07%)
8      48 (1.08%)       64 (4.45%)       0                36 (2.26%)
16     0                61 (4.25%)       32 (0.37%)       41 (2.57%)
17     256 (5.76%)      259 (15.83%)     96 (1.11%)       59 (3.69%)
31     672 (15.12%)     642 (31.88%)     256 (2.97%)      96 (5.97%)
32     1,184 (26.64%)   1,745 (55.88%)   96 (1.11%)       81 (5.08%)
33     384 (8.64%)      383 (21.75%)     288 (3.34%)      83 (5.18%)
64     384 (8.64%)      77 (5.30%)       320 (3.71%)      105 (6.51%)
====== ================ ================ ================ ================

The counts before the trial are those percentages of 4,444 and 8,620
cycles. The trial cuts the conflict cycles of every transposed miss and of
plain stride 64, but the figure rises wherever the window shrank more, and
plain strides 1, 4, 8 and 16 and transposed strides 2, 3, 17, 31 and 32
now miss it, so the change was not kept. Reference-layer step B4 stays
under 0.8% in the trial.

In the same trial the drains of earlier copies overlap compute. Because any
granted write turns block reuse off, B at plain stride 1 then reused its
previous block in 133 of the 224 blocks that could have, against all 224
before. A reuse that only stops for writes into the two bank rows of the
previous block needs the granted write rows of every bank from the unified
memory's top level, which the fetch stage does not have today.

Command fields
~~~~~~~~~~~~~~

Every new field is 0 in today's commands, and 0 keeps today's meaning.

======= ======== ==============================================================
Word    Bits     Field
======= ======== ==============================================================
w3      [28]     A pattern bit 2: with w3[13:12], 4 band, 5 grid (6, 7 illegal)
w3      [29]     B pattern bit 2
w6      [28:26]  A skip size ``S``, log2
w6      [31:29]  B skip size ``S``, log2
w7      [18:16]  reduction lanes ``g``, log2 (0: the engine group of w3[24:22])
w7      [21:19]  reduction position ``p``, lowest lane bit of the group
w7      [22]     PAIR, pair fold in the extra reduction stage
w7      [25:23]  drain segments ``G``, log2
======= ======== ==============================================================

Below, ``g`` is w7[18:16], or w3[24:22] when w7[18:16] is 0. Besides the
segment and PAIR rules above, a command is illegal with a band or grid route
whose ``L + S`` is above log2 ``LANES``, a reduction whose ``p + g`` is
above log2 ``LANES``, both w3[24:22] and w7[18:16] set, output lanes of 0
or above ``LANES >> (g + G)``, or a lane offset that puts the last lane it
writes, ``8 * lane_offset + (2^G - 1) * (LANES >> (g + G)) + out_lanes - 1``,
beyond ``LANES - 1``. The last two replace today's output-lanes and
lane-offset checks, which use the group of w3 alone. The drain row pitch
(w5[31:16]) applies in every mode.

Worked examples at ranks 32
~~~~~~~~~~~~~~~~~~~~~~~~~~~

F3, ``Y' = T1' W'`` (M 512, K 32, N 96), OS with ``Er = 4``, ``Ec = 8``,
``Ek = 1``. Engine ``e = 8 er + ec`` computes rows ``4 er + i`` and columns
``4 ec + j`` of a 16 x 32 block, 512 products a step. A (``T1`` as 512 x
32, K-last) is a block of 16 rows of 8 k, transposed (lane ``16 k + m``),
with grid ``L = 2``, ``S = 3``. The offset's top bits pick k, so a block
serves 8 steps of its slot. B (``W`` as 32 x 96, N-last) is a block of four
rows of 32 columns with row multicast of 32, the offset picking the row, so
one block serves four k for every slot. The four slots take four 16-row
blocks, so a tile is 64 x 32 outputs in 4 x 32 = 128 steps and ends with 16
drained rows of 4 segments (32 values, 4 words each). The loop levels are
slot (4), k in the B block (4), B block in the A block (2), A block of k
(4), 64-row tile (8) and column tile (3). That is 24 tiles and 3,072 steps,
every one with 512 useful products, and the command waits about 75 cycles
for F2 and F1 to retire before its first step.

B1, ``dT1' = dY' W'^T`` (M 512, K 96, N 32), OS with ``Er = 4``,
``Ec = 4``, ``Ek = 2``. Both operands are K-last, so today the B route
repeats products on 8 engines. Engine ``(er, ec, ek)`` computes rows
``4 er + i``, columns ``4 ec + j`` at k parity ``ek``, so a step covers 16 x
16 outputs and 2 k. A (``dY``, 16 rows of 8 k, transposed) uses grid
``L = 2``, ``S = 2``, and B (``W`` as 32 x 96, 16 rows of 8 k, transposed)
uses grid ``L = 4``, ``S = 2``. The two k engines sit on lane bit 6, so the
reduction is ``g = 1``, ``p = 6``, one fold at stride 64. A tile is four
16-row blocks over 48 steps each (192 steps) and drains 16 rows of 4
segments of 16 values. Its 16 tiles take 3,072 steps.

B4, ``dG3 = G2'^T Z'`` (M 32, K 384, N 8), OS with ``Er = 2``, ``Ec = 2``,
``Ek = 8``. Engine ``(er, ec, ek)`` computes rows ``4 er + i`` and columns
``4 ec + j`` at k ``8 t + ek``, so a step covers an 8 x 8 block over 8 k.
The four slots take the four 8-row blocks of M, so the whole output is one
tile of 4 x 48 = 192 steps and K needs no split. A (``G2`` as 384 x 32,
M-last) is a block of 16 rows of k, one word (8 values of m) each, grid
``L = 2``, ``S = 1``, so a slot needs a new A block every second k-step. B
(``Z`` as 384 x 8, N-last) is 16 rows of one word, grid ``L = 3``,
``S = 1``, and one block serves two k-steps of all four slots. The eight k
engines sit on lane bits 4 to 6 (``g = 3``, ``p = 4``). The 16 drained rows
hold 2 segments of one word each. The command takes 192 steps against
today's repeated products.

Budgets
~~~~~~~

The planning model counts the blocks that each fetch port reads, from the
loop order and the hold entries of each plan. Every block costs its 16
words, because the port's reuse of the previous block is turned off by
every granted write, and drains write during every tile. Where two routes
give the same cycles, the model takes the block rows with the fewest fetched
blocks, and a command that needs more than one block a cycle on a port runs
at the port's pace. On the 8 x 2 x 2 grid that B4 could also use, for
example, a 2-row band block for B would read 16 words every step for 2 used
ones and take all of port B. At ranks 32 the nine steps fetch at most 10
words a cycle over both ports (B4, 8 for A and 2 for B), at most half a
block a cycle on one port (A in F1 and B4), and write back at most 8 words a
cycle (B6, whose tiles of four steps a slot keep the reduction network busy
every cycle). The document "Reference TT layer" lists the figures of every
step.

Against the 32 words of the banks that leaves a wide margin, but the model
still takes the bank-conflict stalls as zero, and that is an assumption,
not a result. Stalls were measured only at the full rate of two blocks a
cycle (see Transposed fetches), and the plan's steps ask for at most a
third of it. With the stall of the full rate scaled to each step's own
fetch rate (``--conflict-stall``), 4.2% gives 94.1% and 9.0% gives 93.5% at
ranks 32.

With 8 writeback credits the same plan would reach only 71%
(``--wb-entries 8``), and with today's 32 about 90%, which is why the buffer
grows to 64. The staging queues (``STAGE_DEPTH`` 32), the step queue (32) and the
four hold entries per operand are enough, because a slot holds its own A
(slots along M) or B (slots along N) block. The preload expander adds an
8-step queue. The rough cost at full size is about 290,000 cells, about 8%
of the design, and 288 Kbit of RAM (64 entries of 4,096 data and 512 address
bits):

======================== ========================================== =======
Unit                     Change                                       Cells
======================== ========================================== =======
``fnp_cmd_decode``,      new fields, legality checks, route and       6,000
``fnp_cmd_pkg``          reduction sizes in ``step_setup_t``, slots
                         read by a compute command
``fnp_cmd_issue``,       same-cycle invalidate, cross-command        17,000
``fnp_cmd``,             run-ahead, PE-use and output-cycle maps,
``fnp_cmd_loop``         per-slot read times and last readers,
                         preload expander and port, network order,
                         mode gaps, first-block timing
``fnp_dnet_route``       band and grid stage bits                    10,000
``fnp_ce``               preload and compute in one cycle             5,000
``fnp_rnet``             transpose for ``(p, g)``, adders at        100,000
                         strides 2 and 1, control
``fnp_rnet``, pair       64 FP32 adders and the held half in the    130,000
stage                    extra stage
``fnp_acc``              segments, per-word writeback addresses,     15,000
                         64-entry buffer in a RAM (288 Kbit)
``fnp_umem`` write       address per writeback word                   5,000
port
======================== ========================================== =======

The transpose of the reduction network is most of its cost, a 29-way choice
per lane. If that is too large, ``p`` can be limited to 0, 2 and
``log2 LANES - g``, which covers every plan that the planning model's check
goes through.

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

Bursts across rows
~~~~~~~~~~~~~~~~~~

Rows that follow each other in DRAM are moved as one run of bytes, so that a
store of 512-byte rows gets the same 32-beat bursts as one long row. The
walker marks a row whose first byte is the byte after the last byte of the
row before it in the same command (addresses modulo 2^40). It compares the
start of the next row with the start plus the length of the current one,
with the same prefix adder as its address steps, and passes two flags down
the row queue with the row: this row continues the previous one, and the
next row continues this one. Rows of different commands are never joined, so
every burst still belongs to exactly one command.

The splitter keeps a burst open across the rows of a run. It closes it at
the end of the run, at the next 512-byte (reads) or 1 KiB (writes) address
boundary, or at the end of the burst's 32nd row, counted from the first row
with bytes in the burst. A beat that holds the end of one row and the
start of the next is counted once, in the earlier row, and a row that lies
entirely inside such a beat adds no beat of its own. Rows that do not
continue each other are split exactly as before, one row at a time.

The row limit is there to avoid a deadlock between the splitter and the
realigners. A realigner can stop at the first beat of a burst that the
splitter has not closed yet, because a write beat is never sent ahead of its
address and a read beat does not exist before its address. That realigner
then holds the burst's first row, and the row queue must still hold every
later row of the burst so that the splitter can reach the burst's end. Both
row queues are 32 rows deep, so a burst of 32 rows always fits, and with the
limit at 32 rows a write burst of rows of 32 bytes or more, and a read burst
of rows of 16 bytes or more, is as long as one of a long row.

The load realigner keeps the last beat of a row when the next row continues
inside it, and starts the next row with that beat in its window instead of
taking a new one. The store realigner does the reverse. It holds back the
last beat of such a row and merges its bytes and strobes into the first beat
of the next row, which then goes out once. The strobes of the two rows never
overlap, so the merged beat carries exactly the bytes of both. A row shorter
than a beat can pass the held beat on to the row after it.

For example, take a ``DMA_STORE`` of 256 rows of 512 bytes at a stride of
512 bytes, starting at 0x1000. Rows 0 and 1 go out as one 32-beat burst at
0x1000, rows 2 and 3 as the next at 0x1400, 128 bursts in all, where the
per-row split made 256 bursts of 16 beats. Started at 0x1005 instead, every
row touches 17 beats and neighbouring rows share one. The first burst is the
32 beats from 0x1000 to the boundary at 0x1400, with all of row 0 and the
first 507 bytes of row 1, and the next burst starts with the last 5 bytes of
row 1 in the beat at 0x1400, which also holds the first 27 bytes of row 2.

A burst names one command, so its error response is reported with that
command's index, as for per-row bursts (see Error reports below). Abort
needs nothing new. The open burst and the held store beat are flushed with
the other command-side state, and a merged burst whose address was already
issued is completed with blank beats like any other.

The budget is unchanged for long rows. Eight write bursts of 32 beats keep
8 KiB in flight, 32 B a cycle at a round trip of 256 cycles, and runs of
rows of at least 32 bytes now get the same 32-beat bursts (a 64 KiB store
of 32-byte rows takes 2,431 cycles, 383 more than its beats, most of them
the first round trip). Below 32 bytes the row limit sets the burst length,
so a run of L-byte rows gets about L B a cycle of stores.
Loads of short rows are bound by the load row queue instead, because a row
stays in it until its data has come back. With 32 rows in flight a run of
loads reaches the full rate for rows of 256 bytes or more, and about L/8 B a
cycle below that (3.5 B a cycle at 32-byte rows in ``make
test-dma_bandwidth_sim``). Rows that do not continue each other keep one
burst per row, so 512-byte rows at a pitch of 1 KiB stay at about 16 B a
cycle of stores. Aligned 512-byte load rows were already full 16-beat reads,
and the merge helps reads of unaligned contiguous rows (a 512-byte row at
byte offset 5 touches 17 beats, which the per-row split sent as two bursts).
The join compare adds one 40-bit add and compare behind the walker's
address registers, and the splitter's close decision depends only on flags
from the queue entry and its own counters.

Error reports
~~~~~~~~~~~~~

The read side keeps the first error response of each landing slot. A load
slot with an error is reported when the drain takes its last beat, because
its response is final then, and the report names the burst's command by a
3-bit number. The splitter counts the rows that end a command and gives each
burst the count of its command, the read side keeps it with the slot, and
the engine top keeps each load's index in a table of eight entries under the
same count. Eight is the depth of the load info FIFO, and a command stays in
that FIFO until its last beat has left the drain, so its entry is never
reused while one of its slots can still report. The slots of a command
follow each other in AR order, so the drain reports a command once, at its
first failing slot. The write side reports the first error response of each
store with the index at the head of the store info FIFO, in the cycle the
response arrives.

The abort level reaches the engine without a register from the register
block, so the engine first sees it in the cycle of the ``CTRL`` write's
access phase. That cycle is the cut. A read or write response taken in it
or before it keeps its error, and one taken later loses it, in the R
channel's input register and at the write side's response check. The flush
that abort starts one cycle later empties the command side only. The
landing buffer, the drain, the beat FIFO, the error queues and the index
table run on, so each error taken before the cut is still reported in
order. Load beats that leave the beat FIFO during the abort are dropped,
and fetch beats still go to the command fetcher, which follows the bursts
in flight through the abort only to report an error response of theirs with
the index of the burst's first command. The engine counts as quiet only
once the error queues and every register in front of them are empty. The
sequencer sets abort done only after quiet and, if it has recorded an error,
after ``STATUS.STOPPED``, so the record is complete when software sees
``ABORT_DONE``.

Vector unit
-----------

``fnp_vpu`` holds up to eight ``VECTOR`` commands and computes on ``LANES`` FP32
lanes, 32 at full size and 8 in the layout build. A command is cut
into beats, each up to 32 consecutive columns of one row, and a beat is the
unit that moves through the three parts of the vector unit: the load side
reads the input beats through the vector port of the unified memory, the
lanes compute, and the store side converts, packs and writes the output beats
through the same port. The three parts are pipelined and run at the same
time, so while the lanes work on beat ``n``, the port reads the inputs of
later beats and writes the outputs of earlier ones. The next command starts
its loads and enters the lanes while the previous one's program and stores
drain, so the port stays busy from one command to the next.

The unit's ports and their handshakes are listed in the interface
specification, section "Unit interfaces".

Beats and the port-bound count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beat ``b`` of row ``r`` holds columns ``32b`` to ``32b + 31`` (fewer in the
last beat of a row). Because a beat starts on a multiple of 32 columns, it
starts on a word boundary in every format and takes 2, 4 or 8 words (INT8,
BF16, FP32). Every input of a beat is read with one port access and every
output written with one. The scale row of ``QUANT`` and ``DEQUANT`` holds
four groups a word, so it costs one access every four beats and one at the
end of each row.

A beat therefore needs ``A`` accesses, the sum of its inputs and outputs. At
32 lanes this is also the initiation interval ``II`` of the operation: the
lanes take a new beat every ``II`` cycles, exactly the rate at which the
port can feed them.

========================== ==== =====================================================
Operation                  II   Accesses per beat
========================== ==== =====================================================
COPY, SCALE, SQRT          2    1 read, 1 write
ADD, SUB, MUL, MIN, MAX,   3    2 reads, 1 write
AXPY, DIV
FMA                        4    3 reads, 1 write
QUANT                      2    1 read, 1 write, and a scale write every 4 beats
DEQUANT                    2    1 read, 1 write, and a scale read every 4 beats
SGD                        5    3 reads, 2 writes
ADAMW                      7    4 reads, 3 writes
========================== ==== =====================================================

For ``QUANT`` and ``DEQUANT`` the 32 lanes run at one beat every two cycles,
faster than the 2.25 accesses a beat of the port, so the port stays the
limit.

Passes
~~~~~~

With 8 or 16 lanes a beat goes through the lanes in ``P = 32 / LANES``
passes, and pass ``p`` computes columns ``p * LANES`` to
``p * LANES + LANES - 1``. The port side does not change: every input of a
beat is still read with one access, the input buffers hold the whole beat,
and every output is written with one access once its last pass is done.
Each pass runs the operation's program unchanged, but we start passes at
the lanes' own rate rather than the port's. That rate ``Lp`` is the number
of times the program uses its busiest unit, so a beat takes ``P * Lp``
cycles of the lanes, and its initiation interval is the larger of that and
``A``:

========================================= ===== ==== ========= =========
Operation                                 A     Lp   16 lanes  8 lanes
========================================= ===== ==== ========= =========
COPY, SCALE, SQRT                         2     1    2         4
ADD, SUB, MUL, MIN, MAX, AXPY, DIV        3     1    3         4
FMA                                       4     1    4         4
DEQUANT                                   2.25  1    2.25      4
QUANT                                     2.25  2    4         8
SGD                                       5     3    6         12
ADAMW                                     7     7    14        28
========================================= ===== ==== ========= =========

Every beat makes all ``P`` passes, also a short last beat of a row. The
columns past its last column are computed from whatever the buffer holds
there and dropped at the store, as the lanes past the last column are at
32 lanes. At 32 lanes ``P`` is 1, and the pass logic below is not built.

Load side
~~~~~~~~~

The command walker (``fnp_vpu_load``) steps through rows and beats with
running sums (row base plus pitch for every operand, beat offset shifted by
the format), so it needs no multiplier. For each beat it emits one read per
used input, the scale word first for ``DEQUANT`` (only on beats with
``b mod 4 = 0``). The first read of a beat takes the next input slot of the
ring once that slot is free, and loads of later beats run ahead as long as
slots are free. The walker takes the next command once the last one's walk
is done and at most the command it walked last still has reads in flight,
so at most two commands have reads in flight. Waiting for every return
instead would cost the port's read latency at each change of command.

Read data returns in order, so a tracking FIFO of 16 entries holds the slot,
the operand and the group of every read in flight, together with the two
flags of its command that the landing needs (``QUANT`` and ``DEQUANT``), and
the walker stops when it is full. Each input operand has its own buffer (``fnp_vpu_inbuf``) of 32
slots of 1,024 bits in ``fnp_ram_1r1w``, one write and one read a cycle,
holding the raw words of a beat. The words are converted to FP32 when they
are read out, not when they land. A read carries the pass of its token and
returns ``LANES`` columns from column ``pass * LANES``. Two operations fill
their buffers differently:

* ``DEQUANT`` keeps the last scale word in a register, and when the codes of
  a beat arrive it writes the beat's FP32 scale into all 32 columns of the Y
  buffer, so the lanes see an ordinary second operand.
* ``QUANT`` writes X into the U buffer as well, because it reads X twice
  (once for the group maximum and once for the codes) at stages that can
  fall on the same buffer read cycle.

A beat is loaded when its last read has returned. A slot is freed in the
cycle of its operation's last buffer read of the beat. Operations finish
reading at different stages, so the beats of two commands can free their
slots out of order and several in one cycle. Each slot therefore has a busy
bit, and a free mask from the schedule clears them.

Compute schedule
~~~~~~~~~~~~~~~~

The lanes (``fnp_vpu_lane``) run in lockstep. Each lane has one FMA
(``fnp_vpu_fma``), one divide and square-root unit (``fnp_vpu_divsqrt``), a
min/max comparator and nine result registers. The FMA takes five stages
(``VPU_FMA_LATENCY``), shown in the table below. The divider
is a radix-2 SRT recurrence with a carry-save remainder in 28 stages
(``VPU_DIVSQRT_LATENCY``): the operand set-up, 25 stages of one digit each,
then the remainder sign with the normalization and, last, the round and
pack. Each is fully pipelined. A digit stage holds one digit, which leaves
it a whole digit step of margin, because a stage of two digits misses the
clock once the full-size top adds wire. The group maximum of ``QUANT`` is a
shared two-stage tree over the 32 columns of the beat (``fnp_vpu_amax``).
A loaded beat enters the lanes at least ``P * II`` cycles after the previous
beat of its command, only when the store side has room for all its records
and only when the reservation table below has its resources free, so
nothing after the entry point ever stalls.

The FMA's five stages divide the work as follows.

===== =====================================================================
Stage Work
===== =====================================================================
1     Booth product in carry-save form. Beside it, from the exponents alone,
      the addend's shift amount, its range flags, the anchor exponent and
      the count of addend bits that fall out of the window.
2     Addend shift and sticky bit from the registered amount and count, 3:2
      merge of the product and addend rows, and the low 39 bits added with
      and without a carry-in.
3     The high 39 bits added with and without a carry-in, picked by the
      low half's carries, then the magnitude, the sign and the subnormal
      marker.
4     Leading-zero count, normalizing shift, guard bit, sticky bit from a
      trailing-zero count taken beside the leading-zero count, and the
      exponent before rounding.
5     Rounding increment, exponent field, overflow, special values and
      packing.
===== =====================================================================

The variable shift is kept out of stage 1, because there it followed the
exponent adders in series and was the vector unit's worst path in the
full-size run. Every wide add is written as a prefix network
(``prefix_carries`` of ``fnp_pkg``), because synthesis builds a plain ``+``
as a ripple chain whenever that chain just meets the clock, and such a chain
loses its margin once the full-size top adds wire. Each adder gives its sum
and its sum plus one from the same network, so the low half's carry only
selects between the high half's two sums, and the rounding only selects
between the significand and its successor.

The table gives the worst setup slack of each stage with the unit
synthesized alone at 32 lanes on an earlier tree, not on this one
(``make synth SYNTH_TOPS=fnp_vpu``, with each
stage's registers named in ``SYNTH_PATTERNS``, such as
``g_lane*.u_lane.u_fma.s1_*``). The figures come from the path report. By
the layout estimate of the same run no FMA path is among the unit's four
worst, which start at 140 ps (input buffer into the maximum tree). The
unit's margin in the full-size run is given in the README, section "Measured
results".

===== ======================
Stage Worst setup slack (ps)
===== ======================
1     512
2     462
3     1,248
4     877
5     820
===== ======================

Each pass of an entered beat is a token that moves down a shift register in
``fnp_vpu_sched`` one stage a cycle, carrying its operation, its command
context, its slot, its column count, its group position and, for ``QUANT``,
the small-group flag. The pass number travels in a register beside it.
Each operation has a program, a constant table of
actions, and an action fires when a token of that operation reaches its
stage. The schedule has one decode for each operation, with the program
built in, and ORs their controls, because at most one of them drives a unit
in any cycle. An action names its unit (FMA, divider, min/max, max tree
or store), its operands (an input buffer, a scalar ``P[k]``, a constant or a
result register) and the result register it writes. Buffer reads are issued
one stage before the action that uses them, FMA and divider operands are
registered in front of the unit, and unit controls are decoded one stage
early so the lanes see flops. An FMA result can therefore be used
``VPU_FMA_LATENCY + 2`` stages after its action and a divider result
``VPU_DIVSQRT_LATENCY + 2`` stages after.

The tables are computed at elaboration from the two latency constants by
modulo scheduling, with ``II`` the port-matched interval at 32 lanes and
``Lp`` with fewer lanes. Every action is placed at the first stage at or
after the one where its operands are ready whose stage modulo ``II`` is free
for its unit. In one program every unit (the FMA, the divider, each input
buffer's read port and the store buffer's write port) is used at distinct
stages modulo ``II``, so passes that enter ``II`` cycles apart never meet on
a unit. The placement gives the same stages at ``Lp`` as at the port's
``II``, and the checks below are made at the interval the build uses.
Each result has its own register, and the next beat overwrites it ``II``
cycles later, so every use of a result must fall within ``II`` stages of its
production. Where an action has two producers, the earlier chain is placed
backwards from the consumer, latest stage first, to keep that rule. A check
at elaboration fails the build on a table that breaks either rule.

The ``ADAMW`` program uses the FMA at all seven stages modulo 7, so it is a
tight modulo schedule with one FMA a lane:

=========== ======================== ======================================
Action      Operation                Placed
=========== ======================== ======================================
F0          ``gg = g * g``           forward from stage 2
F3          ``t2 = (1 - b2) * gg``   forward from F0
F4          ``v' = b2 * v + t2``     forward from F3, stored to Z3
D0          ``s = sqrt(v')``         forward from F4
F5          ``d = s * rho + e``      forward from D0
D1          ``q = m' / d``           forward from F5
F2          ``m' = b1 * m + t1``     backward from D1, stored to Z2
F1          ``t1 = (1 - b1) * g``    backward from F2 (g is read again)
F6          ``w' = delta * w - q``   forward from D1, stored to Z
=========== ======================== ======================================

With an FMA latency of 5 and a divider latency of 28 the stages are F0 2,
F3 10, F4 18, D0 25, F1 43, F2 54, F5 55, D1 62 and F6 98, and the stores of
Z3, Z2 and Z fall at 25, 61 and 105, so about fifteen beats are in flight.

``SGD`` runs ``g1 = lambda * w + g``, ``m' = mu * m + g1`` and
``w' = -eta * m' + w`` on three of the five FMA residues. The two-input
operations are a single FMA (``x * 1 + y``, ``x * 1 + (-y)``,
``x * y + (-0)``, ``P[p] * x + (-0)``), ``COPY`` is ``x * 1 + (-0)``, which
returns every value unchanged and makes its NaN canonical, ``DEQUANT`` is
``q * s + (-0)``, and ``DIV`` and ``SQRT`` are a single divider action.

``QUANT`` takes the group maximum of the masked magnitudes in the max tree.
The tree compares the low 31 bits as integers, which orders NaN above infinity
above every finite value, and counts columns past the last column as zero.
With fewer lanes the X buffer gives the tree every column of the beat beside
the pass's lanes, so each pass finds the maximum of the whole group and its
divides compute the same scale and ``r``. The tree then decodes only BF16 and
FP32, the formats that ``QUANT`` takes. Two divider actions follow, ``scale =
amax / 127`` and ``r = C / amax``, and then two FMA actions, ``x' = x * S``
and ``code = x' * r``. For a small group (``amax`` nonzero and below 2^-120)
``S`` is 2^64 and ``C`` is ``127 * 2^-64``, otherwise 1 and 127, so ``r``
equals ``RN(127 / amax')`` exactly without forming ``amax'``. The special
groups need no path of their own: a NaN maximum gives a NaN scale and NaN
products that store as code 0, a zero maximum gives a zero scale and ``0 *
inf`` codes that store as 0, and an infinite maximum gives an infinite scale
and ``r = 0``.

Store side
~~~~~~~~~~

A store action (``fnp_vpu_store``) takes one result register of every lane.
With fewer lanes, the actions of the passes before the last write their
lanes into an assembly register of their output (one each for Z, Z2 and
Z3), and the last pass's action takes that register and its own lanes as
the whole beat. Only the last pass moves the output's walker on. A cycle
later the 32 columns are converted to the output format, the columns past
the beat's last column are zeroed, and the beat is packed into one record
(address, word enables, 8 words) in the store buffer. Each output has its own
address walker (``fnp_vpu_store_walk``), the same row and beat walk as the
load side advanced by its store action, so no addresses travel with the
beats. The ``QUANT`` scales are collected four to a word and written when a
word is full or a row ends. A scale is lane 0 of the last pass, which lands
in column ``(P - 1) * LANES`` of the beat, and it never enters an assembly
register, so it cannot disturb an ``SGD`` or ``ADAMW`` beat gathering Z2.

The store buffer is a 64-entry ``fnp_ram_1r1w`` whose read data is the
record offered to the port. The next record is read in the cycle the port
takes one, so records still leave one a cycle. A beat reserves its records
when it enters the lanes. ``ADAMW`` holds about 45 records reserved at full
rate with the latencies above (fifteen beats of three records), so 64 entries
leave room for a port that stalls. The room check is registered, to keep the
store count off the entry decision, so it keeps space for two beats of three
records, the one it judges and one that may enter in the cycle it is
computed. The contexts' record counts likewise take an entered beat a cycle
later.

The port request register takes a write when the store buffer has one and a
read from the walker otherwise, so written beats free the buffer first. A
read that has waited behind four writes in a row goes next, which bounds the
wait of a read at 5 request slots and that of a write at 2. With the lanes
never stalling and the walker able to run 32 slots ahead, the port is offered
a request in every cycle of the command except the first fill and the last
drain, which is what makes a command take its port-bound count plus a fixed
latency. The unit testbench (``make test-vpu_sim``) measures it with
a port that is always ready at 6 cycles of latency:

============================ ============ ============= ========
Command                      Port-bound   Cycles        Overhead
============================ ============ ============= ========
``ADAMW`` 4 x 256, FP32      224          351           127
``ADAMW`` 16 x 256, FP32     896          1,023         127
``QUANT`` 4 x 512, BF16      144          194           50
``QUANT`` 16 x 512, BF16     576          626           50
============================ ============ ============= ========

At 8 lanes the same commands are bound by the lanes, and the overhead over
the lane-bound count stays constant with size (``make test-vpu_l8_sim``):

============================ ============ ============= ========
Command                      Lane-bound   Cycles        Overhead
============================ ============ ============= ========
``ADAMW`` 4 x 256, FP32      896          1,023         127
``ADAMW`` 16 x 256, FP32     3,584        3,711         127
``QUANT`` 4 x 512, BF16      512          578           66
``QUANT`` 16 x 512, BF16     2,048        2,114         66
============================ ============ ============= ========

Commands in the unit
~~~~~~~~~~~~~~~~~~~~

A single command pays a fill of a few cycles and a drain as long as its
program, up to 127 cycles for ``ADAMW``, so a stream of short commands would
leave the port idle most of the time if each waited for the previous one to
finish. The unit therefore has eight command contexts, as many as the
scoreboard has entries, so every ``VECTOR`` that the scoreboard can issue
finds a free one. Contexts are taken and freed in ring order. A
context holds what the command needs after its beats have left the load
walker: the operation, formats, scalars, tag, the output walkers, the
``QUANT`` scale packing, the NaN flag and the count of records the port has
not yet taken. With only two contexts, a chain of short ``ADAMW`` commands
would wait for the drain of every second command, and eight short commands
could take twice the time of their port-bound counts plus one drain.

The load walker runs the commands one after the other (see Load side), but
it does not always take the oldest waiting command. When it starts a
command, it takes

1. the oldest waiting command of the operation of the command it started
   last, if that operation keeps a lane unit busy in every cycle of its
   interval and no waiting command older than that one has a longer program
   (an equal one does not count),
2. and otherwise the oldest waiting command.

A change of operation is what costs time in the lanes (see the reservation
table below), because at 32 lanes ``ADAMW`` keeps the FMA busy at every
residue modulo 7 and ``QUANT`` at every residue modulo 2, so the first beats
of one wait for the last beats of the other to leave the FMA. The commands
held in the unit never touch a word that another of them writes, because the
scoreboard issues a ``VECTOR`` only when its regions do not conflict with
those of the vector commands before it, so the order in which they run is
free. They still report in the order they were taken (see "NaN, completion
and abort"), so a command that ran early waits to report until every older
one has. The walker looks only at the commands that are in the unit when it
starts the next one, and never waits for a command to arrive.

The oldest command in the unit gets no preference of its own, because
another command often becomes the oldest while a group is walked, and
taking it then would split the group. For example, at 32 lanes, with
``QUANT`` 2 x 16, ``ADAMW`` 2 x 29, ``SQRT`` 6 x 121, ``ADAMW`` 1 x 12,
``COPY`` 4 x 13, ``ADAMW`` 2 x 387, ``QUANT`` 1 x 74 and ``ADAMW`` 2 x 27,
the first two commands have reported by the time the walk of ``ADAMW`` 2 x
387 ends, and the ``SQRT`` is then the oldest command. Taking it would make
the ``COPY`` and ``QUANT`` 1 x 74 follow as the oldest waiting commands, and
``ADAMW`` 2 x 27 would wait for the ``QUANT``'s FMA bookings and then drain
alone. A walker that took the oldest command first took 536 cycles for this
batch against the 500 of the eight-command rule. The
walker takes ``ADAMW`` 2 x 27 with the other three instead, and the batch
takes 452 cycles. With ``QUANT`` 6 x 121 in place of the ``SQRT``, the
``QUANT`` is passed over in the same way, and the batch takes 422 cycles
against 506. The beats of a passed-over command enter between the
bookings of the group walked ahead of it while that group drains, and they
wait longest when the group keeps a unit busy that they need, as the FMA for
a ``QUANT`` behind ``ADAMW`` commands.

A command is not passed over for one with a shorter program, because a long
program started late drains with nothing beside it and sets the end of the
run. The walker compares the programs' last stages (at 32 lanes 105 for
``ADAMW``, 42 for ``QUANT``, 32 for ``DIV`` and ``SQRT``, 23 for ``SGD``, 9
for the operations of one FMA and 3 for ``MIN`` and ``MAX``), so an
``ADAMW`` is never passed over for a ``QUANT`` and is never walked after a
newer command. When every command of a batch is in the unit before the second
walk, eight commands alternating ``QUANT`` and ``ADAMW`` run as ``QUANT``,
then the four ``ADAMW`` commands, then the other three ``QUANT`` commands,
with two changes.

A passed-over command holds its own report and every newer one, so their
contexts stay taken and their scoreboard entries stay busy. While it is the
oldest, it and the newer vector commands can take all eight entries, so no
command of any queue enters the scoreboard until it reports, and a command
that depends on it waits at the head. The wait is bounded in commands. A
command is passed over only for newer ones, and no context taken after it is
freed before it reports, so at most seven newer commands are walked ahead of
it, which the unit asserts. With the older commands that were waiting when
it was taken, at most seven, no more than 14 walks start before its own. No bound in
cycles is set, because each of those commands can be as large as a
``VECTOR`` allows. For example, with
``ADAMW`` 1 x 32, ``SQRT`` 1 x 32, five ``ADAMW`` 4 x 256 and ``COPY`` 1 x 1
in the unit at 32 lanes, the ``SQRT`` starts after the five large ``ADAMW``
commands and reports 1,188 cycles after the first command was taken, where
the oldest command taken first would have reported after 292 cycles. The
batch as a whole ends 14 cycles sooner, after 1,255 cycles. A cap on the
passes, such as taking the oldest command first once it has waited through
one whole walk as the oldest, would shorten that wait but split the group
again where two commands of it are still to be walked, as in ``QUANT`` 2 x
16, ``ADAMW`` 2 x 29, ``SQRT`` 6 x 121, ``ADAMW`` 1 x 12, ``ADAMW`` 2 x 387,
``QUANT`` 1 x 74, ``ADAMW`` 2 x 27 and ``ADAMW`` 1 x 20, which misses the
eight-command rule with the oldest taken first (510 cycles against 499) and
takes 433 without, so the unit has none. In a stream of more than eight
commands the contexts fill behind a passed-over command, and the walker can
run dry until it reports.

Only an operation that keeps a unit busy in every cycle of its interval
(``II`` at 32 lanes, ``Lp`` with passes) gathers the commands of its kind.
At 32 lanes these are ``ADAMW`` and ``QUANT``, whose programs leave no gap
for another operation's beats, while the beats of the others fit between
each other's bookings within a few cycles. At 8 and 16 lanes every operation
does, because the passes book the units in dense clusters. Grouping an
operation that leaves gaps would save little. The unit derives both the busy
property and the program lengths from its program tables at elaboration. The
schedule keeps the contexts that the walker has started in a queue in walk
order and lets loaded beats in for the context at its head, so the lanes take
the beats in walk order.

Every token carries its operation and its context. The controls of the
programs in flight are merged, which is safe only if no unit is used by two
beats in one cycle. A reservation table makes sure of that. For every shared
resource (the FMA, the divider, the min/max comparator, the max tree, the
store action, each input buffer's read port and each of the nine result
registers) it keeps a shift register of one bit per future cycle, where bit
``k`` means that the resource is booked in the cycle in which a beat entering
now reaches stage ``k``. Each operation has a constant mask of the same shape,
built at elaboration from its program: a unit is booked in the stage its
controls reach it, a read port in the stage of its read, and a result register
or the group maximum from its write through the stage before the last read of
its value. A beat enters when it is loaded, its records fit into the store
buffer, it is on the grid of the previous beat of its own command, and its
mask meets no booked bit. The grid is a multiple of the program's modulo
interval (``II`` at 32 lanes and ``Lp`` with passes, both called ``II``
below) after that beat, and at least ``P * II`` behind it. Its mask is then
ORed into the table, and the table shifts by one bit every cycle. Beats of
one operation never meet in the table when they enter on each other's grid,
because the modulo schedule already keeps them clear of each other, and a
check at elaboration confirms it for every operation.

The first beat of a command enters in any cycle that its mask allows, with
one exception. For a command of more than one beat whose operation keeps a
lane unit busy in every cycle of its interval, the first beat keeps to the
grid of the last beat of the same operation that entered, whatever entered
since, while that beat's bookings are still in the table and the command's
later beats, on its own grid from the cycle in question, would meet one of
the bookings in the table. Off the grid such a command's later beats meet
the earlier command's on the busy unit, and the table holds them back for
most of the program. For example, an ``ADAMW`` whose first beat entered 3
cycles off the grid of the ``ADAMW`` before it had its fourth beat held back
28 cycles by that command's bookings. Keeping to the grid costs at most
``II - 1`` cycles (6 for ``ADAMW``) when only bookings of that operation are
in the way, and longer behind the bookings of another operation, until they
have passed. The unit keeps the phase and the remaining lifetime of the last
beat of each operation for this, and abort and reset clear them. The test of
the later beats uses a second constant mask for each operation, the union of
its mask delayed by every multiple of ``II`` from ``P * II`` to the end of
the table, checked against the table beside the normal mask. Where the later
beats would meet nothing, or the operation leaves gaps, the first beat
enters as soon as its own mask allows, because waiting for the grid then
only costs time.

The table therefore mostly delays the first beats of a newer command of
another operation while the last beats of an older one are in flight. For
example, behind ``ADAMW``, whose FMA is busy at every residue modulo 7, a
``COPY`` beat enters once its FMA, result register and store cycles fall on
cycles that the last ``ADAMW`` beats leave free, which takes a few cycles
rather than the 105 stages of the ``ADAMW`` program. Beats enter in the
order the walker loaded them.

A beat of several passes books all of them at entry, each shifted by its
start, and also the assembly register of each gathered output from its
first pass's store to its last. The later passes then follow every ``Lp``
cycles with no check of their own, and two beats never gather one output
at the same time. The load side keeps the beat at its head, and its slot
busy, until the last pass has gone. The table is 106 stages long at 32
lanes, 113 at 16 and 127 at 8. Because the passes book the units in dense
clusters, the first beat of a command with another operation can wait up
to the previous operation's whole program length, which the interface
specification lists.

The FMA and divider operand controls carry the context of the token that
fires them, and the scalar multiplexers in front of the lanes pick the
parameters of that context. Input buffer reads carry it too, so each beat is
converted with its own command's formats. Store actions carry their context
to the store side, which converts and addresses the beat with that context's
formats and walkers. The records of different commands can interleave in the
store buffer, since every record carries its own address and context.

The unit keeps no order between the accesses of different commands. A
``VECTOR`` that conflicts with an earlier one is taken only after the earlier
one's ``o_done``, which comes after its last write has landed, so the older
command's stores have reached the banks by then.

The unit testbench (``make test-vpu_sim``) runs batches of independent
commands on a port that is always ready at 6 cycles of latency. Two batches
of eight mixed commands, five of them 1 to 4 beats tall and up to 32 columns
wide and three large ones (``ADAMW`` 4 x 256, ``QUANT`` 4 x 512 and ``ADD``
8 x 128), took 637 cycles for 506 port accesses and 635 cycles for 515,
against bounds of 731 and 740. Six batches of four short commands behind
the longest programs took 79 to 168 cycles for 21 to 54 accesses.

``make test-vpu_alt_sim`` runs 249 batches of eight commands at 32 lanes,
most of which alternate a pair of operations at 4 rows or 1 row, and every
one meets its bound. The first three alternate ``QUANT`` and ``ADAMW`` at
1 x 32, ``ADAMW`` and ``SGD`` at 1 x 32 and ``QUANT`` and ``ADAMW`` at 4 x
32. They took 163, 156 and 261 cycles against bounds of 242, 250 and 368.
The batches closest to their bounds alternate ``COPY``, ``SCALE`` or
``SQRT`` with ``ADAMW`` at 1 x 32 and took 162 and 163 cycles against 237.
``QUANT`` and ``ADAMW`` 4 x 32 handed over every 12 cycles took 363 cycles
against 445, a bound that includes the testbench's own allowance of 7 x 11
cycles for the spacing (the specification's rule covers commands handed
over back to back only).

``make test-vpu_mix_sim`` runs 200 random batches of eight commands of mixed
operations, 1 to 4 rows by 1 to 32 columns with up to three larger ones of up
to 8 rows by 512 columns, then 22 batches of least margin that searches over
such batches found or that vary them, and one batch whose short ``SQRT`` is
passed over for five large ``ADAMW`` commands. Every batch meets its bound at
32 lanes. The closest is ``SQRT`` 3 x 2, ``SQRT`` 1 x 3, ``SCALE`` 3 x 19,
``DEQUANT`` 1 x 17, ``SCALE`` 1 x 1, ``ADAMW`` 3 x 32, ``ADAMW`` 1 x 21 and
``ADAMW`` 4 x 32, with 262 cycles against 278, where the three ``ADAMW``
commands come last and their drain sets the end. The same batches run at 16
and 8 lanes in ``make test-vpu_l16_mix_sim`` and ``make
test-vpu_l8_mix_sim``, where every one meets its bound with 138 and 148
cycles or more to spare.

At the top level the sequencer hands the unit one ``VECTOR`` every 3 cycles,
so the unit starts the first commands of a batch as they arrive and can
gather only the commands it already holds. An ``ADAMW`` that arrives last
after the unit has moved on to other operations then runs last, and its
127-cycle program drains alone. ``make test-top_perf_vector_mix`` has the
batches of this kind that come closest to the bound (README, "Known
issues").

NaN, completion and abort
~~~~~~~~~~~~~~~~~~~~~~~~~

A NaN found by the store conversion in a present column of a BF16 or FP32
output, or in a scale, sets the NaN flag of the store action's context. Each
context counts the records of its entered beats that the port has not yet
taken. When a context's last beat has entered and that count is zero, it
notes how many writes the port then owes, which includes its own last one,
and counts the write acknowledgements from there. Acknowledgements come in
write order, so the command is done when that count reaches zero. Then
``o_done`` pulses with the tag, together with ``o_nan`` if the flag is set,
and the context can take a new command in that cycle. Commands report done in the
order they were taken. A newer command that finishes first waits until the
older ones have reported, and at most one command reports in a cycle, so a
NaN report always names the command that stored the NaN and NaN reports
arrive in command order.

Abort empties the unit in the cycle it arrives: the walker, the token
pipeline, the reservation table, the store buffer and every context are
dropped, and no new request is presented. A beat caught between its passes is
dropped whole, because only its last pass writes a record, and the stale
chunks left in the assembly registers are overwritten by the next beat's
passes before its last pass reads them. A request already presented stays
unchanged until the port takes it, as the handshake requires, and the bank
drops its write because abort is high. The unit keeps counting the read data
and write acknowledgements that the port owes and raises ``o_idle`` when none
is left, 13 to 17 cycles after the abort in ``make test-vpu_sim`` and 24 to
38 in ``make test-vpu_slow_sim``, with one to three commands in the unit. No
command in the unit reports done or NaN after the abort, and a command whose
done would have pulsed in the cycle the abort arrives does not report either.
No command is taken until ``o_idle`` rises.

Errors and abort
----------------

An illegal command is found at decode but only stops issue when it reaches
the head of the scoreboard, so everything before it completes. An AXI error
stops issue at once. In both cases the commands already issued finish, and
the sequencer records the failing index and the first index that did not
issue. Abort is a level that every unit sees. It blocks every memory write
from the cycle it arrives, empties the queues and waits for the AXI
responses still owed.

Abort done also waits for the unified memory's two fetch ports. Bank
conflicts can hold a fetch block back after the abort arrives, and that
block is still read and sent out, where the distribution networks drop it
because abort is high. The unified memory raises ``o_fetch_idle`` one cycle
after a cycle in which neither fetch port took a request, held one in its
skid, stage or dispatch register, had a tag outstanding or drove a block
out, and the sequencer counts the datapath as quiet only while that flag and
the accumulation memory's quiet flag are both high. Without the wait, a late
block could reach a distribution network after software clears ABORT, and
the next ``CONTRACT`` would take it as its operand. The wait is bounded by
the read ports' oldest-request bound of ``6 * WORDS + 8`` cycles for each
outstanding block.

Abort done waits for the engines as well. They have no abort input, so a
step that reached them before the abort still sends its result through the
reduction network into the accumulation memory, which computes it with every
write blocked. The issue stage times every update of a step, the rows of an
output-stationary drain included, in 7-bit timers (``STEP_TIME_W`` in the
sequencer's package), so each update leaves the engines within 128 cycles of
its issue. The sequencer ignores the quiet flags for 161 cycles after the
abort starts: those 128, the reduction network's latency at 128 lanes (25
cycles, from the shared package function), and 8 more of margin, which
covers the accumulation memory's input register and the two flag
registers. From then on no update can reach the
accumulation memory. The wait is a bound built from those parameters, not a
count of what is in flight; the top level asserts in every test that no
reduced update is valid while abort done is set.

The quiet flags cross the top from flop to flop. The accumulation memory
registers its flag every cycle, and the flag is low while an update is in
its input register, its pipeline, its forwarding registers, a drain or its
writeback; it only misses an update that arrives at its input in the cycle
it is sampled, which the wait above rules out. The sequencer registers the
AND of the DMA, datapath and vector flags once more, so abort done follows
the last unit to go quiet by up to three cycles. Under abort the sequencer
gives the DMA, the fetch ports and the vector unit no new work, so once the
wait is over their flags stay high until software clears ABORT, which the
sequencer asserts.
