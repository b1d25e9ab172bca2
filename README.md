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
make lint test elab mutants
```

which `.ci/run` calls after installing what it needs (Debian packages and the
Python packages numpy, ml-dtypes and softfloatpy). `make lint` runs Verilator
and slang on every build, `make elab` reads the whole design in synthesis and
refuses latches, loops and undriven or multiply driven nets, and `make test`
runs every unit and top-level test in the simulator, most of them also in
Verilator, and prints one line per test and a closing `N passed, N failed`
line. Tests that fail for a known reason are listed in
`dv/known_failures.txt` and reported without failing the run. `make mutants`
applies each of the 29 deliberate one-line faults of `dv/mutants/mutants.tsv`
to a copy of the tree and runs the test that must catch it. The survivors
that are equivalent to the design are proved so by eqy or waived with their
reasons in `dv/mutants/equivalent.tsv` (two of each). The vector unit has no
rows in the table yet.

Other targets: `make formal` (SymbiYosys proofs, run in parallel, outside CI
because the unified-memory proof alone takes over 20 minutes and one proof
is undecided), `make coverage` (Verilator line and branch coverage),
`make perf-sweep` (the full bank-conflict stride sweep), `make synth`
(synthesis of the full-size top in one run, units kept apart) and `make pnr`
(layout of the four-engine build). The tools behind each target are named in
`tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its `.f` file list, `rtl/fnp_top.f` for the whole design |
| `dv/` | Unit testbenches, the top-level testbench (`dv/top`), the reference model (`dv/model`), proofs, the mutant table |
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
| Every vector operation and format, quantization groups (zero, tiny, NaN, infinity, partial), SGD and AdamW steps, ordering, illegal codes, NaN index, abort and reset in a vector command | bit-exact, every check passes | bit-exact | `make test-top_vector_ops`, `_quant`, `_optim`, `_order`, `_illegal`, `_nan`, `_abort`, `_reset` |
| BF16 multiply-accumulate against SoftFloat | 201,018 of 201,018 cases | every case | `make test-mac_sim` |
| FP32 add against SoftFloat | about 205,000 of 205,000 cases | every case | `make test-fadd_sim` |
| Vector FMA against SoftFloat | 461,201 cases a run, simulator and Verilator | every case | `make test-vpu_fma_sim`, `test-vpu_fma_vlt` |
| Vector divide and square root against SoftFloat | 513,239 and 513,318 cases (two seeds), every special class | every case | `make test-divsqrt_sim`, `test-divsqrt_vlt` |
| MAC utilization, one dense OS contraction (128 x 128 x 256, operands resident) | 91.0% | at least 85% | `make test-top_perf_dense` |
| MAC utilization, reference layer forward and backward, in the layer's own 6.59 million MACs | 20.7% (forward 36.2%, backward 17.1%) | at least 85% | `make test-top_perf_ttlayer` |
| Cycles of a transposed (K-last) against a plain (M-last) fetch, 64 x 128 x 128 | 2,587 against 2,585 | the same | `make test-top_perf_transpose` |
| Bank-conflict cycles over all cycles, every step fetching new A and B blocks, 12 strides plain and transposed | plain strides 1 to 16 0%, worst plain 7.4% (stride 33), worst transposed 12.0% (stride 16) | under 3% at every stride | `make test-top_perf_stride` |
| The same over all 64 strides | 30 of 64 plain and 9 of 64 transposed strides under 3%, worst 10.6% plain (stride 42) and 16.6% transposed (stride 48), measured before the last vector-port change of the unified memory | under 3% at every stride | `make perf-sweep` |
| AdamW, 5,376 port accesses, issue to retirement | 6,433 cycles, 1.197 of the port-bound count | 1.05 times the count plus 200 | `make test-top_perf_vector_adamw` |
| INT8 quantization, 4,608 port accesses, issue to retirement | 4,748 cycles, 1.030 of the port-bound count | 1.05 times the count plus 200 | `make test-top_perf_vector_quant` |
| DMA read and write bandwidth at 250-cycle latency, concurrent | 29.6 and 31.9 B a cycle | 30.8 and 32 B a cycle (plan budget) | `make test-dma_bandwidth_sim` |
| DMA-caused compute stalls, 1.125 MiB streamed through ping-pong halves, 250-cycle latency with random backpressure | 3.85% | at most 5% | `make test-top_perf_stream` |
| Abort with 16 reads and 8 writes outstanding until quiet | 387 to 451 cycles | within 2,000 | `make test-dma_abort_sim` |
| Full-size synthesis in one run at 2.78 ns, slow corner, units kept apart (RTL before the vector unit was connected and before the last unified-memory changes) | 3,644,238 cells, 1,326 s, 11.2 GB; worst setup -2,348 ps (unified-memory write ready into the DMA and accumulation memory); engine -336 ps, reduction network -133 ps, sequencer -294 ps, register block -220 ps | no negative slack | `make synth` |
| Unified memory alone | 634,105 cells and 384 macros (was about 1.67 million cells) | well under 500,000 (plan aim) | `make synth SYNTH_TOPS=fnp_umem` |
| Vector unit alone | 502,811 cells and 81 macros; worst setup -634 ps on the raw netlist, mostly inside the divide/square-root digit path | no negative slack | `make synth SYNTH_TOPS=fnp_vpu` |
| Layout of the four-engine build (RTL at the start of the unified-memory and vector-unit work) | 563,780 cells, every net routed, 0 router DRC violations; WC setup +298 ps and hold +41 ps, BC setup +1,111 ps and hold -54.9 ps at about ten output ports | every net routed, no DRC, no negative slack | `make pnr` |

## Known issues

Tests that fail for a known reason are listed with their cause in
`dv/known_failures.txt`. They are:

- `top_perf_ttlayer`: the reference layer reaches 20.7% in its own MACs
  against 85%, and more only if the products that multicast routes repeat are
  counted. Each 16-row tile
  leaves about 65 idle cycles, every step runs output-stationary, and the
  routing patterns cannot give engines different row blocks while they share
  a narrow or K-last B operand, so the target needs work in the sequencer,
  the networks and the engines.
- `top_perf_transpose`: a transposed fetch costs a fixed two cycles more than
  a plain one over a whole contraction.
- `top_perf_stride`, `umem_offset_sim`: bank-conflict stalls exceed 3% at
  some strides when both fetch ports take a new block every cycle, now mostly
  at strides above 16 and in transposed fetches. Every data check passes.
  Deepening the issue stage's step queue from 16 to 32 lowered the transposed
  worst case from 16.6% to 9.0% in a trial and is the next step.
- `top_perf_vector_adamw`: AdamW takes 1.197 times its port-bound count at the
  top level against 1.05, while the unit test with an ideal port meets it.
  The in-place writes of the weight and moments wait for queued reads of the
  same bank row, which loads of later beats keep filling.

Other open points:

- Timing: the full-size top has negative setup slack at the slow corner on
  the raw netlist. The worst paths (about -2.35 ns) run from the unified
  memory's write-ready outputs, which are combinational from the bank
  arbitration, into the DMA engine and the accumulation memory's writeback.
  The engine's MAC stage 3 (-336 ps), the FP32 adder's first stage (-133 ps),
  the sequencer's decode-to-scoreboard path (-294 ps), the register block's
  64-bit counters (-220 ps) and the vector unit's divide/square-root digit
  path (-132 ps alone, -634 ps in the unit) also miss. The full-size run has
  not been repeated with the vector unit connected.
- `make pnr` routes the four-engine build with no DRC violation after the
  register-file macros are nudged onto the routing tracks, but hold misses at
  the fast corner by 54.9 ps on about ten output ports, because the ports'
  virtual clock keeps a fixed latency that the fast corner's clock tree does
  not reach. The layout was made from the RTL at the start of the
  unified-memory and vector-unit work and has not been repeated. No
  equivalence check of a routed netlist and no gate-level test has been run.
- `make formal` is outside CI. Run in parts on this tree: `fifo`, `rr_arb`,
  `dma_read_ids` and `dnet_route` pass unbounded, `rnet_lanes` passes bounded
  at 18 cycles (at 16 lanes the network takes 16 cycles, so a reduction taken
  in the first cycle out of reset comes out in cycle 17), `acc_requests`
  passes bounded at 18 cycles in 565 s (a drain reaches writeback 8 cycles
  after its update and lands 2 cycles later), and `umem_requests` passed
  bounded at 28 cycles with two banks in 1,358 s on the unified memory before
  its last vector-port change, which has not been proved since.
  `dma_read_return` is undecided. Every reduction-network and
  accumulation-memory proof property also runs in their unit tests through
  bound checkers. The vector unit has no proof yet.
- `make coverage` is outside CI and was not run on this tree; the last run,
  before the vector unit, counted 99.1% of lines and 99.6% of branches over
  every Verilator test. The test plan's cover points are not written yet.
- The vector unit has no mutant rows yet. Five drawn lines were tried on a
  copy: one did not build, one hung the unit test past the wall-clock limit
  because the testbench did not stop on a hung command (it now does), and one
  (the reset value of a register that every command start reloads) survives
  as equivalent, which the mutant proof set-up cannot show, while both
  waivers are taken. The rows join the table with a proof method for that
  case.
- The counters are read in the performance tests, but exact counts for known
  conflict and DMA patterns are not checked.
- CI (`.ci/run`) took 1,680 seconds in a fresh clone on eight cores: 158
  tests passed, 5 failed for their listed reasons, and the mutant table
  gave 25 kills and 4 survivors, two proved equivalent and two waived. That
  is well over the 10-minute aim, mostly the full-size top-level tests in
  the simulator, and a machine with two cores will take several times
  longer.
- Known weaknesses: store bandwidth drops to 16 B a cycle for rows of 512 B
  because write bursts never span rows. Scoreboard entries are freed in
  order. One vector command runs at a time, so each pays 45 to 72 cycles of
  fill and drain. Fetch-block reuse in the unified memory stops after any
  write. A sequencer stop and `CTRL` clear zero the count of command-fetch
  beats still in flight, so software should wait for `STATUS.IDLE` before
  enabling again. Operand extents decide `VECTOR` overlap, so interleaved
  disjoint operands are refused.
