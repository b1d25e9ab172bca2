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

The matrix is the constant ``HASH_MATRIX`` in ``fnp_umem_pkg``. It was picked
by ``dv/umem/choose_hash.py`` (``make umem-hash``), which climbs from random
matrices and scores each one over every stride from 1 to 64 words, every
block shape of ``R`` = 1, 2, 4, 8 and 16 rows of ``16 / R`` words (row ``r``
at ``base + r * stride``), and every base modulo 1024. The score is the worst
bank load of a block, then the mean load. A stride below the row length names
some words twice, and such a word counts once because the memory reads it
once. Only row bits 0 to 5 change inside the sweep, so columns 6 to 10 are
filled afterwards with values distinct from the others.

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

    chosen: columns (row bit 0 first) ['04', '03', '01', '05', '07', '02', '1f', '19', '17', '11', '0f']
    chosen: rows of H (bank bit 0 first) ['7de', '572', '559', '4c0', '3c0']
    stride  worst load R=1,2,4,8,16   aligned worst   mean load   A+B worst/mean
         1   1  1  1  1  1           1  1  1  1  1       1.000    2 / 1.754
         2   1  1  1  1  2           1  1  1  1  2       1.103    4 / 1.968
         3   1  1  1  1  2           1  1  1  1  2       1.192    4 / 2.100
         4   1  1  1  2  2           1  1  1  2  2       1.277    4 / 2.196
         5   1  1  1  2  2           1  1  1  2  2       1.315    4 / 2.273
         6   1  1  1  2  3           1  1  1  2  3       1.440    6 / 2.407
         7   1  1  1  2  4           1  1  1  2  4       1.505    7 / 2.564
         8   1  1  2  2  2           1  1  1  1  2       1.130    4 / 2.134
         9   1  1  2  3  4           1  1  2  3  4       1.723    7 / 2.775
        10   1  1  2  2  2           1  1  2  2  2       1.369    4 / 2.348
        11   1  1  2  2  4           1  1  2  2  4       1.561    6 / 2.577
        12   1  1  2  3  3           1  1  2  2  3       1.656    6 / 2.660
        13   1  1  2  3  3           1  1  2  3  3       1.673    6 / 2.648
        14   1  1  2  3  2           1  1  2  3  2       1.580    5 / 2.689
        15   1  1  2  3  3           1  1  2  3  3       1.504    5 / 2.502
        16   1  1  2  3  2           1  1  2  2  2       1.324    6 / 2.265
        17   1  1  2  3  2           1  1  2  3  2       1.442    5 / 2.435
        18   1  2  2  3  3           1  1  2  3  3       1.696    6 / 2.779
        19   1  2  2  3  3           1  1  2  3  3       1.597    6 / 2.601
        20   1  2  2  2  2           1  1  2  2  2       1.465    4 / 2.473
        21   1  2  2  3  2           1  1  2  3  2       1.690    5 / 2.701
        22   1  2  2  3  4           1  1  2  3  4       1.838    7 / 2.849
        23   1  2  2  3  2           1  1  2  3  2       1.596    5 / 2.564
        24   1  2  2  3  2           1  1  1  2  2       1.519    6 / 2.494
        25   1  2  2  3  4           1  2  2  3  4       1.777    5 / 2.705
        26   1  2  2  4  2           1  2  2  3  2       1.757    5 / 2.683
        27   1  2  3  3  3           1  2  3  3  3       1.847    6 / 2.870
        28   1  2  3  3  2           1  2  2  2  2       1.815    5 / 2.891
        29   1  2  3  3  3           1  2  3  3  3       1.900    6 / 2.890
        30   1  2  4  3  2           1  2  3  2  2       1.830    6 / 2.801
        31   1  2  4  4  4           1  2  4  4  4       2.293    8 / 3.285
        32   1  2  3  4  3           1  2  3  3  3       2.069    8 / 2.956
        33   1  2  4  4  4           1  2  4  4  4       2.290    8 / 3.264
        34   1  2  4  3  2           1  2  3  2  2       1.827    7 / 2.816
        35   1  2  3  3  3           1  2  3  3  3       1.874    6 / 2.882
        36   1  2  3  3  2           1  2  2  2  2       1.820    5 / 2.934
        37   1  2  3  4  4           1  2  3  4  4       1.991    7 / 3.032
        38   1  2  2  3  4           1  2  2  3  4       1.985    8 / 2.962
        39   1  2  2  3  3           1  2  2  3  3       1.803    6 / 2.723
        40   1  2  2  3  3           1  1  1  2  3       1.596    6 / 2.557
        41   1  2  2  3  3           1  1  2  3  3       1.645    5 / 2.636
        42   1  2  2  3  2           1  1  2  2  2       1.610    6 / 2.612
        43   1  2  2  3  4           1  1  2  3  4       1.839    7 / 2.950
        44   1  2  2  3  3           1  1  2  2  3       1.659    6 / 2.697
        45   1  2  2  3  4           1  1  2  3  4       1.671    6 / 2.682
        46   1  2  2  3  3           1  1  2  3  3       1.573    6 / 2.613
        47   1  1  2  3  3           1  1  2  3  3       1.523    5 / 2.544
        48   1  1  2  3  3           1  1  2  3  3       1.560    6 / 2.564
        49   1  1  2  3  3           1  1  2  3  3       1.476    5 / 2.483
        50   1  2  2  3  3           1  1  2  2  3       1.525    6 / 2.546
        51   1  2  2  4  2           1  1  2  4  2       1.542    6 / 2.572
        52   1  2  2  2  3           1  1  2  2  3       1.546    6 / 2.558
        53   1  2  2  3  3           1  1  2  3  3       1.591    6 / 2.592
        54   1  2  2  3  3           1  1  2  3  3       1.565    6 / 2.555
        55   1  2  2  3  3           1  1  2  3  3       1.672    6 / 2.681
        56   1  2  2  2  2           1  1  1  2  2       1.498    4 / 2.437
        57   1  2  2  3  3           1  2  2  3  3       1.642    6 / 2.588
        58   1  2  2  2  3           1  2  2  2  3       1.651    6 / 2.631
        59   1  2  2  3  3           1  2  2  3  3       1.780    5 / 2.731
        60   1  2  2  3  2           1  2  2  2  2       1.562    4 / 2.618
        61   1  2  4  2  4           1  2  3  2  4       1.926    6 / 3.006
        62   1  2  4  4  3           1  2  4  4  3       2.133    8 / 3.187
        63   1  2  4  4  3           1  2  4  4  3       2.342    8 / 3.345
        64   1  2  4  4  3           1  2  4  4  3       2.345    8 / 3.276
    chosen: worst block load 4, aligned worst 4, (stride, shape) cases above 1: 225 of 320
    SystemVerilog: '{11'h7de, 11'h572, 11'h559, 11'h4c0, 11'h3c0} (bank bit 0 first)

How the memory absorbs a collision
----------------------------------

Every requester (fetch A and B, writeback, DMA read and write, vector) splits
its request into words and queues each word at its bank. A read that names
one address twice reads it once. Up to four words of one fetch (two for the
other ports) can enter one bank queue in a cycle and leave it in a cycle, so
a block that puts four words into a bank does not slow its port. Every bank
grants one queue head a cycle, round-robin over the six requesters, and each
port collects its words in request order. The fetch ports keep up to 32
blocks in flight with 16 entries in each bank queue, and the other ports keep
four requests with two entries.

Waits are bounded, and both bounds are RTL assertions:

* A word at the head of its bank queue is granted within five cycles
  (``NUM_PORTS - 1`` other requesters).
* The oldest request of a port finishes within ``6 * WORDS + 8`` cycles of
  becoming the oldest, where ``WORDS`` is the port's request width (16 for a
  fetch, 32 for writeback, 2 for DMA and 8 for the vector port). A request
  therefore finishes within the tracking depth times that bound after it is
  accepted.

The request proof checks with two banks that no completion comes without an
accepted request and that a port with requests outstanding completes one
within the second bound.

With no conflict, read data leaves the memory six cycles after the request is
accepted: dispatch register, bank queue, grant into the RAM address register,
RAM, queue fill and output register. A write reports done on the same
schedule. ``UMEM_READ_LATENCY`` in the package must therefore be 6.

Stride sweep in the RTL
-----------------------

The unit testbench streams 256 blocks into fetch port A and 256 into fetch
port B, both offered every cycle, for every stride and shape. Operand A starts
at word 0 and operand B at word 16384, and each walks a tensor whose row pitch
is the stride, along the row first. A stall is a cycle beyond the 256 that
the ports need to take their requests, and the check allows 3% (7 cycles).

========================= ===== ===== ===== ===== ====== =======================
Operand B base            R = 1 R = 2 R = 4 R = 8 R = 16 Strides above 3%
========================= ===== ===== ===== ===== ====== =======================
Word 16384                4     4     4     10    5      3 (R = 8)
Word 16387                5     5     6     10    98     3, 9, 31 (R = 8),
                                                         31, 32, 33, 63, 64
                                                         (R = 16)
========================= ===== ===== ===== ===== ====== =======================

The table gives the worst stall of each shape over the 64 strides. With the
plain fold in place of ``H`` the aligned sweep has 24 cases above 3% and a
worst of 282 cycles. The four-bank build has no stall above 3%.
