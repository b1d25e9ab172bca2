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

Every step is an output-stationary ``CONTRACT`` with its ``LOOP`` levels, split
where one command would exceed the machine: at most 512 rows of a K-last A
(the accumulation rows), at most 128 columns of an M-last A and at most 128
output lanes. Parts take accumulation rows in turn across the whole layer, so
that consecutive parts seldom share rows and can overlap. The layout of each operand sets its block shape:

=================== ===================================================
Operand layout      Block and route
=================== ===================================================
A M-last            One row of 128 lanes per k, row multicast of 4
A K-last            16 rows of 8, transpose 16, row multicast of 4
B N-last            One row of 128 lanes per k, identity
B K-last            16 rows of 8, transpose 16, row multicast of 16
=================== ===================================================

The model function ``tt_layer`` builds the loads, the work and the stores of
the whole layer at ranks of our choice and returns a check of ``Y``, ``dX``
and the three core gradients against a float64 chain on the same BF16 inputs.
Because the intermediates are rounded to BF16, this check allows a normwise
error of 2^-6. The bound of K x 2^-24 is checked on single contractions, where
the result is FP32. Two top-level cases use it: ``ttlayer_small`` at ranks
8, 8, 8, 1 and ``ttlayer_r32`` at 32, 32, 32, 1. The second is slow and is
meant for a separate target.

Planned tiling (next revision)
------------------------------

The figures of this section are computed by the planning model
(``python3 dv/model/fnp_tiling.py --ranks 32 32 32 1``) for the engine
tiling that the architecture document plans for the next revision. They are
not measured, and the RTL does not implement that tiling yet. The measured
figure of today is the one of ``make test-top_perf_ttlayer``, 20.7% over
forward and backward.

The plan keeps the chain, the layouts and the order of the steps. Every step
stays output-stationary at ranks 32, but with its own engine grid
(``Er x Ec x Ek``, K split over ``Ek`` engines) and slot tiling, so no route
repeats a product and every step issues 512 useful products a cycle. The
fetch column gives the words that both fetch ports read a cycle, counting
16 words for every block:

====== ===== ===== ===== ==== ============ ====== ========== ============== ===========
Step   M     K     N     Mode Er x Ec x Ek Slots  Fetch      Planned cycles Planned
                                                  (words a                  utilization
                                                  cycle)
====== ===== ===== ===== ==== ============ ====== ========== ============== ===========
F1     384   32    8     OS   4 x 2 x 4    M      9.0        192            100%
F2     64    32    256   OS   2 x 16 x 1   M      3.0        1,024          100%
F3     512   32    96    OS   4 x 8 x 1    M      3.0        3,072          100%
B1     512   96    32    OS   4 x 4 x 2    M      5.0        3,072          100%
B2     32    512   96    OS   8 x 4 x 1    N,     3.3        3,072          100%
                                           then K
B3     64    256   32    OS   4 x 4 x 2    M      5.0        1,024          100%
B4     32    384   8     OS   2 x 2 x 8    M      10.0       192            100%
B5     32    64    256   OS   2 x 16 x 1   M      3.0        1,024          100%
B6     384   8     32    OS   4 x 4 x 2    M      4.2        192            100%
====== ===== ===== ===== ==== ============ ====== ========== ============== ===========

B2 has six output blocks of 32 x 16. Four of them take the slots along N,
and the other two go to a second command whose slots split K in two, each
part taking every second k-step.

The measured windows also hold the fetch of the first commands (250 cycles
of DRAM latency in the test), the retirement of the last command and the
wait of F3 for F2 and F1 (about 75 cycles), so the model plans 4,698 cycles
for the forward pass (91.3%), 8,911 for the backward pass (96.2%) and 13,609
for both, 94.5% against the requirement of 85%.

The margin depends on three things the model assumes: 64 writeback credits
(with today's 8 the same plan reaches 71%), no bank-conflict stalls once the
loop expander runs ahead, and steps of the next command issuing while the
previous one drains. The second is not shown. Stalls have been measured
only with both fetch ports taking a block every step, where transposed
fetches still lose more than plain ones, so the requirement that transposed
fetches take the same cycles as plain ones stays open under the plan. The
steps above read at most a third of that rate, and the architecture
document gives the model's figures with a stall term. At smaller ranks the
fixed window costs weigh more, and the steps with K = 8 are bound by the 16
updates that a tile sends through the reduction network, so at ranks 8, 8,
8, 1 the model plans 76%.
