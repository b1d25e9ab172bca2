# Fulvetta-NPU

Fulvetta-NPU is a tensor-network training accelerator IP block in
SystemVerilog. It has 512 BF16 multiply-accumulators with FP32 accumulation in
32 contraction engines, two 128-lane transposable butterfly distribution
networks, an adding reduction butterfly, 1 MiB of 32-bank unified memory,
256 KiB of FP32 accumulation memory, a command sequencer, a DMA engine on one
256-bit AXI4 manager and an APB4 register block. Everything runs on one clock,
360 MHz in the ASAP7 reference flow.

```
  APB4 --> fnp_csr <--> fnp_cmd <--------> fnp_dma <--> AXI4 (256 bit)
                          |  steps            | 2 + 2 words
                          v                   v
              fnp_dnet A, B  <-- blocks -- fnp_umem (32 banks, XOR hash)
                          |                   ^
                          v                   | drained rows
              fnp_ce x 32 (4 x 4 PEs) --> fnp_rnet --> fnp_acc
```

## Features

- Commands fetched from a DRAM ring: `LOOP`, `PARAM`, `CONFIG`, `CONTRACT`,
  `DMA_LOAD`, `DMA_STORE`, `BARRIER`, `NOP`, with every illegal condition
  reported in index order and free-running 32-bit command indices.
- An eight-entry region scoreboard with in-order issue and out-of-order
  retirement, so DMA into one half of a ping-pong buffer overlaps a contraction
  on the other half.
- Contractions over a six-level loop nest in output-, weight- and
  input-stationary dataflow, with hold buffers, transposition and multicast
  routing, reductions over groups of 1 to 32 engines and drain to BF16 or FP32.
- Bit-exact numerics: exact BF16 products, one round-to-nearest-even per FP32
  add, subnormals, infinities, canonical NaN, and present bits so that padded
  lanes never change a result.
- 4-D strided, unaligned DMA with 16 reads and 8 writes outstanding,
  out-of-order read return, SLVERR and DECERR reporting, and abort.
- Counters of cycles, MAC-busy, bank-conflict and DMA-stall cycles, read
  atomically over APB.

The vector unit is not part of this release, so `VECTOR` is illegal (error
code 5). The specification fixes its behaviour for later.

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
applies each of the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`
to a copy of the tree and runs the test that must catch it. The four
survivors are equivalent to the design: two are proved so by eqy and two are
waived with their reasons in `dv/mutants/equivalent.tsv`.

Other targets: `make formal` (SymbiYosys proofs, outside CI because the
bounded proofs take about half an hour), `make coverage` (Verilator line and
branch coverage), `make perf-sweep` (the full bank-conflict stride sweep),
`make synth` (synthesis unit by unit) and `make pnr` (layout of the
four-engine build). The tools behind each target are named in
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

Every figure below was measured with the make target named beside it. The
simulation figures come from this tree. The synthesis and layout figures come
from the RTL as it stood before the operand staging queue was deepened from 8
to 16 blocks and before the last assertion-only fixes, and have not been
measured again since. The targets are the requirements' figures.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Reference layer (64 tokens, 768 = 8 x 12 x 8, ranks 32) forward and backward, every output byte against the model | bit-exact | bit-exact | `make test-top_ttlayer_r32` |
| Contractions in OS, WS and IS, ranks 1 to 32, mode sizes 2 to 16, K-last and M-last operands | bit-exact, normwise error within K x 2^-24 in the model | bit-exact | `make test-top_contract_os`, `_ws`, `_is`, `_reduce` |
| BF16 multiply-accumulate against SoftFloat | 201,018 of 201,018 cases | every case | `make test-mac_sim` |
| FP32 add against SoftFloat | about 205,000 of 205,000 cases | every case | `make test-fadd_sim` |
| MAC utilization, one dense OS contraction (128 x 128 x 256, operands resident) | 91.0% | at least 85% | `make test-top_perf_dense` |
| MAC utilization, reference layer forward and backward, operands resident | 67.6% counting every product of present operands, 20.3% counting the layer's own 6.59 million MACs | at least 85% | `make test-top_perf_ttlayer` |
| Cycles of a transposed (K-last) against a plain (M-last) fetch, 64 x 128 x 128 | 2,624 against 2,622 | the same | `make test-top_perf_transpose` |
| Bank-conflict cycles over all cycles, every step fetching new A and B blocks, 12 strides plain and transposed | 0% to 14.8% | under 3% at every stride | `make test-top_perf_stride` (all 64 strides: `make perf-sweep`) |
| DMA read and write bandwidth at 250-cycle latency, concurrent | 29.6 and 31.9 B a cycle | 30.8 and 32 B a cycle (plan budget) | `make test-dma_bandwidth_sim` |
| DMA-caused compute stalls, 1.125 MiB streamed through ping-pong halves, 250-cycle latency with random backpressure | 4.3% (utilization 89.1%) | at most 5% | `make test-top_perf_stream` |
| Abort with 16 reads and 8 writes outstanding until quiet | 387 to 451 cycles | within 2,000 | `make test-dma_abort_sim` |
| Abort during top-level traffic until the AXI port is quiet | 93 cycles | within 2,000 | `make test-top_perf_abort` |
| Synthesis, unit by unit at 2.78 ns, slow corner (sum of units) | 2,573,139 cells, 625 macros; setup met on the layout estimate for every unit, worst +3 ps (unified memory) | no negative slack | `make synth` |
| Line and branch coverage over every Verilator test | 99.1% and 99.6% | 90% | `make coverage` |
| Layout of the four-engine build | 563,780 cells; after global route WC setup +303 ps, BC hold +12.9 ps; detailed route stops with 2,533 DRC violations at register-file macro pins | every net routed, no DRC, no negative slack | `make pnr` |

## Known issues

Tests that fail for a known reason are listed with their cause in
`dv/known_failures.txt`. They are:

- `top_perf_ttlayer`: the reference layer reaches 67.6% against 85% as the
  test counts it (every product of two present operands). The test's count
  includes products that multicast routes repeat, so the layer's own MACs give
  only 20.3%. Two host plans were tried (46.9% and then 67.6% as counted).
  Each 16-row tile leaves about 65 idle cycles, and the routing patterns
  cannot give engines different row blocks while they share a narrow or
  K-last B operand, so the target needs hardware work as well as planning.
- `top_perf_transpose`: a transposed fetch costs a fixed two cycles more than
  a plain one over a whole contraction.
- `top_perf_stride`, `umem_sim`, `umem_vlt`, `umem_offset_sim`: bank-conflict
  stalls exceed 3% at some strides when both fetch ports take a new block
  every cycle. Every data check passes.
- `formal_dma_read_return`: the DMA read-return proof is undecided. The
  read-ID and RREADY proof passes, and the same properties are checked as
  assertions in the DMA unit tests.

Other open points:

- The vector unit is not built, so `VECTOR` is illegal and use case 4
  (optimizer step and gradient compression) is not available. The
  specification fixes its behaviour, including INT8 quantization of all-zero
  and tiny groups and the regions of AdamW.
- `make pnr` does not finish: detailed routing of the four-engine build leaves
  DRC violations at the register-file macro pins. The full-size top level
  does not fit in memory for one synthesis run, so `make synth` runs unit by
  unit from the same constraints. Synthesis reports negative slack on the raw
  netlist with an ideal clock in the MAC alignment stage (-105 ps), the FP32
  adder's normalization stage (-121 ps), the sequencer's loop clamp and the
  unified-memory queue pointers (-345 ps), which layout repair closed in the
  four-engine build. No equivalence check of a netlist and no gate-level test
  has been run.
- `make formal` was run on this tree and passed every proof except the
  undecided `dma_read_return` in 2,093 seconds. Three proofs are bounded:
  `rnet_lanes` (20 cycles), `acc_requests` (18 cycles) and `umem_requests`
  (28 cycles, two banks). `dnet_route`, `fifo`, `rr_arb` and `dma_read_ids`
  are unbounded. The proofs run at 16 lanes. The checkers of the
  distribution-network, unified-memory and DMA proofs also run in their unit
  tests. The reduction network and accumulation memory carry concurrent
  assertions of their own, which have not been matched one for one against
  their proofs.
- `make coverage` is not part of CI. Run on this tree, it counted 99.1% of
  Verilator's line points (2,357 of 2,379) and 99.6% of its branch points
  (1,773 of 1,781) over every Verilator test, with no exclusion, against the
  90% figure. The Verilator runs are the unit tests and the four-engine
  top-level tests, because the full-size build does not compile within the
  test time limit, and the simulator counts no coverage. The test plan's
  cover points are not written yet.
- The counters are read in the performance tests, but exact counts for known
  conflict and DMA patterns are not checked.
- CI (`.ci/run`) took 612 seconds in a fresh clone on eight cores, just over
  the 10-minute aim. A machine with two cores will take several times longer.
- Known weaknesses: store bandwidth drops to 16 B a cycle for rows of 512 B
  because write bursts never span rows. Scoreboard entries are freed in
  order. The unified memory is about 1.67 million cells, mostly request
  queues. The operand staging queue and the writeback buffer use a small part
  of the macros behind them.

