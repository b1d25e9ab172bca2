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
behind the single-port RAM wrapper (eight 256 x 128 macros a bank). Word
address ``W`` maps to row ``W[15:5]`` and bank ``W[4:0] ^ (H * W[15:5])``.
The matrix ``H``, how it was chosen and its worst cases are in the document
"Unified-memory bank map". Six requesters share the banks: fetch A and B,
writeback, DMA read, DMA write and the vector port. Each bank does one access
a cycle.

No queue in the memory holds a data word. Read requests leave only addresses
and tags in the bank queues, and the bank's read port writes each word
straight into the block assembly of its requester. Write requests are not
queued at all. Each of their words goes to its bank from the requester's own
ports, and the bank takes the data from the requester in the cycle it grants
the word.

Reads
~~~~~

A read port gives every accepted request a tag, which is also the request's
row in the port's assembly RAM. A request is accepted when a tag is free and
the dispatch register is empty or finishing. In the next cycle the dispatch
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
lane of its column for that cycle. For every column the lanes go to the
queue heads with the oldest tags, and since each tag has exactly one word in
a column, the oldest request of a port always holds its lanes. The DMA read
and vector ports have one lane a column, and their small assemblies become
flops inside the wrapper.

A fetch block of consecutive words (one row, or rows that follow each other
without a gap) that starts 1 to 15 words after the previous block of the same
port, also consecutive, does not read the words the two share. The port keeps
its last block in an output register and takes those words from it, shifted
by the distance. A stride-1 walk therefore reads one new word a block instead
of sixteen. The previous block must have been read with no write anywhere in
the memory since, so any granted write turns reuse off until a block has
read all of its words again. Reset and abort turn it off in the same way,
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

Writeback, DMA write and vector writes present their words directly. For each
bank a writing port offers the lowest-numbered enabled word of its request
that has not been granted yet. The port raises ready in the cycle in which its
last enabled word is granted, so ready depends on the request in the same
cycle, and no requester may make its valid depend on ready (the DMA engine and
the accumulation memory do not). A mask of the words granted so far is kept
while the request stays valid and is cleared when the request is accepted or
withdrawn under abort. Words granted before the last one are already in their
RAMs, so another port can see part of a write before the write is accepted.
The done pulse follows two cycles after acceptance, when the last word is in
the RAM. While abort is high, a write in the access register is dropped at the
RAM.

A vector write is presented to the banks once the vector port has a free tag
and its dispatch register is empty or finishing. Each of its words waits
only while a vector read of the same bank row is still in the dispatch
register or in the vector port's queue at that bank, so an in-place update
reads every word before it writes it. A write word also waits in a cycle
where a vector read asks the same bank, because the bank takes one word of a
port a cycle. Vector reads and writes share one ring of eight tags, so read
data and done pulses leave in acceptance order, and a write holds its tag
until it is the oldest. Eight tags cover the six-cycle read latency, so
alternating 8-word reads and writes at distinct addresses are accepted one a
cycle when they meet no conflict (the unit testbench asks for at least 0.95
accesses a cycle).

Depths and bounds
~~~~~~~~~~~~~~~~~

============== ===== ============ ========= ===========
Port           Words Tags         Queue     Lanes
============== ===== ============ ========= ===========
Fetch A, B     16    32           16 a bank 2 a column
DMA read       2     8            4 a bank  1 a column
Vector         8     8            4 a bank  1 a column
Writeback      32    none         none      none
DMA write      2     none         none      none
============== ===== ============ ========= ===========

Three wait bounds are RTL assertions, and the request proof checks the
second with two banks:

* A word that is a candidate at its bank and holds its lanes is granted
  within six cycles (``NUM_PORTS``), because the round robin can serve the
  five other requesters first when both fetch heads tie in age. A fetch head
  that the age rule holds back is not covered by this bound but by the next.
* The oldest request of a read port finishes within ``6 * WORDS + 8``
  cycles of becoming the oldest, because its words are at their queue heads
  and always hold their lanes.
* A write request is accepted within ``6 * WORDS + 8`` cycles of being
  presented. A vector write can first wait for the vector reads of its rows
  ahead of it, which the second bound covers.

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

The request queues held 131,072 bits of fetch data at full size, which with
their multiplexers made the unit about 1.67 million cells. The new unit keeps
about 20,000 bits of addresses and tags in its fetch queues and synthesizes
to 634,105 cells, 47,245 of them registers (``make synth
SYNTH_TOPS=fnp_umem``), which misses the aim of well under 500,000. About a
fifth of the cells are the multiplexers that bring a bank's word to an
assembly lane (64 lanes of 128 bits, each choosing among 32 banks), about a
tenth bring a writer's word to each bank, and the address queues take 7%.
The fetch assemblies add 128 register-file macros of 64 x 64 bits, two for
each lane.

The ready outputs of the writing ports miss the clock by 259 ps on the
layout estimate of the same run. Their path runs from a queue head through
the lane choice and the bank arbiter, because a write is accepted in the
cycle its last word is granted. The paths that end at registers inside the
unit meet the clock on that estimate.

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
It orders the operands by exponent and aligns the other one, then adds and
counts leading zeros, then normalizes and rounds. With equal exponents the
difference can come out negative, and the adder then takes the reversed
difference, which avoids a full magnitude compare in the first stage.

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

Vector unit
-----------

``fnp_vpu`` runs one ``VECTOR`` at a time on 32 FP32 lanes. A command is cut
into beats, each up to 32 consecutive columns of one row, and a beat is the
unit that moves through the three parts of the vector unit: the load side
reads the input beats through the vector port of the unified memory, the
lanes compute, and the store side converts, packs and writes the output beats
through the same port. The three parts are pipelined and run at the same
time, so while the lanes work on beat ``n``, the port reads the inputs of
later beats and writes the outputs of earlier ones.

Ports
~~~~~

=================== ===== ============================================================
Port                Dir   Description
=================== ===== ============================================================
``i_cmd_valid``     in    A ``vpu_cmd_t`` from the vector queue.
``i_cmd``           in    The command. ``param[k]`` holds ``P[p + k]``.
``o_cmd_ready``     out   High while no command runs, no abort is asserted and the
                          port owes nothing.
``o_done``          out   Pulse when the last write of a command has landed.
``o_done_tag``      out   Scoreboard tag of the finished command.
``o_nan``           out   Pulse, in the cycle of ``o_done``, when the command stored
                          a NaN.
``o_nan_tag``       out   Tag of that command.
``o_vp_valid``      out   Port request: a read or a write of up to 8 words.
``o_vp_write``      out   The request is a write.
``o_vp_addr``       out   Eight word addresses, consecutive from the first.
``o_vp_en``         out   Word enables, always from word 0 up.
``o_vp_data``       out   Write data.
``i_vp_ready``      in    The port takes the request.
``i_vp_data_valid`` in    Read data of the oldest read, in request order.
``i_vp_data``       in    Eight words. Words that were not enabled are ignored.
``i_vp_done``       in    One pulse per landed write.
``i_abort``         in    Abort level from the sequencer.
``o_idle``          out   No command is held and the port owes nothing.
=================== ===== ============================================================

Beats and the port-bound count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beat ``b`` of row ``r`` holds columns ``32b`` to ``32b + 31`` (fewer in the
last beat of a row). Because a beat starts on a multiple of 32 columns, it
starts on a word boundary in every format and takes 2, 4 or 8 words (INT8,
BF16, FP32). Every input of a beat is read with one port access and every
output written with one. The scale row of ``QUANT`` and ``DEQUANT`` holds
four groups a word, so it costs one access every four beats and one at the
end of each row.

A beat therefore needs ``A`` accesses, the sum of its inputs and outputs, and
this is also the initiation interval ``II`` of the operation: the lanes take
a new beat every ``II`` cycles, exactly the rate at which the port can feed
them.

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

For ``QUANT`` and ``DEQUANT`` the lanes run at one beat every two cycles,
faster than the 2.25 accesses a beat of the port, so the port stays the
limit.

Load side
~~~~~~~~~

The command walker (``fnp_vpu_load``) steps through rows and beats with
running sums (row base plus pitch for every operand, beat offset shifted by
the format), so it needs no multiplier. For each beat it emits one read per
used input, the scale word first for ``DEQUANT`` (only on beats with
``b mod 4 = 0``). The first read of a beat takes an input slot, and loads of
later beats run ahead as long as slots are free.

Read data returns in order, so a tracking FIFO of 16 entries holds the slot,
the operand and the group of every read in flight, and the walker stops when
it is full. Each input operand has its own buffer (``fnp_vpu_inbuf``) of 32
slots of 1,024 bits in ``fnp_ram_1r1w``, one write and one read a cycle,
holding the raw words of a beat. The words are converted to FP32 when they
are read out, not when they land. Two operations fill their buffers
differently:

* ``DEQUANT`` keeps the last scale word in a register, and when the codes of
  a beat arrive it writes the beat's FP32 scale into all 32 lanes of the Y
  buffer, so the lanes see an ordinary second operand.
* ``QUANT`` writes X into the U buffer as well, because it reads X twice
  (once for the group maximum and once for the codes) at stages that can
  fall on the same buffer read cycle.

A beat is loaded when its last read has returned. Slots are freed in order,
in the cycle of the operation's last buffer read of the beat.

Compute schedule
~~~~~~~~~~~~~~~~

The lanes (``fnp_vpu_lane``) run in lockstep. Each lane has one FMA
(``fnp_vpu_fma``), one divide and square-root unit (``fnp_vpu_divsqrt``), a
min/max comparator and nine result registers. The group maximum of ``QUANT``
is a shared two-stage tree over the 32 lanes (``fnp_vpu_amax``). A loaded
beat enters the lanes only on a cycle of the operation's grid, every ``II``
cycles, and only when the store side has room for all its records, so
nothing after the entry point ever stalls.

The entered beat is a token that moves down a shift register in
``fnp_vpu_sched`` one stage a cycle, carrying its slot, its column count, its
group position and, for ``QUANT``, the small-group flag. Each operation has a
program, a constant table of actions, and an action fires when a token
reaches its stage. An action names its unit (FMA, divider, min/max, max tree
or store), its operands (an input buffer, a scalar ``P[k]``, a constant or a
result register) and the result register it writes. Buffer reads are issued
one stage before the action that uses them, FMA and divider operands are
registered in front of the unit, and unit controls are decoded one stage
early so the lanes see flops. An FMA result can therefore be used
``VPU_FMA_LATENCY + 2`` stages after its action and a divider result
``VPU_DIVSQRT_LATENCY + 2`` stages after.

The tables are computed at elaboration from the two latency constants by
modulo scheduling. Every action is placed at the first stage at or after the
one where its operands are ready whose stage modulo ``II`` is free for its
unit. In one program every unit (the FMA, the divider, each input buffer's
read port and the store buffer's write port) is used at distinct stages
modulo ``II``, so beats that enter ``II`` cycles apart never meet on a unit.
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

With an FMA latency of 3 and a divider latency of 7 the stages are F0 2,
F3 7, F4 12, D0 17, F1 17, F2 25, F5 27, D1 32 and F6 43, and the stores of
Z3, Z2 and Z fall at 17, 30 and 48, so about seven beats are in flight.

``SGD`` runs ``g1 = lambda * w + g``, ``m' = mu * m + g1`` and
``w' = -eta * m' + w`` on three of the five FMA residues. The two-input
operations are a single FMA (``x * 1 + y``, ``x * 1 + (-y)``,
``x * y + (-0)``, ``P[p] * x + (-0)``), ``COPY`` is ``x * 1 + (-0)``, which
returns every value unchanged and makes its NaN canonical, ``DEQUANT`` is
``q * s + (-0)``, and ``DIV`` and ``SQRT`` are a single divider action.

``QUANT`` takes the group maximum of the masked magnitudes in the max tree.
The tree compares the low 31 bits as integers, which orders NaN above
infinity above every finite value, and counts lanes past the last column as
zero. Two divider actions follow, ``scale = amax / 127`` and
``r = C / amax``, and then two FMA actions, ``x' = x * S`` and
``code = x' * r``. For a small group (``amax`` nonzero and below 2^-120)
``S`` is 2^64 and ``C`` is ``127 * 2^-64``, otherwise 1 and 127, so ``r``
equals ``RN(127 / amax')`` exactly without forming ``amax'``. The special
groups need no path of their own: a NaN maximum gives a NaN scale and NaN
products that store as code 0, a zero maximum gives a zero scale and
``0 * inf`` codes that store as 0, and an infinite maximum gives an infinite
scale and ``r = 0``.

Store side
~~~~~~~~~~

A store action (``fnp_vpu_store``) takes one result register of every lane.
A cycle later the values are converted to the output format, the lanes past
the beat's last column are zeroed, and the beat is packed into one record
(address, word enables, 8 words) in the store buffer. Each output has its own
address walker (``fnp_vpu_store_walk``), the same row and beat walk as the
load side advanced by its store action, so no addresses travel with the
beats. The ``QUANT`` scales are collected four to a word and written when a
word is full or a row ends.

The store buffer is a 64-entry ``fnp_ram_1r1w`` with a two-entry output
queue in flops that hides the RAM's read cycle. A beat reserves its records
when it enters the lanes. ``ADAMW`` holds about 21 records reserved at full
rate with the latencies above, so 64 entries leave room for longer unit
latencies and for a port that stalls.

The port request register takes a write when the store buffer has one and a
read from the walker otherwise, so written beats free the buffer first. With
the lanes never stalling and the walker able to run 32 slots ahead, the port
is offered a request in every cycle of the command except the first fill and
the last drain, which is what makes a command take its port-bound count plus
a fixed latency. The unit testbench (``make test-vpu_sim``) measures it with
a port that is always ready at 6 cycles of latency:

============================ ============ ============= ========
Command                      Port-bound   Cycles        Overhead
============================ ============ ============= ========
``ADAMW`` 4 x 256, FP32      224          296           72
``ADAMW`` 16 x 256, FP32     896          968           72
``QUANT`` 4 x 512, BF16      144          189           45
``QUANT`` 16 x 512, BF16     576          621           45
============================ ============ ============= ========

NaN, completion and abort
~~~~~~~~~~~~~~~~~~~~~~~~~

A NaN found by the store conversion in a present lane of a BF16 or FP32
output, or in a scale, sets a flag of the command. The command is done when
every beat has been stored, the store buffer and the request register are
empty and every write has been acknowledged. Then ``o_done`` pulses with the
tag, together with ``o_nan`` if the flag is set, and the unit can take the
next command in the following cycle.

Abort empties the unit in the cycle it arrives: the walker, the token
pipeline, the store buffer and the command are dropped, and no new request
is presented. A request already presented stays unchanged until the port
takes it, as the handshake requires, and the bank drops its write because
abort is high. The unit keeps counting the read data and write
acknowledgements that the port owes and raises ``o_idle`` when none is
left, 17 cycles after the abort in ``make test-vpu_sim`` and 35 in
``make test-vpu_slow_sim``. An aborted command reports neither done nor NaN.

Errors and abort
----------------

An illegal command is found at decode but only stops issue when it reaches
the head of the scoreboard, so everything before it completes. An AXI error
stops issue at once. In both cases the commands already issued finish, and
the sequencer records the failing index and the first index that did not
issue. Abort is a level that every unit sees. It blocks every memory write
from the cycle it arrives, empties the queues and waits for the AXI
responses still owed.
