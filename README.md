# Fulvetta-NPU

Fulvetta-NPU is a tensor-network training accelerator IP block in
SystemVerilog. It has 512 BF16 multiply-accumulators with FP32 accumulation in
32 contraction engines, two 128-lane transposable butterfly distribution
networks, an adding reduction butterfly, 1 MiB of 32-bank unified memory,
256 KiB of FP32 accumulation memory, a command sequencer, a DMA engine on one
256-bit AXI4 manager, an FP32 vector unit and an APB4 register block.
Everything runs on one clock, 360 MHz in the ASAP7 reference flow.

```
  APB4 --> fnp_csr <--> fnp_cmd <--------> fnp_dma <--> AXI4 (256 bit)
                          |  steps            | 2 + 2 words
                          |  vector commands  v
                          |---> fnp_vpu <--> fnp_umem (32 banks, XOR hash)
                          v     (32 lanes)    |   ^
              fnp_dnet A, B  <-- blocks ------+   | drained rows
                          |                       |
                          v                       |
              fnp_ce x 32 (4 x 4 PEs) --> fnp_rnet --> fnp_acc
```

## Features

- Commands fetched from a DRAM ring: `LOOP`, `PARAM`, `CONFIG`, `CONTRACT`,
  `DMA_LOAD`, `DMA_STORE`, `VECTOR`, `BARRIER`, `NOP`, with every illegal
  condition reported in index order and free-running 32-bit command indices.
- An eight-entry region scoreboard with in-order issue and out-of-order
  retirement, so DMA into one half of a ping-pong buffer overlaps a contraction
  on the other half. A `VECTOR` derives its regions from its operands.
- Contractions over a six-level loop nest in output-, weight- and
  input-stationary dataflow, with hold buffers, transposition and multicast
  routing, reductions over groups of 1 to 32 engines and drain to BF16 or FP32.
- Bit-exact numerics: exact BF16 products, one round-to-nearest-even per FP32
  add, subnormals, infinities, canonical NaN, and present bits so that padded
  lanes never change a result.
- A 32-lane FP32 vector unit: add, subtract, multiply, FMA, min, max, scale,
  AXPY, divide, square root, conversions between BF16, FP32 and INT8, INT8
  gradient quantization with one scale per 32 elements and dequantization,
  SGD with momentum and AdamW in one command, each step rounded once. Every
  lane has an FMA and a divide/square-root digit recurrence.
- 4-D strided, unaligned DMA with 16 reads and 8 writes outstanding,
  out-of-order read return, SLVERR and DECERR reporting, and abort.
- Counters of cycles, MAC-busy, bank-conflict and DMA-stall cycles, read
  atomically over APB.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, command formats, numerics, ordering, errors, abort, reset, unit interfaces |
| `doc/architecture.rst` | How the block is built, for a new colleague |
| `doc/bank_hash.rst` | The unified-memory bank map and its worst cases |
| `doc/reference_layer.rst` | The reference TT layer and the commands host software gives for it |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `sw/fnp_regs.h` | Register map and command layout for host software |
| `tools/README.rst` | Which tool runs each step, with versions |

## Building and testing

The test command is

```
make lint test elab mutants formal coverage
```

which `.ci/run` calls after installing what it needs (Debian packages and the
Python packages numpy, ml-dtypes and softfloatpy). Lint, tests, proofs and
coverage run as one pool of `JOBS` jobs (every core by default), the longest
first, and each goal then prints its own results. `make lint` runs Verilator
and slang on every build, `make elab` reads the whole design in synthesis and
refuses latches, loops and undriven or multiply driven nets, and `make test`
runs every unit and top-level test in the simulator, most of them also in
Verilator, and prints one line per test and a closing `N passed, N failed`
line. Tests that fail for a known reason are listed in
`dv/known_failures.txt` and reported without failing the run. Verilator
tests with the same build share it, and with coverage among the goals they
are built with coverage counters, so `make coverage` reads their data
instead of building them again. `make coverage` fails below 90% of the RTL's
lines or branches, on a cover point that no test hits and on a Verilator
test that left no coverage data; its exclusions are listed with their
reasons in `dv/cover/README.rst`. `make mutants` applies each of the 39
deliberate one-line faults of `dv/mutants/mutants.tsv` to a copy of the tree
and runs the test that must catch it. A row is found by its text when other
edits have moved its line, and `make mutants-check` lists the rows that
moved. The three survivors are listed with their reasons in
`dv/mutants/equivalent.tsv`: one is proved equivalent by eqy and two are
waived. `make formal` runs the
SymbiYosys proofs beside the tests. A proof that is not decided within its
time limit fails.

Other targets: `make perf-sweep` (the full bank-conflict stride sweep),
`make synth` (synthesis of the full-size top in one run, units kept apart),
`make pnr` (synthesis and layout of the four-engine build with eight vector
lanes, units kept as modules), `make gate` (a smoke test and an X-reset test
of that build's netlist) and `make eqcheck` (equivalence of that netlist with
its RTL, unit by unit; `EQ_NETLIST=synth` takes the synthesized netlist,
otherwise the routed one). The tools behind each target are named in
`tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its `.f` file list, `rtl/fnp_top.f` for the whole design |
| `dv/` | Unit testbenches, the top-level testbench (`dv/top`), the reference model (`dv/model`), proofs, cover points (`dv/cover`), gate-level tests (`dv/gate`), the mutant table |
| `doc/` | Specification and design documents |
| `syn/` | Constraints and the layout configuration |
| `sw/` | Register header |
| `tools/` | Tool commands and their notes |

## Measured results

Every figure below was measured with the make target named beside it, on
this tree unless the row says otherwise. The targets are the requirements'
figures.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Reference layer (64 tokens, 768 = 8 x 12 x 8, ranks 32) forward and backward, every output byte against the model | bit-exact | bit-exact | `make test-top_ttlayer_r32` |
| Contractions in OS, WS and IS, ranks 1 to 32, mode sizes 2 to 16, K-last and M-last operands | bit-exact, normwise error within K x 2^-24 in the model | bit-exact | `make test-top_contract_os`, `_ws`, `_is`, `_reduce` |
| Engine tiling at edge sizes: band and grid routes at every group and skip size, reductions of 2 to 128 lanes at positions 0, 2 and the top, the plan's OS grids with K split over slots (sizes 1 to 77), drain segments of 2 to 8 in BF16 and FP32, PAIR in WS and IS, 40 random mixes, and one illegal command for each new rule | bit-exact, every error record as the model gives it | bit-exact | `make test-top_tiling_band`, `_grid`, `_reduce`, `_os_grid`, `_segments`, `_pair`, `_mix`, `_illegal` |
| Every vector operation and format, quantization groups (zero, tiny, NaN, infinity, partial), SGD and AdamW steps, ordering, illegal codes, NaN index, abort and reset in a vector command | bit-exact, every check passes | bit-exact | `make test-top_vector_ops`, `_quant`, `_optim`, `_order`, `_illegal`, `_nan`, `_abort`, `_reset` |
| BF16 multiply-accumulate against SoftFloat | 201,018 of 201,018 cases | every case | `make test-mac_sim` |
| FP32 add against SoftFloat | about 205,000 of 205,000 cases | every case | `make test-fadd_sim` |
| Vector FMA against SoftFloat | 461,201 cases a run, simulator and Verilator | every case | `make test-vpu_fma_sim`, `test-vpu_fma_vlt` |
| Vector divide and square root against SoftFloat | 513,239 and 513,318 cases (two seeds), every special class | every case | `make test-divsqrt_sim`, `test-divsqrt_vlt` |
| MAC utilization, one dense OS contraction (128 x 128 x 256, operands resident) | 95.8% (8,547 cycles) | at least 85% | `make test-top_perf_dense` |
| MAC utilization, reference layer forward and backward, in the layer's own 6.59 million MACs | 92.8% (forward 89.2% in 4,809 cycles, backward 94.7% in 9,057 cycles); per step in `doc/reference_layer.rst` | at least 85% | `make test-top_perf_ttlayer` |
| Back-to-back tiles and commands with operands resident, idle cycles after the pipeline fills | OS 0 (1,536 cycles for 1,536 steps); WS 116 and IS 71 idle cycles for 512 compute steps | none | `make test-top_perf_b2b_os`, `_ws`, `_is` |
| Cycles of a transposed (K-last) against a plain (M-last) fetch, 64 x 128 x 128 | 2,401 against 2,400 | the same | `make test-top_perf_transpose` |
| Bank-conflict cycles over all cycles, every step fetching new A and B blocks, 12 strides plain and transposed | misses at plain 31 (3.8%) and 33 (7.3%) and transposed 2, 17, 31 and 33 (3.8% to 4.0%); the other 18 cases under 3% | under 3% at every stride | `make test-top_perf_stride` |
| The same over all 64 strides | 30 of 64 plain and 13 of 64 transposed strides under 3%, worst 10.6% plain (stride 42) and 8.9% transposed (stride 44), measured before the last fetch-path and unified-memory changes | under 3% at every stride | `make perf-sweep` |
| AdamW, 5,376 port accesses, issue to retirement | 5,503 cycles, 1.024 of the port-bound count | 1.05 times the count plus 200 | `make test-top_perf_vector_adamw` |
| INT8 quantization, 4,608 port accesses, issue to retirement | 4,660 cycles, 1.011 of the port-bound count | 1.05 times the count plus 200 | `make test-top_perf_vector_quant` |
| Vector commands back to back in the unit testbench (port always ready, 6 cycles of latency): two batches of eight mixed commands, five of them 1 to 4 beats tall and up to 32 columns wide and three large ones | 664 cycles for 506 port accesses and 635 for 515 | 1.05 times the count plus 200 (732 and 741) | `make test-vpu_sim` |
| DMA read and write bandwidth at 250-cycle latency, concurrent | 29.6 and 31.9 B a cycle | 30.8 and 32 B a cycle (plan budget) | `make test-dma_bandwidth_sim` |
| DMA-caused compute stalls, 1.125 MiB streamed through ping-pong halves, 250-cycle latency with random backpressure | 4.18% | at most 5% | `make test-top_perf_stream` |
| Abort with 16 reads and 8 writes outstanding until quiet | 371 cycles | within 2,000 | `make test-dma_abort_sim` |
| Full-size synthesis in one run at 2.78 ns, slow corner, units kept apart (the tree before the unified memory's registered vector write permission and stored write banks) | 4,618,911 cells, 1,244 s, 15.8 GB; worst setup -129 ps in the vector unit (a divider digit stage), unified memory -112 ps (from the vector port's dispatch register through its write permission and the bank arbitration into the writeback buffer count); accumulation memory +67 ps, engine +88 ps, sequencer +216 ps, reduction network +288 ps, DMA +306 ps, networks +717 ps, register block +981 ps; the layout estimate misses by 22 ps. With the unified memory's submodules also kept apart the unified memory misses by 790 ps across a submodule boundary | no negative slack | `make synth` |
| Unified memory alone | 639,763 cells (57,445 registers); meets the clock by 29 ps on the path report (from the fetch stage's request register into a fetch port's dispatch register) and by 8 ps on the layout estimate (from the vector buffer through the bank arbitration into the DMA write buffer's count) | well under 500,000 cells (plan aim), no negative slack | `make synth SYNTH_TOPS=fnp_umem` |
| Other units, each alone, after the re-pipelining | accumulation memory 366,360 cells, +110 ps (layout estimate +7 ps); DMA 56,424 cells, +359 ps (+171 ps); sequencer 102,274 cells, +92 ps (+56 ps); engine 71,025 cells, +207 ps (+213 ps); reduction network 536,039 cells, +239 ps (+124 ps); one distribution network 63,514 cells, +949 ps (+816 ps) | no negative slack | `make synth SYNTH_TOPS=fnp_acc`, `fnp_dma`, `fnp_cmd`, `fnp_ce`, `fnp_rnet`, `fnp_dnet` |
| Vector unit alone, eight command contexts and one divider digit a stage | 588,048 cells; -262.6 ps on the path report, from the store buffer's read pointer through the room check and the beat entry into the contexts' record counts (-196.7 ps into the reserved-record count), a path that the RTL after this run takes off the entry and that has not been synthesized again; divider +577.1 ps at its worst endpoint (round and pack), FMA +20.7 ps; +194.4 ps on the layout estimate; the divider alone before the command contexts, 562,670 cells, FMA -87.1 ps and no divider endpoint among the 1,000 worst | no negative slack | `make synth SYNTH_TOPS=fnp_vpu SYNTH_PATTERNS='g_lane*.u_lane.u_divsqrt g_lane*.u_lane.u_fma u_sched u_load u_store u_port'` |
| Layout of the four-engine build with eight vector lanes (`NUM_ENGINES=4`, `VPU_LANES=8`), units kept as modules | not measured on this tree: the 788,741-cell run reached global placement (4.6 GB peak) and was stopped there, an estimated 4 to 6 hours short of the end; the last complete layout, of the RTL before the unified-memory and vector-unit work (563,780 cells), routed every net with 0 router DRC violations, WC setup +298 ps and hold +41 ps, BC setup +1,111 ps and hold -54.9 ps at about ten output ports | every net routed, no DRC, no negative slack | `make pnr` |
| Equivalence of the four-engine synthesized netlist with its RTL, unit by unit (synthesized with the unified memory's submodules kept apart, as `make synth` did then) | top level with the units as black boxes and eight units equivalent (sequencer the longest, 1,043 s); the vector unit gave no answer (its eight-lane netlist dropped 48 register files that nothing read, which the reference kept; the input buffer is now sized by the lane count, and the run has not been repeated); the routed netlist is not proved | every job equivalent | `make eqcheck EQ_NETLIST=synth` |
| Gate-level tests of the four-engine netlist with eight vector lanes | DMA smoke case bit-exact (1,668 DRAM bytes in 900 cycles); from X, 8 control outputs known from reset for 212 cycles | pass | `make gate` |
| Line and branch coverage over the 57 Verilator tests (unit builds and the four-engine top), and the test plan's cover points, in CI | 99.2% of lines (3,986 of 4,017), 99.7% of branches (2,752 of 2,761), 98 of 98 cover points, no exclusions | 90% each, every cover point | `make coverage` (with `make test` in one run) |
| Aborts with bursts and accumulations in flight, every word a cut command may write checked as old or new, the registers defined after an abort, and a run afterwards, also the same contraction again without a reset | pass (744 of 6,880 checked granules were written before the abort) | pass | `make test-top_abort_bursts`, `test-top_abort_accumulate`, `test-top_abort_rerun`, `test-top_vlt_abort_bursts`, `test-top_vlt_abort_accumulate`, `test-top_vlt_abort_rerun` |
| Counters of known command streams | MAC_BUSY equal to the compute steps in OS, WS and IS windows, CONFLICT 0 on held blocks, DMA_STALL 0 with operands resident, CYCLES grows by exactly the cycles between two reads | exact | `make test-top_counters_exact` |
| Proofs | every proof passes, see below | every proof decided | `make formal` |

The proofs, from the CI run on the tree before the unified-memory changes,
in which the proofs ran beside the tests and the longest took 1,609 s, and
for `umem_requests` from a local run on this tree:

| Proof | Kind | Time |
|---|---|---|
| `fifo`, `rr_arb` | unbounded | 2 s and 3 s |
| `dma_read_ids` | unbounded, full size | 7 s |
| `dma_read_return` | unbounded, 4 IDs and 8 landing slots | 43 s |
| `dnet_route` | unbounded, 16 lanes, every pattern including band and grid | 149 s |
| `rnet_lanes` | bounded, 20 cycles, every legal group position and PAIR | 140 s |
| `acc_requests` | bounded, 19 cycles | 198 s |
| `umem_requests` | accounting bounded, 23 cycles, two banks; the bank's and the write ports' wait bounds unbounded | 1,897 s (accounting 1,894 s, write ports 702 s and 10 s, bank 8 s; `make JOBS=2 formal-umem_requests` beside other jobs on a shared machine, not in CI) |
| `vpu_port` | bounded, 21 cycles, 8 lanes, and the request register's wait bounds unbounded (measured on this branch with other jobs running, not in CI) | 470 s |
| `vpu_load` | bounded, 11 cycles, 4 slots (measured on this branch, not in CI) | 167 s |

## Known issues

Tests that fail for a known reason are listed with their cause in
`dv/known_failures.txt`. They are:

- `top_perf_b2b_ws`, `top_perf_b2b_is`: back-to-back WS and IS preload and
  compute pairs leave 116 and 71 idle cycles for 512 compute steps, against
  none. The preload expander that lets a preload run beside the compute
  before it, and mode changes without emptying the engines, are part of the
  engine-tiling plan (architecture document, section "Engine tiling") but
  are not built. The reference layer does not need them, since its plan is
  output-stationary at ranks 8 and 32. Every result is bit-exact.
- `top_perf_transpose`: a transposed fetch costs one cycle more than a plain
  one over a whole contraction (2,401 against 2,400). Its plan has one more
  `LOOP` ahead of the `CONTRACT`, whose two beats arrive two cycles before
  the `CONTRACT`'s, and no change after the fetch can win them back. A
  shorter path from the beats to decode moves both windows alike. From the
  `CONTRACT`'s arrival the transposed run is one cycle faster.
- `top_perf_stride`, `umem_offset_sim`: bank-conflict stalls exceed 3% at
  plain strides 31 and 33 and transposed strides 2, 17, 31 and 33 when both
  fetch ports take a new block every cycle. Deepening the fetch-ahead to 32
  steps cleared the other transposed strides. Every data check passes.
Other open points:

- Timing: the full-size run still has negative setup slack at the slow
  corner on the path report, in two units. In the vector unit (-129 ps) a
  divider digit stage missed, where the unit alone met the clock by 5.6 ps.
  The divider now takes one digit a stage (latency 28) and its worst
  endpoint has +577 ps with the unit alone, but the command contexts added a
  path from the store count through the beat entry that missed by 263 ps in
  the same run; it is now registered, and neither the unit nor the full-size
  top has been synthesized again. In the unified memory (-112 ps) the path runs from the vector
  port's dispatch register through its write permission and the bank
  arbitration into the writeback buffer's count. The write permission is now
  a register, the write buffers keep the bank of every word and the fetch
  stage decodes its row shift ahead of its register, and the unit alone now
  meets the clock by 29 ps on the path report and 8 ps on the layout
  estimate (`make synth SYNTH_TOPS=fnp_umem`). The full-size run has not
  been repeated on this tree. Every other unit meets the clock, and the
  engine, accumulation memory, sequencer and DMA paths of the earlier run are
  closed. Synthesis sizes its cells to its own layout estimate, which misses
  by 22 ps, so the path report and the estimate differ.
- The unified memory is 639,763 cells, above the aim of well under 500,000.
  About a third are the multiplexers that bring a bank's word to an assembly
  lane, and the changes that would cut them each cost fetch throughput in the
  cycle model.
- Layout: the four-engine build that `make pnr` lays out now has eight vector
  lanes (788,741 cells), because with 32 lanes (1,050,144 cells) global
  placement ran out of memory on this machine. Its layout reached global
  placement within 4.6 GB and was stopped there, because the rest needs an
  estimated 4 to 6 hours, so no routed figures exist for this tree. The
  layout figures above are from the RTL before the unified-memory and
  vector-unit work. The units now stay modules through layout, so that the
  routed netlist can be proved unit by unit. The synthesized netlist of the
  same build is proved equal to its RTL for the top level and eight units;
  the vector unit gave no answer, because its eight-lane netlist dropped 48
  register files of the input buffer that nothing read while the reference
  kept them. The buffer now keeps only the words its lanes read (256 bits a
  slot with eight lanes), and the equivalence run has not been repeated.
- Coverage covers the unit builds and the four-engine top. The full-size top
  does not compile in Verilator within the time limit.
- Proofs: `dma_read_return` is proved on a build with 4 IDs and 8 landing
  slots, and the full size is checked only by the simulation assertions. The
  vector-unit proofs of the whole unit and of its load side are bounded at 25
  and 11 cycles, which reach a one-beat command's first writes but not long
  commands; the vector port's write and read wait bounds are proved without
  a bound on its request register alone (`vpu_port`, task `arbiter`). `umem_requests` proves the
  banks' and the write ports' wait bounds without a bound, which give the
  writeback and DMA write bounds (22 cycles at its size) and the vector write
  bound from the cycle the write is the port's oldest request. The read
  ports' bounds (fetch 16, DMA read 22 and vector 58 cycles) are proved
  only to 23 cycles from reset, which covers the fetch bound alone, and
  otherwise by the simulation assertions (`dv/umem/formal/README.rst`).
- Abort: abort done now waits for the unified memory's fetch ports, which an
  assertion checks, but no top-level case clears ABORT at once while a fetch
  block is held back by bank conflicts.
- CI (`.ci/run`, the test command above) took 1,784 seconds in a fresh
  clone on eight cores: lint and the synthesis read clean on every build,
  191 tests passed, 5 failed for their listed reasons, the mutant table gave
  36 kills and 3 survivors (one proved by eqy, one by a sequential proof, one
  waived), all 10 proofs passed (`umem_requests` the longest at 1,609 s, with
  a limit of 3,000 s), and coverage passed as above. A machine with two cores
  would take about four times as long.
- The counters are checked exactly where the specification fixes them
  (`top_counters_exact`). CYCLES of a whole command stream, CONFLICT beside
  drains, DMA or vector traffic, and DMA_STALL while a contraction waits on a
  DMA command are not fixed by the specification and are only bounded.
- Known weaknesses: store bandwidth drops to 16 B a cycle for rows of 512 B
  because write bursts never span rows. Scoreboard entries are freed in
  order. Up to eight vector commands are in the vector unit at once, so a
  stream pays the fill and drain about once, but a command whose program
  keeps the FMA busy every cycle (`ADAMW`, `QUANT`) enters the lanes
  only when the tail of the one before has left the FMA, and a command alone
  still pays 50 to 127 cycles of fill and drain (`make test-vpu_sim`). Fetch-block reuse in the unified
  memory stops after any write. Operand extents decide `VECTOR` overlap, so
  interleaved disjoint operands are refused. A vector read that is not the
  port's oldest can be passed by as many writes as the port's eight tags
  allow.
