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
make lint test elab
```

which `.ci/run` calls after installing what it needs (Debian packages and the
Python packages numpy, ml-dtypes and softfloatpy). `make test` runs every unit
and top-level test in the simulator, most of them also in Verilator, and
prints one line per test and a closing `N passed, N failed` line. Tests that
fail for a known reason are listed in `dv/known_failures.txt` and reported
without failing the run.

Other targets: `make formal` (SymbiYosys proofs), `make mutants` (deliberate
one-line faults run against their tests), `make coverage` (Verilator line and
branch coverage), `make perf-sweep` (the full bank-conflict stride sweep),
`make synth` (full-size synthesis) and `make pnr` (layout of a four-engine
build). The tools behind each target are named in `tools/README.rst`.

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

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
