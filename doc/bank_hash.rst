Unified-memory bank map
=======================

The unified memory spreads its words over ``UMEM_BANKS`` single-port banks
with an XOR hash, so that strided operand blocks and the other requesters
seldom meet in one bank. A word address ``W`` (16 bits) goes to row
``W[15:5]`` and to bank ``W[4:0] ^ (H * W[15:5])``, where ``H`` is a constant
5 x 11 matrix over GF(2). Because the row is kept whole, the map is a
bijection for any ``H``.

The matrix
----------

Each bank bit is the address bit of the same position XORed with the row
bits that its row of ``H`` selects (row bit ``j`` is ``W[5 + j]``).

======== ============== ==================================================
Bank bit Row of ``H``   Address bits folded in
======== ============== ==================================================
0        ``11'h7de``    W[6], W[7], W[8], W[9], W[11], W[12], W[13], W[14], W[15]
1        ``11'h572``    W[6], W[9], W[10], W[11], W[13], W[15]
2        ``11'h559``    W[5], W[8], W[9], W[11], W[13], W[15]
3        ``11'h4c0``    W[11], W[12], W[15]
4        ``11'h3c0``    W[11], W[12], W[13], W[14]
======== ============== ==================================================

For example, word 0x0421 has row 0x021 (row bits 0 and 5, that is W[5] and
W[10]). Only bank bit 2 folds in W[5] and only bank bit 1 folds in W[10], so
the bank is 0x01 ^ 0x04 ^ 0x02 = 0x07.

A build with ``2^b`` banks of 2048 words uses the low ``b`` rows of ``H``.
Its row is ``W[b+10:b]``, its bank is ``W[b-1:0] ^ (H[b-1:0] * W[b+10:b])``
with row bit ``j`` now ``W[b + j]``, and the address bits above ``b + 10`` are
ignored, which gives the aliasing of the interface specification. The layout
build (four banks) uses the rows of bank bits 0 and 1 and row ``W[12:2]``.

The matrix is the constant ``HASH_MATRIX`` in ``fnp_umem_pkg``, which
``make umem-hash`` (``dv/umem/choose_hash.py``) writes. The script picks it
by single blocks. It climbs from random matrices and scores each one over
every stride from 1 to 64 words, every block shape of ``R`` = 1, 2, 4, 8 and
16 rows of ``16 / R`` words (row ``r`` at ``base + r * stride``), and every
base modulo 1024. The score is the worst bank load of a block, then the mean
load. A stride below the row length names some words twice, and such a word
counts once here. Only row bits 0 to 5 change inside this sweep, so columns 6
to 10 are filled afterwards with values distinct from the others. This search
takes far longer than the rest of the script, so the script keeps its result
and runs it again only with ``--search-blocks``. The search was not run again
when the walk scoring below was added.

The script then scores the matrix on the block walks of planned contractions
and of the stride sweeps, and climbs from it on those walks (section "Walks
of planned contractions"). The climb's matrix is printed as a candidate and
goes into the package only with ``--take-climb``.

Worst cases
-----------

Worst number of words of one block in one bank, over every stride from 1 to
64 and every base:

================= ===== ===== ===== ===== ======
Map               R = 1 R = 2 R = 4 R = 8 R = 16
================= ===== ===== ===== ===== ======
Plain fold        2     3     5     9     16
``H``             1     2     4     4     4
================= ===== ===== ===== ===== ======

The plain fold ``W[4:0] ^ W[9:5] ^ W[14:10]`` puts all sixteen rows of a
16-row block into one bank at strides 31 and 33, and three words of a block
into one bank at stride 48. With ``H`` no block puts more than four words
into one bank. For an A block and a B block of the same shape at independent
bases, the worst combined load is 8 and the mean of the largest load is
2.66 (the plain fold gives 27 and 2.68, sampled with 512 pairs for each
stride and shape). Two independent blocks meet in some bank either way, and
the hash mainly removes the pathological cases. The sweep of the
chosen matrix as the script prints it (columns are ``R`` = 1, 2, 4, 8, 16):

::

    single-block: columns (row bit 0 first) ['04', '03', '01', '05', '07', '02', '1f', '19', '17', '11', '0f']
    single-block: rows of H (bank bit 0 first) ['7de', '572', '559', '4c0', '3c0']
    stride  worst load R=1,2,4,8,16   aligned worst   mean load   A+B worst/mean
         1   1  1  1  1  1           1  1  1  1  1       1.000    2 / 1.756
         2   1  1  1  1  2           1  1  1  1  2       1.103    4 / 1.971
         3   1  1  1  1  2           1  1  1  1  2       1.192    4 / 2.105
         4   1  1  1  2  2           1  1  1  2  2       1.277    4 / 2.193
         5   1  1  1  2  2           1  1  1  2  2       1.315    4 / 2.268
         6   1  1  1  2  3           1  1  1  2  3       1.440    6 / 2.402
         7   1  1  1  2  4           1  1  1  2  4       1.505    7 / 2.573
         8   1  1  2  2  2           1  1  1  1  2       1.130    4 / 2.120
         9   1  1  2  3  4           1  1  2  3  4       1.723    7 / 2.772
        10   1  1  2  2  2           1  1  2  2  2       1.369    4 / 2.340
        11   1  1  2  2  4           1  1  2  2  4       1.561    6 / 2.563
        12   1  1  2  3  3           1  1  2  2  3       1.656    6 / 2.661
        13   1  1  2  3  3           1  1  2  3  3       1.673    6 / 2.665
        14   1  1  2  3  2           1  1  2  3  2       1.580    5 / 2.696
        15   1  1  2  3  3           1  1  2  3  3       1.504    5 / 2.502
        16   1  1  2  3  2           1  1  2  2  2       1.324    6 / 2.280
        17   1  1  2  3  2           1  1  2  3  2       1.442    5 / 2.445
        18   1  2  2  3  3           1  1  2  3  3       1.696    6 / 2.782
        19   1  2  2  3  3           1  1  2  3  3       1.597    6 / 2.613
        20   1  2  2  2  2           1  1  2  2  2       1.465    4 / 2.470
        21   1  2  2  3  2           1  1  2  3  2       1.690    5 / 2.700
        22   1  2  2  3  4           1  1  2  3  4       1.838    7 / 2.853
        23   1  2  2  3  2           1  1  2  3  2       1.596    5 / 2.555
        24   1  2  2  3  2           1  1  1  2  2       1.519    5 / 2.515
        25   1  2  2  3  4           1  2  2  3  4       1.777    5 / 2.718
        26   1  2  2  4  2           1  2  2  3  2       1.757    5 / 2.696
        27   1  2  3  3  3           1  2  3  3  3       1.847    6 / 2.860
        28   1  2  3  3  2           1  2  2  2  2       1.815    5 / 2.891
        29   1  2  3  3  3           1  2  3  3  3       1.900    6 / 2.896
        30   1  2  4  3  2           1  2  3  2  2       1.830    6 / 2.792
        31   1  2  4  4  4           1  2  4  4  4       2.293    8 / 3.288
        32   1  2  3  4  3           1  2  3  3  3       2.069    7 / 2.941
        33   1  2  4  4  4           1  2  4  4  4       2.290    8 / 3.268
        34   1  2  4  3  2           1  2  3  2  2       1.827    7 / 2.810
        35   1  2  3  3  3           1  2  3  3  3       1.874    5 / 2.860
        36   1  2  3  3  2           1  2  2  2  2       1.820    5 / 2.928
        37   1  2  3  4  4           1  2  3  4  4       1.991    7 / 3.027
        38   1  2  2  3  4           1  2  2  3  4       1.985    8 / 2.957
        39   1  2  2  3  3           1  2  2  3  3       1.803    6 / 2.725
        40   1  2  2  3  3           1  1  1  2  3       1.596    6 / 2.540
        41   1  2  2  3  3           1  1  2  3  3       1.645    6 / 2.635
        42   1  2  2  3  2           1  1  2  2  2       1.610    5 / 2.594
        43   1  2  2  3  4           1  1  2  3  4       1.839    7 / 2.955
        44   1  2  2  3  3           1  1  2  2  3       1.659    6 / 2.694
        45   1  2  2  3  4           1  1  2  3  4       1.671    6 / 2.683
        46   1  2  2  3  3           1  1  2  3  3       1.573    6 / 2.609
        47   1  1  2  3  3           1  1  2  3  3       1.523    6 / 2.541
        48   1  1  2  3  3           1  1  2  3  3       1.560    6 / 2.564
        49   1  1  2  3  3           1  1  2  3  3       1.476    5 / 2.480
        50   1  2  2  3  3           1  1  2  2  3       1.525    6 / 2.546
        51   1  2  2  4  2           1  1  2  4  2       1.542    5 / 2.560
        52   1  2  2  2  3           1  1  2  2  3       1.546    6 / 2.571
        53   1  2  2  3  3           1  1  2  3  3       1.591    6 / 2.601
        54   1  2  2  3  3           1  1  2  3  3       1.565    5 / 2.557
        55   1  2  2  3  3           1  1  2  3  3       1.672    6 / 2.686
        56   1  2  2  2  2           1  1  1  2  2       1.498    4 / 2.438
        57   1  2  2  3  3           1  2  2  3  3       1.642    6 / 2.585
        58   1  2  2  2  3           1  2  2  2  3       1.651    6 / 2.638
        59   1  2  2  3  3           1  2  2  3  3       1.780    5 / 2.729
        60   1  2  2  3  2           1  2  2  2  2       1.562    4 / 2.613
        61   1  2  4  2  4           1  2  3  2  4       1.926    6 / 3.018
        62   1  2  4  4  3           1  2  4  4  3       2.133    8 / 3.195
        63   1  2  4  4  3           1  2  4  4  3       2.342    8 / 3.317
        64   1  2  4  4  3           1  2  4  4  3       2.345    8 / 3.281
    single-block: worst block load 4, aligned worst 4, (stride, shape) cases above 1: 225 of 320
    SystemVerilog: '{11'h7de, 11'h572, 11'h559, 11'h4c0, 11'h3c0} (bank bit 0 first)

Walks of planned contractions
-----------------------------

A planned contraction fetches a sequence of blocks on each port, and the
bank map has to spread the sequence, not only each block. The script rebuilds
the windows of ``make test-top_perf_stride_plan`` from the planning model. For
every stride from 1 to 64 and each of the four planned shapes, it places A and
B as the case does, expands the commands of one copy step by step with the
hold entries of the interface specification, and lists the words that each
port reads. A word that a block names twice is read twice, because the read
port does not merge them. A block of consecutive words takes the words it
shares with the previous one from that block.

We score a walk by its bank lag. If every word could be fetched from the
first step on, the lag is the most words that one bank still owes when a step
issues (the largest count of words of one bank in steps 0 to ``t``, less
``t + 1``). A bank serves one word a cycle, so a copy takes at least that many
cycles more than it has steps. For the dense plain shape the lag is close to
the stall cycles that ``make test-top_perf_stride_plan`` measures per copy
(40 against 37 at stride 32, 20 against 21 at 31, 12 against 12 at 33).

The walks are scored at the planned bases and with A and B moved by (0, 16)
and (16, 48) words, and the climb adds the lags above 3 cycles. It also
scores the walks of the two full-rate sweeps below (A at word 0 and B at
0x2000 over 256 steps, and the unit sweep with B at word 16384 and 16387).
Those must get no worse than with the single-block matrix, but the lag model
leaves out their queues, so the climb only adds a penalty for a sweep walk
that gets worse.

The dense plain plan (4 x 256 x 16) counts 16 A blocks and 32 B blocks in a
32-step copy. Its commands split K over two slots in the innermost loop
level. While they kept both halves of A in one hold entry, the halves
replaced each other, every A block was fetched twice, and both ports took a
new block of 16 words in every step, which is all that 32 banks can give; a
copy then ran without a stall only if every bank got its 32 words of the
copy in step order. No XOR matrix we found does that at more than a few
strides. Six climbs over all eleven columns from random starts, scored on
this walk alone and without the single-block limit, ended with a lag above 3
at 59 of the 64 strides and a worst lag of 21 or more (at best 467 cycles of
lag above 3 over the 64 strides at the planned bases, against 694 with the
matrix in use). The planning model gives each slot of the K split its own
hold entry wherever the block address moves with the slot (document
"Reference TT layer", section "Commands"), so the commands fetch 16 A blocks
and 32 B blocks a copy, as the plan counts them, and the lags are far lower
(table below).

The dense transposed plan misses at stride 1 for another reason. Its 16-row
blocks at a pitch of one word name the same words several times, and the
repeated reads of one word give a lag of 8 in a 16-step copy with any matrix
(7 stall cycles a copy were measured).

The climb on the walks, which keeps every single-block worst load, changes
only column 7, from 0x19 to 0x0d (rows ``7de``, ``572``, ``5d9``, ``4c0``,
``340``). Bits 0 and 1 of that column stay as they were, so the four-bank
build would keep its map, and row bit 7 lies outside the single-block sweep.
Lag in cycles at the planned bases, with the matrix in use and with the
candidate:

====== ================= ================= =================
Stride Dense plain,      Dense plain,      Dense transposed
       commands          as the plan
====== ================= ================= =================
1      1, 1              0, 0              8, 8
2      2, 2              1, 1              2, 2
3      10, 10            5, 5              3, 3
4      3, 3              1, 1              1, 1
7      12, 12            5, 5              1, 1
8      2, 2              1, 1              1, 1
16     1, 1              1, 1              2, 2
17     9, 7              2, 3              3, 3
31     20, 15            8, 5              2, 2
32     40, 24            24, 16            4, 4
33     12, 9             5, 5              6, 6
64     20, 12            12, 8             6, 6
====== ================= ================= =================

Over the 64 strides and the three base offsets, the lag above 3 cycles of
the dense plain commands falls from 2,045 to 1,834 cycles, and that of the
walk as the plan counts it from 407 to 359. The strides with a lag above 3 at
some offset stay at 60 for the commands and go from 52 to 51 for the plan's
walk. The candidate is worse at some strides (26 against 16 at stride 59, 22
against 19 at 18). The dense transposed walks and the top-level sweep walks
do not reach row bit 7, so their lags are the same with both matrices. Step
B4 of the reference layer has a lag above 3 at 15 strides plain (16 with the
candidate) and at 19 transposed, at most 5 and 12 cycles, which its low
fetch rate hides.

Trial of the candidate
~~~~~~~~~~~~~~~~~~~~~~

We built the candidate into ``fnp_umem_pkg`` and ran the sweeps that it can
change. ``make test-umem_sim`` and ``make test-umem4_sim`` still passed
(``umem_sim`` worst 5 stall cycles, at ``R`` = 16). ``make
test-umem_offset_sim`` moved its misses from strides 33 and 63 to 61 and 63
(at ``R`` = 16, 8 and 11 stall cycles against 7 allowed, where the matrix in
use gives 4 and 11, and stride 33 fell from 8 to 5). ``make
test-top_perf_stride`` gave the same figure at every stride as the matrix in
use, as the walks predict. ``CONFLICT`` over ``CYCLES`` from ``make
test-top_perf_stride_plan``, matrix in use and candidate:

====== ============ ============= ============== ================
Stride B4 plain     B4 transposed Dense plain    Dense transposed
====== ============ ============= ============== ================
1      0.07%, 0.07% 0.20%, 0.20%  0.72%, 0.72%   5.20%, 5.20%
2      0.07%, 0.07% 0.07%, 0.07%  1.44%, 1.44%   0.37%, 0.37%
3      0.13%, 0.13% 0.07%, 0.07%  7.56%, 7.56%   1.48%, 1.48%
4      0.13%, 0.13% 0.07%, 0.07%  2.52%, 2.52%   0, 0
7      0.33%, 0.33% 0.13%, 0.13%  6.84%, 6.84%   0.74%, 0.74%
8      0.07%, 0.07% 0.07%, 0.07%  1.08%, 0.72%   0, 0
16     0.13%, 0.13% 0, 0          0, 0.36%       0.37%, 0.37%
17     0.07%, 0.13% 0.13%, 0.13%  5.76%, 4.32%   1.11%, 1.11%
31     0.27%, 0.53% 0.13%, 0.13%  15.12%, 10.08% 2.97%, 2.97%
32     0.33%, 0.20% 0.73%, 0.73%  26.64%, 9.36%  1.11%, 1.11%
33     0.27%, 0.33% 0.40%, 0.40%  8.64%, 6.80%   3.34%, 3.34%
64     0.20%, 0.20% 0.33%, 0.33%  8.64%, 8.64%   3.71%, 3.71%
====== ============ ============= ============== ================

The candidate takes dense plain stride 32 from 26.6% to 9.4% and stride 31
from 15.1% to 10.1%, but every miss stays a miss, and dense plain stride 16,
B4 plain at strides 17, 31 and 33 and the offset sweep at stride 61 get
worse. We did not keep it, and ``make umem-hash`` writes the single-block
matrix unless it is given ``--take-climb``. ``make perf-sweep`` was started
with the candidate and stopped before it finished, so it gave no figures.
The misses of the dense plain plan need its A blocks fetched once (the plan's
own count), which is a change to the commands, not to the bank map.

With each half of A in its own hold entry, ``make test-top_perf_stride_plan``
measures the dense plain plan at 0, 0, 2.5%, 1.1%, 3.2%, 0.7%, 0.7%, 1.8%,
7.9%, 19.8%, 5.4% and 5.4% at strides 1, 2, 3, 4, 7, 8, 16, 17, 31, 32, 33
and 64, every result bit-exact, against 0.7%, 1.4%, 7.6%, 2.5%, 6.8%, 1.1%,
0, 5.8%, 15.1%, 26.6%, 8.6% and 8.6% with A fetched twice. Strides 3 and 17
meet the figure only with A fetched once, and 7, 31, 32, 33 and 64 miss. At
stride 32 the A and B blocks of a step fall on the same 8 banks, because columns 0 to
3 of the matrix span only bank bits 0 to 2. The dense plain window is 4,444
cycles at every stride, set by command fetch, so the stalls do not lengthen
it.

Two streams at full rate
------------------------

When fetch A and fetch B both take a new block every step, they ask for 32
words a cycle, which is everything the 32 banks can give. A bank that idles
for a cycle is then a cycle lost for good, so two kinds of unevenness turn
into stalls. A burst is a few steps in which both streams load the same
banks, and the bank queues and the issue stage's 16 staging credits must
carry it. An imbalance is a bank that gets more than its share over a whole
walk. The top-level sweep walks the same 64 blocks again and again, so a bank
with 65 words in one walk of 64 steps costs a cycle in every walk. The queues
and their arbitration are described in the architecture document under
"Unified memory". We chose four of their settings with a cycle model of the
fetch path (``dv/umem/stream_model.py``, run by ``make umem-stream``), which
replays the stride sweeps through per-bank queues, assembly lanes and the
staging credits:

* Between the two fetch ports the older head goes first. Round-robin serves
  a word that is needed many steps later ahead of one that is needed now.
* Each assembly column has two lanes. With one lane, the 16 columns of a
  port are as busy as the banks and become a second place to lose cycles.
* A block of consecutive words takes the words it shares with the previous
  block of its port from that block. A stride-1 walk then reads one word a
  block, and plain strides up to 15 leave banks idle for the other stream.
* The matrix stays as it was. The top-level walks need every bank to get
  the same number of words over 64 steps, and a short search found no matrix
  that does so and still keeps every block within four words of one bank.

Stall cycles of the model over the twelve strides of ``make
test-top_perf_stride``, plain and transposed, 512 steps each (3% is 15
cycles):

======================================== ===== ===============
Fetch path                               Total Worst (stride)
======================================== ===== ===============
Round-robin, unlimited lanes, no reuse   556   95 (1 plain)
Oldest first, unlimited lanes, no reuse  397   53
Oldest first, one lane, reuse            1936  213
Oldest first, two lanes, no reuse        597   67
Oldest first, two lanes, reuse (built)   353   63 (16 transposed)
Oldest first, three lanes, reuse         274   53
Two lanes picked by bank bit 0, reuse     535   81
Two lanes checked after the bank's pick  470   74
Built, with a fetch-ahead of 32 steps    260   48
======================================== ===== ===============

The model leaves out the writeback, DMA and vector ports and the issue
stage's other rules, so it ranks the choices but does not replace the
sweeps below.

Stride sweeps in the RTL
------------------------

The unit testbench streams 256 blocks into fetch port A and 256 into fetch
port B, both offered every cycle, for every stride from 1 to 64 and every
shape. Operand A starts at word 0 and operand B at word 16384, and each walks
a tensor whose row pitch is the stride, along the row first. A stall is a
cycle beyond the 256 that the ports need to take their requests, and the
check allows 3% (7 cycles). Worst stall of each shape over the 64 strides,
from ``make test-umem_sim`` (word 16384) and ``make test-umem_offset_sim``
(word 16387):

========================= ===== ===== ===== ===== ====== ====================
Operand B base            R = 1 R = 2 R = 4 R = 8 R = 16 Above 3%
========================= ===== ===== ===== ===== ====== ====================
Word 16384                0     0     0     1     5      none
Word 16387                0     1     1     5     11     33 and 63 (R = 16)
========================= ===== ===== ===== ===== ====== ====================

The model puts the two misses down to the fetch queues. With 32 entries a
bank, or three lanes a column, it finds no stall above 4 cycles in this
sweep. The four-bank build has no stall above 3%.

The offset sweep models a requester pattern that is harsher than any
contraction the host plans give. Only the two fetch ports run, and each is
offered a new block in every cycle, so each keeps up to its 32 tags of
blocks in flight with nothing pacing it. Both walk along the row first,
and operand B starts three words past a 32-word boundary. A planned
contraction has the same block shapes and walks (a K-last operand as
16-row blocks one word apart, an M-last operand as one-row blocks one pitch
apart), but it differs in two ways. First, the planning model places every
operand on a 16-word boundary (from word 0x0400, in 16-word steps), and its
parts of a larger matrix start 16 words or a multiple of 128 rows further
on, so no planned operand starts three words past a boundary. Second, the
sequencer fetches a block only when a hold entry changes, at most one A and
one B block a step, and no more than its fetch-ahead allows. The offset
sweep therefore stays a test of the memory's worst case, and
``umem_offset_sim`` stays listed as a known failure while it misses.

At the top level every step of an output-stationary contraction fetches a
new A and a new B block, A at word 0 and B at word 0x2000, and ``CONFLICT``
is counted over the whole command (``make test-top_perf_stride``, 2,048
steps a stride). The first two columns were measured with the first fetch
path, the last two on this tree:

====== ======== =========== =========== ================
Stride Plain    Transposed  Plain, now  Transposed, now
====== ======== =========== =========== ================
1      0        0           0           0
2      0        4.6%        0           4.0%
3      0        1.5%        0           1.4%
4      0        0.3%        0           0.1%
7      0        3.5%        0           2.8%
8      0        0.2%        0           0.04%
16     0        12.0%       0           1.1%
17     2.7%     5.0%        2.6%        3.8%
31     3.9%     4.1%        3.8%        3.9%
32     0        7.1%        0           0.5%
33     7.4%     4.7%        7.3%        4.0%
64     0        6.9%        0           0.3%
====== ======== =========== =========== ================

With the first fetch path, over all 64 strides (``make perf-sweep-stress``),
30 plain and 9 transposed strides met the figure. The plain ones were every
stride from 1 to 18 and 20, 24, 28, 30, 32, 36, 40, 48, 52, 56, 63 and 64,
the worst plain stride was 42 at 10.6%, and the worst transposed stride was
48 at 16.6%.

Reuse takes every plain stride below 16 to zero, stride 1 included. The
other plain misses are imbalances of the matrix for this pair of bases, and
no setting of the queues changes them. At transposed 16, 32 and 64 the misses
come from bursts of eight steps in which B's block lands on the same banks as
A's, because row 256 adds bank pattern 0x17, which leaves bank bit 3 alone.
Those bursts need more fetch-ahead than the sequencer gives. With the issue
stage's step queue and the staging queue both 32 deep, the twelve strides of
``make test-top_perf_stride`` measured 1.2% at transposed 16, 0.7% at 32,
0.5% at 64 and 2.9% at 7. Transposed 2, 17, 31 and 33 then measured 3.9% to
4.2%, and the plain figures did not change. Over all 64 strides (``make
perf-sweep-stress``) 13 transposed strides then met the figure, and the worst was
44 at 9.0%. The rest of the misses, plain and transposed, need a matrix that
spreads both operands of the sweep evenly, which we have not found.

The same sweep with the fetch path as built (``make perf-sweep-stress``, on
the tree before the unified memory's last timing changes, which left its
cycles as they were in the unit and top-level tests run) keeps 30 plain and
14 transposed strides under 3%. The worst plain strides are 42 and 55 at
10.6%, and the worst transposed stride is 44 at 8.9%.

Planned contractions
--------------------

Host software never gives a plan whose ports both take a new block in every
step, so the figure of the requirement is measured on the plans of the
planning model instead, under the conditions that the interface
specification gives under Counters. A and B are both stored at the stride as
their row pitch, and each shape runs plain (A M-last, B N-last) and
transposed (both K-last):

* step B4 of the reference layer at ranks 32 (32 x 384 x 8), whose plan
  fetches the most blocks per compute step of the layer (0.625), on a
  2 x 2 x 8 engine grid,
* the dense shape whose plan fetches the most blocks per step among sizes
  that are powers of two from 4 to 256, which is 4 x 256 x 16 plain and
  4 x 256 x 8 transposed (1.5 blocks a step), on a 1 x 2 x 16 grid with K
  split over the four slots.

A window holds copies of the contraction until it has 1,024 compute steps,
which is 6 copies of B4 and 32 or 64 of the dense shape. A stride below the
row length (4 words for the plain A of B4, 48 for its transposed operands and
32 for the transposed dense ones) makes the rows overlap, as in a
sliding-window view. ``CONFLICT`` over ``CYCLES`` from ``make
test-top_perf_stride_plan``, with each K half of A in its own hold entry
(the dense plain column with A fetched twice is in section "Walks of
planned contractions"):

====== ======== ============= =========== ================
Stride B4 plain B4 transposed Dense plain Dense transposed
====== ======== ============= =========== ================
1      0.07%    0.20%         0           5.20%
2      0.07%    0.07%         0           0.37%
3      0.13%    0.07%         2.52%       1.48%
4      0.13%    0.07%         1.08%       0
7      0.33%    0.13%         3.24%       0.74%
8      0.07%    0.07%         0.72%       0
16     0.13%    0             0.72%       0.37%
17     0.07%    0.13%         1.80%       1.11%
31     0.27%    0.13%         7.92%       2.97%
32     0.33%    0.73%         19.80%      1.11%
33     0.27%    0.40%         5.40%       3.34%
64     0.20%    0.33%         5.40%       3.71%
====== ======== ============= =========== ================

Over all 64 strides (``make perf-sweep``), with every A block fetched twice,
B4 stayed under 0.8% plain and transposed, the dense plain plan met the
figure only at strides 1, 2, 4, 8 and 16 (worst 26.6% at 32), and the dense
transposed plan missed at 1, 33, 63 and 64 (worst 5.2%). With each K half
of A in its own hold entry, a run of ``make perf-sweep`` was stopped before
it finished, after strides 1 to 13, 17 to 25, 33 to 42 and 49 to 58. In
those, B4 stays under 0.4%, the dense transposed plan misses only at 1
(5.2%) and 33 (3.3%), and the dense plain plan misses at 23 of the 40
strides (7, 9, 11 to 13, 18, 19, 21 to 23, 33 to 38, 40, 49, 52 to 55 and
58), the worst 9.4% at 37.

B4 stays far below the figure. With A fetched twice, both ports took a new
block in every step, and a copy stalled whenever one bank got more than its
share of the copy or got it early. The stall cycles measured per copy then
followed the bank lag of the walk: 37 against a lag of 40 at stride 32, 21
against 20 at 31, 12 against 12 at 33, 9.5 against 12 at 7, 10.5 against 10
at 3 and 8 against 9 at 17. At stride 64 every bank gets exactly 32 words of
a copy, but the A and B blocks of each step fall on the same 8 banks. B
starts 16,400 words after A there, and the row part of that offset adds bank
pattern 0x11, which cancels the 16 of the word part and leaves bank bit 0, a
bit that the banks of an A block already span. With A fetched once the
misses shrink (section "Walks of planned contractions") but keep this cause.
The dense transposed misses at 33 and 64 have lags of 6 in a 16-step copy
(4.5 and 5 stall cycles a copy measured), and the miss at stride 1 comes
from repeated reads of the same words, a lag of 8 (7 measured) with any
matrix.

The dense copies are also bound by the command fetch rather than the
engines. A copy has four commands, and 32 copies take about 4,400 cycles for
1,024 steps, so ``CONFLICT`` over ``CYCLES`` understates the stalls per
compute step (1.16 at plain 32, 0.25 at transposed 31).

Transposed against plain
------------------------

``make test-top_perf_transpose_contract`` compares a K-last A with an M-last
A in the planned 64 x 128 x 128 contraction, with A and B at each stride of
``make test-top_perf_stride`` and B at the same word in both runs. The time
from decode to retirement is the window less a window of as many NOPs, and
the compute span runs from the second compute step to the last, taken from
polls of ``MAC_BUSY`` on alternate cycles in two more windows. Of about 2,140
cycles, the K-last run takes 1 to 3 cycles more at strides 7, 16, 31 and 64
and 11 more at stride 32, where it also has 9 conflict cycles against 3. It
takes the same or fewer at strides 1, 2, 3, 4, 8, 17 and 33, though at 17 its
compute span is one cycle longer. The same contraction at its dense pitch
(``perf_transpose``) takes one cycle less K-last, counted from decode.
