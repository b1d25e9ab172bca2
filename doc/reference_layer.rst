Reference TT layer
==================

The reference layer is the workload that sizes Fulvetta-NPU and the longest
top-level test. It is a tensor-train layer with a 64-token micro-batch and three
3-way cores, following "Tensor Neural Network Training Accelerator Architecture
and Optimization Practice", section 1.1, which writes the layer as
``Y(i,j) = sum X(i,a) G1(a,k1,b) G2(b,k2,c) G3(c,j,d)``.

Shapes
------

The 768 features are factored as 8 x 12 x 8. The cores are ``G1`` of
``r0 x 8 x r1``, ``G2`` of ``r1 x 12 x r2`` and ``G3`` of ``r2 x 8 x r3``,
with every rank from 1 to 32, so a core holds at most 32 x 12 x 32 values. We
read the formula with the input bond ``a`` (``r0`` wide) as the input features
of each token and the three modes ``(k1, k2, k3)`` as the 768 output features,
with ``r3`` as an extra output bond (1 for a plain layer):

``Y[t, k1, k2, k3, d] = sum over a, b, c of X[t, a] G1[a, k1, b] G2[b, k2, c] G3[c, k3, d]``

Every core is stored as a matrix whose rows are its first bond and whose
columns run over its mode and then its second bond, so ``G1`` is
``r0 x (8 r1)``, ``G2`` is ``r1 x (12 r2)`` and ``G3`` is ``r2 x (8 r3)``.
Intermediates are BF16 and stay in the unified memory. They are stored densely,
so the result of one step is read by the next with another row length and no
copy. That needs ``r1`` and ``r2`` to be multiples of 8, because a drained row
always fills whole 16-byte words.

Forward chain
-------------

Host software gives the steps in this order. M, K and N are the matrix sizes
of each contraction, and a K-last operand is stored with its contracted index
contiguous. We contract ``G2`` with ``G3`` first, into ``W`` of
``(12 r1) x (8 r3)``, so the 6144-row intermediate ``T2`` of a
left-to-right chain is never formed. Its contractions had only the ``8 r3``
lanes of ``G3`` to fill.

====== =========================== ========================= ================= ======= ========= ========= =================
Step   Result                      A                         B                 M       K         N         MACs
====== =========================== ========================= ================= ======= ========= ========= =================
F1     ``W = G2' G3``              ``G2`` as 12 r1 x r2,     ``G3``, N-last    12 r1   r2        8 r3      96 r1 r2 r3
                                   K-last
F2     ``T1 = X G1``               ``X``, K-last             ``G1``, N-last    64      r0        8 r1      512 r0 r1
F3     ``Y' = T1' W'``             ``T1`` as 512 x r1,       ``W`` as          512     r1        96 r3     49152 r1 r3
                                   K-last                    r1 x 96 r3
====== =========================== ========================= ================= ======= ========= ========= =================

Backward chain
--------------

The backward pass starts from ``dY`` (512 x 96 r3 in the same view as
``Y'``). It goes through ``Z = T1'^T dY'`` of ``r1 x (96 r3)``, which gives
the gradients of both ``G2`` and ``G3``. A step that reads a result is placed
at least one step after the step that writes it, and the regions order them.

====== =========================== ========================= ================= ======= ========= ========= =================
Step   Result                      A                         B                 M       K         N         MACs
====== =========================== ========================= ================= ======= ========= ========= =================
B1     ``dT1' = dY' W'^T``         ``dY`` as 512 x 96 r3,    ``W``, K-last     512     96 r3     r1        49152 r1 r3
                                   K-last
B2     ``Z = T1'^T dY'``           ``T1`` as 512 x r1,       ``dY``, N-last    r1      512       96 r3     49152 r1 r3
                                   M-last
B3     ``dX = dT1' G1^T``          ``dT1`` as 64 x 8 r1      ``G1``, K-last    64      8 r1      r0        512 r0 r1
B4     ``dG3 = G2'^T Z'``          ``G2`` as 12 r1 x r2,     ``Z`` as          r2      12 r1     8 r3      96 r1 r2 r3
                                   M-last                    12 r1 x 8 r3
B5     ``dG1 = X^T dT1'``          ``X``, M-last             ``dT1`` as        r0      64        8 r1      512 r0 r1
                                                             64 x 8 r1
B6     ``dG2' = Z' G3^T``          ``Z`` as 12 r1 x 8 r3     ``G3``, K-last    12 r1   8 r3      r2        96 r1 r2 r3
====== =========================== ========================= ================= ======= ========= ========= =================

The same tensor changes layout between steps: ``T1`` is the K-last A of F3
and the M-last A of B2, ``G2`` is K-last in F1 and M-last in B4, and ``X`` is
K-last in F2 and M-last in B5. The transpose layer handles all of them
without a copy.

At ranks ``r0 = r1 = r2 = 32`` and ``r3 = 1`` the forward pass is 2.20
million MACs and the backward pass 4.39 million. The working set (``Y`` and
``dY`` of 96 KiB each, ``T1``, ``dT1``, ``W``, ``Z``, the cores and their
gradients) fits easily in the 1 MiB unified memory.

Commands
--------

Every step runs output-stationary with the engine tiling of the architecture
document (section "Engine tiling"), as the planning model
(``python3 dv/model/fnp_tiling.py``) chooses it. The model gives each step an
engine grid ``Er x Ec x Ek``, the order of the engine fields, the block rows
and route of each operand and the slot tiling, and the model function
``tt_layer`` turns that plan into the step's ``LOOP`` and ``CONTRACT``
commands. Engine ``(er, ec, ek)`` computes output rows ``4 er + i`` and
columns ``4 ec + j`` at k ``ek`` of a block of ``4 Er x 4 Ec`` outputs. At
ranks 8 and 32 the fields are ordered ``ec``, ``er``, ``ek`` from the low
engine bit up, so the ``Ek`` engines that share an output sit at the top lane
bits. The command fields follow from the plan:

* The A route gives every engine of a row ``er`` the same four values, and
  the B route every engine of a column ``ec``. Both are grid routes (or row
  multicast when the operand already lies in the right lanes). The route
  offset holds the position of the step's values inside the held block.
* With ``Ek`` above 1 the reduction sums ``g = log2 Ek`` lanes at
  ``p = 7 - g`` (w7), one fold for each bit of ``ek``.
* The drain has ``G = log2 Er`` segments of ``4 Ec`` values, and the drain
  row pitch is the output's row length, so segment ``er`` of PE row ``i``
  lands on output row ``4 er + i``.
* Level 0 walks the four slots over four output blocks along M (or N), each
  slot with a hold entry of its own for the operand that differs. The k
  levels above it have PE_REDUCE set, and the tile levels are outermost. A
  walk moves the route offset while it stays inside a block and the block
  address when it leaves it, so a walk is split into one level for each block
  size it crosses.
* Output blocks that do not fill whole tiles go to a second command whose
  slots split K into ``P`` parts. Its innermost levels have ACC_REDUCE set and
  advance one k-step and one slot, and part ``q`` takes the k-steps ``q``,
  ``q + P`` and so on. Below its PE_REDUCE levels an operand's hold entry
  moves with the slot wherever its block address moves and stays where it
  does not, so the parts hold their blocks side by side and a block that
  several slots read is fetched once, as the model counts it.
* Every tile takes 16 accumulation rows of its own, and commands take their
  rows in turn across the whole layer, so consecutive commands seldom share a
  row region.

The plan at ranks 32 is the following. Routes give the block rows, the
pattern and ``L``, ``S``. Levels give the trip counts, innermost first.

====== ============ ================== ================== ====== === === === ====================
Step   Er x Ec x Ek A                  B                  Slots  G   g   p   Levels
====== ============ ================== ================== ====== === === === ====================
F1     4 x 2 x 4    16 rows, grid 2 1  16 rows, grid 3 2  M      2   2   5   4, 2, 2, 2, 6
F2     2 x 16 x 1   8 rows, grid 2 4   2 rows, row        M      1           4, 2, 8, 2, 2, 4
                                       multicast 6
F3     4 x 8 x 1    16 rows, grid 2 3  4 rows, row        M      2           4, 4, 2, 4, 8, 3
                                       multicast 5
B1     4 x 4 x 2    16 rows, grid 2 2  16 rows, grid 4 2  M      2   1   6   4, 4, 12, 8, 2
B2     8 x 4 x 1    4 rows, grid 2 2   4 rows, row        N, and 3           2, 2, 4, 128, and
                                       multicast 4        K/2                2, 2, 2, 128
B3     4 x 4 x 2    16 rows, grid 2 2  16 rows, grid 4 2  M      2   1   6   4, 4, 32, 2
B4     2 x 2 x 8    16 rows, grid 2 1  16 rows, grid 3 1  M      1   3   4   4, 2, 24
B5     2 x 16 x 1   4 rows, grid 2 4   2 rows, row        M      1           4, 2, 2, 16, 4
                                       multicast 6
B6     4 x 4 x 2    16 rows, grid 2 2  16 rows, grid 4 2  M      2   1   6   4, 4, 6, 2
====== ============ ================== ================== ====== === === === ====================

B2 has six output blocks of 32 x 16. Four take the slots along N, and the
other two go to a second command whose slots split K in two. At ranks 8 the
grids are smaller in K and F1, B4 and B6 have such a K split
(``python3 dv/model/fnp_tiling.py --ranks 8 8 8 1 --routes`` lists them). The
plan checks every route against the engine grid at every offset before it
emits a command, and ``python3 dv/model/fnp_tiling.py --check`` checks the
plan's rules at every rank from 1 to 32. The tiled commands give no tails, so
a step whose matrices fill a block only in part (F1 and B6 at ranks 8, 16,
24, 1, where K or N is 24 against blocks of 16) keeps the plan of 4 x 4
engine blocks that every step used before the engine tiling.

The model function ``tt_layer`` builds the loads, the work and the stores of
the whole layer at ranks of our choice and returns a check of ``Y``, ``dX``
and the three core gradients against a float64 chain on the same BF16 inputs.
Because the intermediates are rounded to BF16, this check allows a normwise
error of 2^-6. The bound of K x 2^-24 is checked on single contractions, where
the result is FP32. Three top-level cases use it: ``ttlayer_small`` at ranks
8, 8, 8, 1, ``ttlayer_r32`` at 32, 32, 32, 1, and ``ttlayer_mixed`` at 24,
16, 8, 2, whose plan tiles some steps one row of output blocks at a time and
cuts nests deeper than six levels into several commands. All three compare
every stored byte with the model.

Measured performance
--------------------

``make test-top_perf_ttlayer`` runs the layer at ranks 32 from operands
already in the unified memory, with a memory latency of 250 cycles. Each
window starts with a counter clear and ends with a barrier, so it also holds
the fetch of its first commands and the retirement of its last one.
Utilization is the layer's own M x K x N over 512 times the window's
``CYCLES``, and every step issues exactly its M x K x N / 512 compute steps,
so no product is repeated or padded.

========= ========= ================= ============
Window    Cycles    Layer MACs        Utilization
========= ========= ================= ============
Forward   4,809     2,195,456         89.2%
Backward  9,057     4,390,912         94.7%
Combined  13,866    6,586,368         92.8%
========= ========= ================= ============

The combined figure is held to the requirement of 85%. The same test then
runs every step again in a window of its own, after an empty window (a
barrier alone, 268 cycles) that gives the fixed part. A short step is
dominated by that fixed part, so the table also gives the step's cycles less
the empty window. The last column is computed by the planning model, not
measured.

====== ==== ============ ====== ======== ======== ============ ============ ===========
Step   Mode Er x Ec x Ek Slots  Window   Less     Utilization  Utilization  Computed
                                cycles   empty    of window    less empty   cycles
====== ==== ============ ====== ======== ======== ============ ============ ===========
F1     OS   4 x 2 x 4    M      548      280      35.0%        68.6%        192
F2     OS   2 x 16 x 1   M      1,396    1,128    73.4%        90.8%        1,024
F3     OS   4 x 8 x 1    M      3,439    3,171    89.3%        96.9%        3,072
B1     OS   4 x 4 x 2    M      3,432    3,164    89.5%        97.1%        3,072
B2     OS   8 x 4 x 1    N, K/2 3,521    3,253    87.2%        94.4%        3,072
B3     OS   4 x 4 x 2    M      1,382    1,114    74.1%        91.9%        1,024
B4     OS   2 x 2 x 8    M      544      276      35.3%        69.6%        192
B5     OS   2 x 16 x 1   M      1,396    1,128    73.4%        90.8%        1,024
B6     OS   4 x 4 x 2    M      553      285      34.7%        67.4%        192
====== ==== ============ ====== ======== ======== ============ ============ ===========

Every row was measured by ``make test-top_perf_ttlayer``. For the same plan
the planning model computes 4,702 cycles forward (91.2%) and 8,913 backward
(96.2%), 94.5% combined, so the measured passes take 107 and 144 cycles more.
