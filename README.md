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
  Stationary preloads have their own expander and issue port, so a WS or IS
  preload runs through one network beside compute steps of its mode on the
  other slot pair, and the engines take a new mode without emptying.
- Bit-exact numerics: exact BF16 products, one round-to-nearest-even per FP32
  add, subnormals, infinities, canonical NaN, and present bits so that padded
  lanes never change a result.
- An FP32 vector unit of 32 lanes (8 or 16 in a smaller build, which takes
  each beat of 32 columns through its lanes in passes): add, subtract, multiply, FMA, min, max, scale,
  AXPY, divide, square root, conversions between BF16, FP32 and INT8, INT8
  gradient quantization with one scale per 32 elements and dequantization,
  SGD with momentum and AdamW in one command, each step rounded once. Every
  lane has an FMA and a divide/square-root digit recurrence. Up to eight
  `VECTOR` commands are in the unit at once, so the next one loads while the
  one before drains. The unit may start the commands it holds out of queue
  order, to run commands of one operation together (`ADAMW` and `QUANT` at
  32 lanes), and retires them in order.
- 4-D strided, unaligned DMA with 16 reads and 8 writes outstanding,
  out-of-order read return, SLVERR and DECERR reporting, and abort. Bursts
  run on across rows that follow each other in DRAM, up to 32 rows, the
  burst limit and the 4 KiB boundary.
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
and slang on every build (the full size, four engines, and the build that
`make pnr` lays out, with four engines and eight vector lanes), `make elab`
reads the full-size and the laid-out design in synthesis, assertion sections
included, and refuses latches, loops, undriven or multiply driven nets and
anything a simulator would run otherwise than synthesis builds it (such as an
index past the end of its array), and `make test`
runs every unit and top-level test in the simulator, most of them also in
Verilator, and prints one line per test and a closing `N passed, N failed`
line. Tests that fail for a known reason are listed in
`dv/known_failures.txt`, each with the figures it may miss, and reported
without failing the run. A listed test that misses another figure, or whose
simulation or data checks fail, fails the run. Verilator
tests with the same build share it, and with coverage among the goals they
are built with coverage counters, so `make coverage` reads their data
instead of building them again. `make coverage` fails below 90% of the RTL's
lines or branches, on a cover point that no test hits and on a Verilator
test that left no coverage data; its exclusions are listed with their
reasons in the notes "Cover points" (`dv/cover`). `make mutants` applies
each of the 46
deliberate one-line faults of `dv/mutants/mutants.tsv` to a copy of the tree
and runs the test that must catch it. A row is found by its text when other
edits have moved its line, and `make mutants-check` lists the rows that
moved. The four survivors are listed with their reasons in
`dv/mutants/equivalent.tsv`: one is proved equivalent by eqy and three are
waived. `make formal` runs the
SymbiYosys proofs beside the tests. A proof that is not decided within its
time limit fails.

Other targets: `make perf-sweep` (the bank-conflict figure of planned
contractions over all 64 strides), `make perf-sweep-stress` (the same over
contractions whose ports both take a new block every step), `make soak`
(`SOAK_SEEDS` random command streams of the case `SOAK_CASE`, `soak` or
`soak_vector`, against the reference model, three at a time), `make synth`
(synthesis of the full-size top in one run, units kept apart), `make pnr`
(synthesis and layout of the four-engine, four-bank build with eight vector
lanes, unit by unit, see below), `make pnr-unit-UNIT` (one unit's layout
again), `make gate` (a DMA and a vector smoke test and an X-reset test of
that build's netlist) and `make eqcheck` (equivalence of the routed netlist with its RTL,
unit by unit; `make eqcheck-unit-UNIT` proves one unit and `EQ_NETLIST=synth`
takes the synthesized netlist). The tools behind each target are named in
the notes "Tools" (`tools/`).

`make pnr` synthesizes the four-engine, four-bank build (`NUM_ENGINES=4`,
`VPU_LANES=8`) and lays it out unit by unit. The netlist is split into the
nine units and the top's own cells, and each part is laid out flat in a run
of its own from `syn/config.mk` and `syn/fnp_top.sdc`, two at a time. A unit
with several instances is laid out once. We lay the build out this way
because one hierarchical run of the whole build reached only global
placement after hours, while each unit alone takes minutes (the layout row
of the results table gives the largest). Every unit port has a minimum and a
maximum delay, given in the SDC as a share of the 2.78 ns period. The wiring
between units is budgeted there but not laid out. Hold is shared at each cut
in the same way. A unit keeps its outputs to other units steady until 0.01 of
the period after its clock, and the receiver assumes they may change from
0.005 on, which leaves 0.005 (14 ps) for the skew between the two units'
clock trees. Ports wired to the top's ports and the reset keep a minimum
delay of 0, because the SoC has given no hold budget.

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
| Stationary preloads beside compute on alternating slot pairs, the slot order behind a late compute, preloads into slots still being read in both orientations, and a layout switch on results still being written back across OS, WS, IS and OS | bit-exact | bit-exact | `make test-top_preload_mix`, `_order`, `_inflight`, `_layout_switch` |
| Every vector operation and format, quantization groups (zero, tiny, NaN, infinity, partial), SGD and AdamW steps, ordering, illegal codes, NaN index, abort and reset in a vector command | bit-exact, every check passes | bit-exact | `make test-top_vector_ops`, `_quant`, `_optim`, `_order`, `_illegal`, `_nan`, `_abort`, `_reset` |
| Vector commands back to back: random dependent and independent sequences, dependent chains, the NaN index with two commands in the unit, an abort with two commands in the unit | bit-exact, every check passes | bit-exact | `make test-top_vector_b2b_mix`, `_chain`, `_nan_pair`, `_abort_pair` |
| The laid-out build (four engines, eight vector lanes): every vector case of the full build, one beat of 32 FP32 columns copied, all 15 operations on rows of two and three beats with a short last beat, a NaN at column 8 or above and quantization groups whose largest magnitude lies in columns 24 to 31, a DMA round trip and OS, WS and IS contractions within 16 lanes | bit-exact, every NaN and register check passes | bit-exact | `make test-top_pnr_vector_ops` and the other `top_pnr_` and `top_vlt_pnr_` tests |
| The vector unit alone at 8, 16 and 32 lanes: all 15 operations in every input format on rows of 70 columns, a NaN at columns 8 to 37, quantization groups with their maximum in the last pass, a short quantization beat behind an SGD, one-cycle resets | bit-exact, every check passes | bit-exact | `make test-vpu_l8_sim`, `vpu_l16_sim`, `vpu_l8_vlt`, `vpu_l16_vlt`, `vpu_sim`, `vpu_vlt` |
| An abort written 0 to 10 cycles after a SLVERR read beat, a DECERR write response or a SLVERR command-fetch beat is accepted (four engines; 0 to 2 in Verilator), and an abort 300 cycles ahead of an error response | every error recorded with its code and index, STOPPED and IRQ_STATUS.ERROR set; no write lands after the early abort | recorded for every response accepted up to the abort's cycle | `make test-top_abort_error_load`, `_store`, `_fetch`, `_late`, `test-top_vlt_abort_error_short` |
| Updates of one accumulation row by tiles one or two steps apart, rows 2 or 3 apart, in one slot or the next: the sequencer's cases and `top_acc_row_order` in both simulators, the variants in the simulator | bit-exact, no update within the row gap | bit-exact | `make test-top_acc_row_order`, `_variants`, `test-cmd_row_overlap_vlt`, `cmd_row_overlap_small_vlt` |
| Resets of one cycle at 40 offsets after MAC_BUSY is seen growing in a 1,600-step contraction, and of 2, 3 and 4 cycles, then an APB access and a command in the first cycles after reset and random OS contractions (two offsets also in Verilator) | registers at their reset values, bit-exact, no assertion fired | no assertion, bit-exact | `make test-top_reset_short`, `_lengths`, `test-top_vlt_reset_short_pair` |
| DMA bursts across rows at every alignment of start and end, the exact burst cut and write strobes, strided rows one burst a row, SLVERR and DECERR inside joined bursts, abort with joined bursts in flight | byte-exact, every burst as the specification cuts it | byte-exact | `make test-top_dma_merge`, `_merge_bursts`, `_strided_bursts`, `_merge_slverr`, `_merge_two_errors`, `_merge_abort`, and `make test-dma_merge_sim` |
| BF16 multiply-accumulate against SoftFloat | 201,018 of 201,018 cases | every case | `make test-mac_sim` |
| FP32 add against SoftFloat | about 205,000 of 205,000 cases | every case | `make test-fadd_sim` |
| Vector FMA against SoftFloat | 461,201 cases a run, simulator and Verilator | every case | `make test-vpu_fma_sim`, `test-vpu_fma_vlt` |
| Vector divide and square root against SoftFloat | 513,239 and 513,318 cases (two seeds), every special class | every case | `make test-divsqrt_sim`, `test-divsqrt_vlt` |
| MAC utilization, one dense OS contraction (128 x 128 x 256, operands resident) | 95.8% (8,547 cycles) | at least 85% | `make test-top_perf_dense` |
| MAC utilization, reference layer forward and backward, in the layer's own 6.59 million MACs | 92.8% (forward 89.2% in 4,809 cycles, backward 94.7% in 9,057 cycles); per step in the document "Reference TT layer" | at least 85% | `make test-top_perf_ttlayer` |
| Back-to-back tiles and commands with operands resident, idle cycles after the pipeline fills | OS 0 (1,536 cycles for 1,536 steps); WS 67 and IS 18 idle cycles for 512 compute steps, with every preload beside the compute before it | none | `make test-top_perf_b2b_os`, `_ws`, `_is` |
| Mode changes OS to WS to IS to OS back to back with blocks and writeback credits ready | 0, 12 and 12 idle cycles | the specification's 0, 12 and 12 (interface specification, "Engine modes") | `make test-cmd_steps_mode_sim` |
| The same at the top level, counting every idle cycle of the added work | 57, 38 and 20 idle cycles (OS to WS to IS to OS, OS to WS to OS, OS to IS to OS) | 24, 12 and 12 | `make test-top_perf_modes` |
| Transposed (K-last) against plain (M-last) A in one contraction, from decode to retirement and over the compute steps: 64 x 128 x 128, and a planned 64 x 128 x 128 at each of the 12 CI strides | 64 x 128 x 128: 2,123 against 2,124 from decode, 2,046 against 2,047 over the compute steps; planned, K-last slower from decode at strides 7, 16, 31, 32 and 64 (1 to 11 cycles, worst 2,153 against 2,142 at 32) and over the compute steps at 16, 17, 31, 32 and 64 (1 to 10 cycles); the other strides meet | the K-last run takes no more cycles | `make test-top_perf_transpose_contract` |
| The same over a whole window of 64 x 128 x 128, command fetch included | 2,401 against 2,400 | the same | `make test-top_perf_transpose` |
| Bank-conflict cycles over all cycles of planned contractions with A and B at a row pitch of s words (reference-layer step B4 and the densest planned shape, plain and transposed, operands resident), 12 strides | B4 at most 0.73% at every stride; the dense shape misses at plain strides 7, 31, 32, 33 and 64 (3.2% to 19.8%) and transposed 1, 33 and 64 (3.3% to 5.2%); the other 40 cases under 3% | under 3% at every stride | `make test-top_perf_stride_plan` |
| The same over all 64 strides | Not run to the end on this tree: a run was stopped after 40 strides (1 to 13, 17 to 25, 33 to 42 and 49 to 58), in which B4 stays under 0.4%, dense transposed misses at 1 (5.2%) and 33 (3.3%), and dense plain misses at 23 strides, worst 9.4% at 37. Before each K half of A had its own hold entry, the whole sweep gave B4 under 0.8%, dense plain under 3% only at 1, 2, 4, 8 and 16 (worst 26.6%) and dense transposed misses at 1, 33, 63 and 64 | under 3% at every stride | `make perf-sweep` |
| Stress case beyond the requirement's condition: every step fetching new A and B blocks, 12 strides | misses at plain 31 (3.8%) and 33 (7.3%) and transposed 2, 17, 31 and 33 (3.8% to 4.0%); the other 18 cases under 3% | under 3% at every stride | `make test-top_perf_stride` |
| The stress case over all 64 strides (the tree before the unified memory's last timing changes, which left its cycles as they were in the unit and top-level tests run) | 30 of 64 plain and 14 of 64 transposed strides under 3%, worst 10.6% plain (strides 42 and 55) and 8.9% transposed (stride 44) | under 3% at every stride | `make perf-sweep-stress` |
| AdamW, 5,376 port accesses, issue to retirement | 5,503 cycles, 1.024 of the port-bound count | 1.05 times the count plus 200 | `make test-top_perf_vector_adamw` |
| INT8 quantization, 4,608 port accesses, issue to retirement | 4,660 cycles, 1.011 of the port-bound count | 1.05 times the count plus 200 | `make test-top_perf_vector_quant` |
| Eight independent vector commands of mixed operations back to back, 1,476 port accesses | 1,600 cycles, 1.084 of the count | 1.05 times the count plus 200 (1,749.8) | `make test-top_perf_vector_b2b` |
| Eight vector commands of random mixed operations at the top level, memory latency 2 cycles: 1 to 4 rows by 1 to 32 columns with up to three larger ones (up to 8 rows by 384 columns), every format mix each operation allows, outputs in place or apart; the twelve batches of least margin that a search outside CI found (828 random batches, then 2,823 variants of the closest ones) and four drawn from a fixed seed | three batches of one family miss by 2.0 to 4.0 cycles in the counter window (`ADAMW` 4 x 9, `MIN` 1 x 5, `QUANT` 1 x 357, `COPY` 1 x 13, `MAX` 4 x 24, `SQRT` 4 x 92, `QUANT` 6 x 204, `ADAMW` 1 x 25, 199 accesses: 413 cycles against 409.0) and meet at the vector unit's command port (408 cycles from the first command taken to the last done); the other 13 batches within their bounds, the least margin 1.6 cycles; the random batches alone no closer than 55.2 cycles (213 against 268.2); 26 s of simulation | 1.05 times the count plus 200 | `make test-top_perf_vector_mix` |
| Eight vector commands back to back at the top level, memory latency 2 cycles, alternating two operations: `QUANT` and `ADAMW` 4 x 32 (160 accesses), `ADAMW` and `SGD` 4 x 32, `SQRT` and `ADAMW` 4 x 32, `QUANT` and `ADAMW` 1 x 32; and mixed: `QUANT` 2 x 16, `ADAMW` 2 x 29, `SQRT` 6 x 121, `ADAMW` 1 x 12, `COPY` 4 x 13, `ADAMW` 2 x 387, `QUANT` 1 x 74, `ADAMW` 2 x 27 (286 accesses) | 261, 252, 258, 158 and 452 cycles | 1.05 times the count plus 200 (368, 401.6, 351.2, 242, 500.3) | `make test-top_perf_vector_alt` |
| The same in the vector unit alone at 32 lanes: every pair of the 15 operations at 4 rows and at 1 row, the long programs in both orders, a long `ADAMW` among `QUANT` commands, and commands handed over every 4 and every 12 cycles (249 batches) | every batch within its bound, the least margin 74 cycles (`COPY` and `ADAMW` 1 x 32, 163 against 237); `QUANT` and `ADAMW` 4 x 32 back to back 261 cycles against 368, every 12 cycles 363 against 445 | 1.05 times the count plus 200; batches handed over every 4 or 12 cycles, which the specification's rule does not cover, get the testbench's own allowance of 7 times the spacing less one | `make test-vpu_alt_sim` |
| Eight vector commands of random mixed operations in the vector unit alone, 1 to 4 rows by 1 to 32 columns with up to three larger ones, back to back: 200 random batches, 22 of least margin that searches found or that vary them, and one whose short `SQRT` is passed over for five `ADAMW` 4 x 256, at 32, 16 and 8 lanes | every batch within its bound; least margin 16 cycles at 32 lanes (262 against 278), 138 at 16 lanes and 148 at 8 lanes | 1.05 times the count plus 200, with the waits per change of operation at 16 and 8 lanes | `make test-vpu_mix_sim`, `test-vpu_l16_mix_sim`, `test-vpu_l8_mix_sim` |
| Streams of 64 vector commands in the vector unit alone, each handed over as soon as the unit takes it: two drawn like the mixed batches, with runs of `ADAMW` and `QUANT` around short `SQRT`, `COPY` and other commands, and one that starts with the batch whose `SQRT` is passed over for five `ADAMW` 4 x 256, at 32, 16 and 8 lanes, and at 32 lanes also in Verilator | bit-exact, every report in queue order, no watchdog fired. On a port that is always ready (the second stream's port stalls), the first and the third take 1,582 and 2,232 cycles at 32 lanes for bound counts of 1,137 and 1,833, with no port request in 446 and 400 cycles; 2,069 and 3,812 cycles at 16 lanes (counts 3,949 and 5,509) and 3,778 and 7,353 at 8 lanes (5,539 and 8,951). The longest wait from take to report is 354 and 1,248 cycles at 32 lanes | bit-exact, reports in queue order; the specification sets no cycle figure for more than eight commands | `make test-vpu_stream_sim`, `test-vpu_l16_stream_sim`, `test-vpu_l8_stream_sim`, `test-vpu_stream_vlt` |
| DMA read and write bandwidth at 250-cycle latency (from each address handshake to the first read beat or to the write response), concurrent | long rows 29.6 and 31.9 B a cycle; contiguous 512-byte rows 28.8 and 31.9; contiguous 512-byte rows from byte 5 29.5 and 30.0; 512-byte rows at a 1 KiB pitch 28.8 and 16.2; contiguous 32-byte rows 3.5 and 27.0 | 30.8 and 32 B a cycle (plan budget) | `make test-dma_bandwidth_sim` |
| DMA-caused compute stalls, 1.125 MiB streamed through ping-pong halves, 250-cycle latency with random backpressure | 4.23% | at most 5% | `make test-top_perf_stream` |
| Abort with 16 reads and 8 writes outstanding until quiet | 375 cycles, 435 with joined bursts in flight | within 2,000 | `make test-dma_abort_sim`, `test-dma_merge_abort_sim` |
| Abort at the top level, written once at least 8 read and 2 write bursts are outstanding (16 and 5 at the write), with a 128 KiB load, a contraction and a store queued | 541 cycles to a quiet AXI port, 780 from the CYCLES read before the abort write to the ABORT_DONE read | within 2,000 | `make test-top_perf_abort` |
| Full-size synthesis in one run at 2.78 ns, slow corner, units kept apart (the tree before the vector-lane, error-record and reset-check mends) | 4,639,392 cells, 944 s, 16.2 GB; on the path report worst setup -36.6 ps in the unified memory (the vector buffer's head fields through the write ports' bank requests and the bank arbitration into the writeback port's granted flags; 9 of the 1,000 listed endpoints miss, all there); every other unit meets: vector unit +15.3 ps, engine +24.2 (the MAC's normalizing shift into its sum), accumulation memory +65.3, sequencer +179.7, DMA +194.6, reduction network +258.2, networks +721.9, register block +1,033.0. On the layout estimate 21 paths miss, worst -28.9 ps, all from a unit register to a unit port or across the top between two units' ports: the unified memory's DMA-write ready (-28.9) and done (-9.4), the sequencer's failing-command index (-11.8), the reduction network's lanes (-8.5), a network's block input into its staging RAM (-7.7), the vector port's read data across the top (-4.9), and the accumulation memory's NaN tag (-2.8). The quiet path no longer misses. Before this tree the same target gave -72.9 ps and 23 misses on the estimate, worst -69.6 ps | no negative slack | `make synth` |
| Units synthesized alone, each against its own port budgets (the tree before the vector-lane, error-record and reset-check mends, whose synthesized logic in these units is the same) | unified memory 663,158 cells, -294.8 ps on the path report (the writeback buffer's read slot into the vector read port's arrival flags; 268 of the 1,000 listed endpoints miss), -191 ps on the layout estimate (the fetch stage's reuse shift into the fetch-block output); accumulation memory 366,269 cells, +42.4 ps, -8 ps on the estimate (abort in to writeback credit out); reduction network 535,362 cells, +82.5 ps (+76 ps); engine 68,606 cells, +140.8 ps (+316 ps); one distribution network 63,501 cells, +555.1 ps (+537 ps). On this tree: DMA 63,640 cells, -15.3 ps (the abort input into the load splitter's beat count; +14 ps on the estimate); sequencer 118,821 cells, +115.2 ps (+5 ps). The vector unit was not synthesized alone with its own budgets | no negative slack | `make synth SYNTH_TOPS=fnp_umem`, `fnp_acc`, `fnp_rnet`, `fnp_ce`, `fnp_dnet`, `fnp_dma`, `fnp_cmd` |
| Layout of the four-engine, four-bank build with eight vector lanes, unit by unit, with matched minimum port delays (one `make pnr` from synthesis to the checks, 838,541 cells, 1,239 s of layout with two parts at a time while other jobs ran; the four-engine synthesis of this tree's RTL gives a netlist byte for byte the same as the one laid out, whose RTL differs only in comments and assertions) | every net routed, 0 router DRC violations and WC and BC setup and hold met in all ten parts (setup/hold at WC, then at BC): register block +57.2/+27.0 and +119.2/+14.5 ps, sequencer +9.3/+34.8 and +93.9/+15.0, DMA +118.3/+42.6 and +179.5/+14.6, unified memory +490.2/+65.7 and +616.4/+19.4, networks +757.5/+39.2 and +845.4/+13.1, engine +742.2/+25.7 and +839.9/+13.5, reduction network +744.6/+31.4 and +837.3/+12.2, accumulation memory +84.8/+20.9 and +173.2/+14.3, vector unit (274,553 cells, 453 s) +51.4/+23.8 and +150.4/+28.5, top cells +94.0/+57.8 and +135.8/+24.5 | every net routed, no DRC, no negative slack, within three hours | `make pnr`, `make pnr-unit-UNIT` |
| Four-engine synthesis of this tree's RTL, path report before layout | worst setup -373.9 ps in the vector unit (the input buffer's read row into the maximum tree's partial maxima), -30.3 ps in the engine; unified memory +9.4 ps, sequencer +152.8, accumulation memory +178.5, DMA +293.2, reduction network +321.6, register block +894.6, networks +1,466.7; the layout estimate misses the clock by 174 ps on the same vector-unit path, which the layout above meets | no negative slack | `make synth-engines` (the first step of `make pnr`) |
| Equivalence of each routed part of the layout above with its RTL | top level with the units as black boxes (1 s), register block (2 s), DMA (38 s), unified memory (82 s), networks (3 s), engine (112 s), reduction network (28 s) and accumulation memory (26 s) equivalent from any power-up state under mode replace; the vector unit gave no answer from a reset of two cycles, in one run that ran out of its 10 GB memory budget after 5,748 s beside CI and one stopped after 4,740 s of its 7,200 s (`EQ_RSS_GB=13`); on the previous run of `make pnr` on the same RTL logic, which gave the same cell count and margins in every part, its job was equivalent in 3,078 s, as its synthesized module against the RTL and its routed module against the synthesized one register by register; the sequencer gave no answer from a reset of two cycles within 7,200 s (`make eqcheck-unit-fnp_cmd EQ_WALL_S=7200`, beside tests and, for its last 65 minutes, beside the vector unit's job) | every job equivalent | `make eqcheck`, `make eqcheck-unit-UNIT` |
| Gate-level tests of this tree's four-engine netlist with eight vector lanes (the synthesized netlist that the layout above was made from) | DMA smoke case bit-exact (1,668 DRAM bytes in 900 cycles); one VECTOR COPY of a 32-column FP32 beat bit-exact (192 DRAM bytes in 955 cycles, every column); from X, 8 control outputs known from reset for 212 cycles | pass | `make gate` |
| Line and branch coverage over the Verilator tests (unit builds and the four-engine top), and the test plan's cover points | 98.6% of lines (4,662 of 4,729), 98.7% of branches (3,706 of 3,756), 101 of 101 cover points, no exclusions | 90% each, every cover point | `make coverage` (with `make test` in one run) |
| Aborts with bursts and accumulations in flight, each started from a state seen at the ports (AXI bursts outstanding, MAC_BUSY growing) and checked at the abort write, every word a cut command may write checked as old or new, the registers defined after an abort, and a run afterwards, also the same contraction again without a reset; abort with a compute and a preload in flight; ABORT cleared at once while a fetch loses banks | pass | pass | `make test-top_abort_bursts`, `_accumulate`, `_rerun`, `_traffic`, `test-top_preload_abort`, `test-top_abort_conflict`, and the `top_vlt_` variants |
| Vector batches that the unit starts out of queue order, at the top level: NaN reports of commands that start late and early, conflicts with an older command, an abort with two commands started ahead of an older one, barriers, and at 8 lanes commands of every operation gathered. Streams of 24 to 40 commands with no barrier between, in which passed-over `SQRT`, `COPY`, `QUANT`, `ADD` and `MIN` commands hold all eight contexts: independent, with dependent `VECTOR`, `DMA_LOAD` and `DMA_STORE` commands behind them, and with NaNs in passed-over commands and in commands started ahead of them, at 32 lanes (8 streams, 257 commands) and at 8 lanes (29 commands) | `NAN_INDEX`, done order, barrier registers and every stored byte as the reference model gives, every start at the position the walk rule gives, every word of a dropped command old or new. In the streams every start as the walk rule picks among the commands held, every dependent command started after the one it waits for is done, 171 passes and 22 passed-over commands seen as the oldest of eight held (147 and 21 built in), and every stream within the eight-command rule's figure applied to each eight commands (the closest 1,907 cycles against 2,480.0 for 31 commands) | pass; streams within twice that figure | `make test-top_vector_walk_nan`, `_shapes`, `_depend`, `_abort`, `_barrier`, `test-top_pnr_vector_walk_narrow`, `test-top_vector_stream_walk`, `_depend`, `_nan`, `test-top_pnr_vector_stream_narrow` |
| Counters of known command streams | MAC_BUSY equal to the compute steps in OS, WS and IS windows, CONFLICT 0 on held blocks, DMA_STALL 0 with operands resident, CYCLES grows by exactly the cycles between two reads | exact | `make test-top_counters_exact` |
| Random soak: legal streams of contractions (OS, WS, IS, K-last and M-last A and B), strided and unaligned DMA, vector operations with quantization and optimizer steps, barriers, LOOP, PARAM and CONFIG, with dependencies through shared regions and the memory's latency, backpressure and reordering drawn from the seed, and in `soak_vector` runs of `ADAMW`, `QUANT` and short `VECTOR` commands that the vector unit holds several at a time | On this tree before the vector unit's `a_finish_walked` assertion was added (no logic change), all passed: 38 seeds of `soak` (106 to 143), 896,557 cycles in all (`make soak SOAK_FIRST=106 SOAK_SEEDS=38 SOAK_JOBS=2`), 40 seeds of `soak_vector` (200 to 239), 1,091,978 cycles in all (`make soak SOAK_CASE=soak_vector SOAK_SEEDS=20 SOAK_JOBS=2` with `SOAK_FIRST=200` and `SOAK_FIRST=220`), and seed 1 of each case: every stored DRAM byte as the reference model gives, BARRIER_INDEX, BARRIER_COUNT, ERR_CODE, RING_TAIL, PREC and MAC_BUSY after each batch and NAN_INDEX, IRQ_STATUS and STATUS at the end as the model gives, no hang | no data corruption or hang | `make test-top_soak`, `make test-top_soak_vector`, `make soak` |
| Proofs | every proof passes, see below | every proof decided | `make formal` |

The proofs, from the CI run of this tree, in which the proofs ran beside the
tests:

| Proof | Kind | Time |
|---|---|---|
| `fifo`, `rr_arb` | unbounded | 1 s and 1 s |
| `dma_read_ids` | unbounded, full size | 4 s |
| `dma_read_return` | unbounded, 4 IDs and 8 landing slots | 34 s |
| `dnet_route` | unbounded, 16 lanes, every pattern including band and grid | 127 s |
| `rnet_lanes` | bounded, 20 cycles, every legal group position and PAIR | 111 s |
| `acc_requests` | bounded, 19 cycles | 49 s |
| `umem_requests` | every port's wait bound unbounded: the banks' and the write ports' by property-directed search, each read port's by induction at full size, the fetch port's in four layered tasks (pointers, word places, queue order, the grant counters with the bound); the request accounting bounded at 23 cycles, two banks | 416 s |
| `vpu_port` | the read path (load side with the request register) and the request register's write wait bound unbounded, the two harnesses on one environment module; the whole unit bounded at 21 cycles, 8 lanes, with the walker's start order against its rule | 332 s |
| `vpu_load` | bounded, 11 cycles, 4 slots | 23 s |
| `vpu_walk` | the walker's start order against its rule, unbounded at 32 and 8 lanes, with reports and the load side's readiness free, assuming that only a walked command reports (bounded in `vpu_port`, asserted in every simulation), and a cover of a passed-over oldest command | 41 s |

## Known issues

Tests that fail for a known reason are listed with their cause in
`dv/known_failures.txt`, each with the figures that it may miss. They are:

- `top_perf_b2b_ws`, `top_perf_b2b_is`: back-to-back WS and IS preload and
  compute pairs leave 67 and 18 idle cycles for 512 compute steps, against
  none. Every preload runs beside the compute before it, and every idle
  cycle left is a compute step waiting for a writeback credit, because 64
  writeback entries do not cover a chain update's round trip of about 73
  cycles under a drain and an A fetch every step. Builds that are not in this
  tree gave 11 and 6 idle cycles with 128 entries, and 8 and 2 with a
  16-command fetch buffer beside them. The rest is command fetch at 250
  cycles of latency and, in WS, bank load. Every result is bit-exact.
- `top_perf_modes`: OS to WS to IS to OS back to back adds 57 idle cycles
  against 24 at the top level (38 and 20 against 12 with one stationary
  mode). In a trace of the issue stage the mode changes take their 24, 12
  and 12 cycles, as the unit test shows, compute steps wait 32, 25 and 9
  cycles for writeback credits, and one or two more for blocks, which the
  specification's figure assumes ready.
- `top_perf_stride_plan`: the densest planned shape (4 x 256 x 16 plain and
  4 x 256 x 8 transposed, blocks of 16 rows of one word from both operands)
  misses 3% at plain strides 7, 31, 32, 33 and 64 (3.2% to 19.8%) and
  transposed strides 1, 33 and 64 (3.3% to 5.2%). Each K half of A has its
  own hold entry, so every A block is fetched once, as the plan counts it,
  and a copy stalls for about the bank lag of its block walk (the most words
  one bank still owes when a step issues). At stride 32 the A and B blocks
  of a step fall on the same 8 banks, because columns 0 to 3 of the bank
  matrix span only bank bits 0 to 2. Transposed stride 1 reads a word named
  twice in a block twice. Two changes to the memory, a bank matrix climbed
  on the planned walks and a 64-command fetch buffer, each make other cases
  miss (document "Unified-memory bank map", sections "Planned contractions"
  and "Walks of planned contractions", and the architecture document,
  "Where planned contractions wait"). The
  reference-layer step with the highest fetch rate stays under 0.8% at
  every stride.
- `top_perf_transpose_contract`: in the planned 64 x 128 x 128 contraction
  the K-last run takes 1 to 11 more cycles from decode to retirement at
  strides 7, 16, 31, 32 and 64 (worst 2,153 against 2,142 at 32), and 1 to
  10 more over its compute steps at strides 16, 17, 31, 32 and 64. The
  unplanned 64 x 128 x 128 of `top_perf_transpose` takes 2,123 against 2,124.
  At stride 32 every K-last wait is for a transposed A block with 2 words in
  a bank. A block is requested only when its step passes the operand stage,
  and the expander makes steps no faster than they issue, so the fetch runs
  only 10 to 23 steps ahead; deeper queues do not change that, and block
  requests that run ahead of the step expansion were not built.
- `top_perf_transpose`: over a whole window, command fetch included, a
  transposed fetch costs one cycle more (2,401 against 2,400). Its plan has
  one more `LOOP` ahead of the `CONTRACT`, whose two beats delay the
  `CONTRACT` by two cycles. From the `CONTRACT`'s arrival the transposed run
  is one cycle faster.
- `top_perf_stride`, `umem_offset_sim`: in the stress case where both fetch
  ports take a new block every step, bank-conflict stalls exceed 3% at plain
  strides 31 and 33 and transposed strides 2, 17, 31 and 33.
  `umem_offset_sim` offers both fetch ports a block every cycle with B 3
  words past a 32-word boundary, which host plans do not produce. Every data
  check passes.
- `top_perf_vector_mix`: three batches of one family that a search found at
  the top level go over the eight-command bound by 2.0 to 4.0 cycles in the
  counter window, for example `ADAMW` 4 x 9, `MIN` 1 x 5, `QUANT` 1 x 357,
  `COPY` 1 x 13, `MAX` 4 x 24, `SQRT` 4 x 92, `QUANT` 6 x 204 and `ADAMW`
  1 x 25 (199 accesses) in 413 cycles against 409.0. The window also holds
  the first command's decode and the barrier, and from the first command
  taken at the vector unit's command port to the last done the three take
  408, 421 and 406 cycles, within their bounds by 1.0, 2.6 and 3.0 cycles
  before the retirement that follows the last done. The family's cost is the
  last `ADAMW`: the top level hands the unit one command every 3 cycles, so
  the unit starts the early commands as they arrive, and the last `ADAMW`
  reports 96 cycles after the command before it, its program draining
  alone. Handed over back to back in the vector unit alone, the same eight
  commands take 323 cycles. Every stored byte matches the model.

Other open points:

- This tree is not release 1.0. Its layout and gate-level tests pass and CI
  passes, but the sequencer's and the vector unit's equivalence checks gave
  no answer on this layout (below), the
  timing of the full-size `make synth` and of the unified memory alone misses
  the clock (below), and the known issues above remain.
- Equivalence: the jobs of `make eqcheck` ran on this tree's layout while
  other jobs used the machine. Eight are equivalent from any power-up state.
  The sequencer's and the vector unit's jobs are proved from a reset only,
  through their synthesized modules (`tools/README.rst`), and neither gave
  an answer here. The sequencer's job had none within 7,200 s, and an
  earlier run on a netlist with the same cell count and margins had none
  within 3,600 s. Its RTL is unchanged since a layout where the same job was
  equivalent in 1,040 s, but synthesis drew its netlist anew then. The
  vector unit's job ran out of its 10 GB memory budget after 5,748 s beside
  CI, and a run with 13 GB was stopped after 4,740 s so that this tree could
  be handed in. On the previous `make pnr` of the same RTL logic, with the
  same cell counts and margins in every part, it was equivalent in 3,078 s.
  Both misses are listed after these runs.
- Timing: the full-size `make synth`, run on the tree before the
  vector-lane, error-record and reset-check mends, misses the clock by
  36.6 ps on the path report, only in the unified memory, and by up to
  28.9 ps on 21 paths of the layout estimate, each from a unit register to a
  unit port or between two units' ports across the top. Synthesized alone
  against its own port budgets (`make synth SYNTH_TOPS=fnp_umem`, which now
  sets them), the unified memory misses by 294.8 ps on the path report, from
  the writeback buffer's read slot into the vector read port's arrival
  flags, and by 191 ps on the layout estimate, into the fetch-block output,
  and the accumulation memory by 8 ps on the estimate, from the abort input
  to the writeback credit; earlier runs against the top's budgets had
  shown -29.4 ps and +7 ps. The miss was listed after two attempts on the
  unified memory's paths: the first kept the write buffers' request fields
  apart from their data and picked a bank's first open word by a prefix OR
  (full-size -72.9 ps); the second took the fetch stage's reuse distance off
  its ripple adder, formed the read ports' head ages and queue heads for
  both values of the late release and pop, and ran the vector port's row
  check on each buffer slot from its own registers (full-size -36.6 ps).
  Loading the vector read port's allocation pointer from a precomputed
  increment and taking the late accept off the assembly's row enables were
  not tried. The four-engine synthesis misses before layout in the vector
  unit's 32-column maximum tree, which reads a whole beat in every pass at 8
  lanes (results table), and the layout meets the clock there. Synthesis
  results move by up to several hundred picoseconds between runs of the same
  target, so margins are single samples.
- The unified memory is 663,158 cells when synthesized alone, above the aim
  of well under 500,000. About a third are the multiplexers that bring a
  bank's word to an assembly lane, and the changes that would cut them each
  cost fetch throughput in the cycle model. The reworked vector row check
  added about 27,000 cells, a second copy of the address compare for the
  other buffer slot.
- Layout: every part of the four-engine build meets setup and hold at WC and
  BC with the committed SDC and layout configuration, in one `make pnr` on
  this tree. Synthesis draws the cells of every unit anew when any part of
  the RTL changes, so a unit's netlist and its margins move between trees
  even where its own RTL is the same. The margins above are single samples.
  The sequencer is the most exposed: its path from the abort input to the
  fetch-valid outputs, two gates behind a buffer chain that the repair
  builds for the abort's fan-out, met by 9.3 ps here, but `make pnr` on a
  tree between this one and the last layout gave a sequencer netlist of the
  same RTL that missed it by 46.0 ps at WC. The matched minimum port delays cost the register block setup,
  because hold buffers pad its APB-to-abort path, which runs from a top port
  (minimum 0) to a unit output that must hold for 0.01 of the period. The
  wires between units and the skew between unit clock trees are budgeted in
  the SDC, not laid out. The abort chain crosses four units in one cycle,
  and registering the abort in the sequencer would free those budgets.
- Abort: abort done waits a fixed 161 cycles for the engines and the
  reduction network, which have no abort input (architecture document,
  "Errors and abort"). The wait is a bound built from the issue stage's
  step timers and the network's latency, not a count of what is in flight;
  a top-level assertion checks in every top-level test that no reduced
  update is valid while abort done is set, and no proof covers it. A NaN in
  an update that the accumulation memory computes under abort has no
  directed test.
- Coverage covers the unit builds and the four-engine top. The full-size top
  does not compile in Verilator within the time limit.
- Proofs: `dma_read_return` is proved on a build with 4 IDs and 8 landing
  slots, and the full size is checked only by the simulation assertions.
  `umem_requests` proves every port's wait bound without a bound: the banks'
  and the write ports' by property-directed search, and each read port's
  (the oldest request released within 6 x WORDS + 8 cycles of becoming the
  oldest) by induction with strengthening invariants, each read port alone
  against banks that grant a waiting head within the bank bound that the
  `bank` task proves. Every read port is proved at its full size. The fetch
  port's proof, which did not close in one task at its queue depth of 16,
  is split into four layers (pointers, word places, queue order, and the
  grant counters with the bound), each proving its own invariants and
  assuming only the layers below it, which have their own tasks. The wait
  before a request takes a tag (the DMA's skid register, the fetch
  generator, a vector read behind a vector write) is covered by the request
  accounting, which is bounded at 23 cycles from reset, and by the
  simulation assertions. `vpu_port` proves the read path (the load side at
  full size with the request register, at most 14 cycles, and the bound is
  exact) and the request register's write wait bound without a bound; the
  whole unit is bounded at 21 cycles, and the write bound relies on the
  store side holding its head record, which only that bounded task and the
  simulation check (notes "Unified-memory proofs" and
  "Vector-unit proofs").
- Mutants: of the four survivors, M027 is proved equivalent by eqy and
  M045, M036 and M053 are waived. M053 forces the valid flag of the vector
  unit's last walked operation. It fails the 8-lane task of the `vpu_walk`
  proof, which cuts the load side's readiness free. In the unit the load
  side is idle after reset or abort, so the first command taken is walked
  in the next cycle, before a second one can wait beside it, and the pick
  that the mutant changes never has two commands to choose from. Its test
  and `vpu_l8_stream_sim`, whose streams hand commands over back to back,
  both leave it alive. M036 was proved by a sequential proof before the
  vector unit took eight command contexts. That proof no longer closes by
  induction, and the property-directed search reached a store action in the
  first cycle after reset, which the store's environment never gives.
- CI: `.ci/run` ran to the end in a fresh clone of this tree before its
  last README changes, with an empty HOME, and passed in 2,242 s: lint and
  `make elab` clean, 294 tests passed with 9 known failures, 42 of the 46
  mutants killed (M027 proved equivalent, M036, M045 and M053 waived), all
  11 proofs passed, and coverage of 98.6% of lines (4,662 of 4,729), 98.7%
  of branches (3,706 of 3,756) and 101 of 101 cover points. The vector
  unit's equivalence job ran beside it once its lint had finished. A run
  beside that job from the start lost its full-size Verilator lint to the machine's memory
  limit.
- The simulator slows down on a heavily loaded machine: it reported
  internal faults and started runs anew, and some top-level cases then ran
  past their wall-clock limit (`top_vector_abort_pair`, `top_tiling_os_grid`,
  `top_perf_dense`, a seed of `make soak`); run again, each passed. The
  cycle watchdogs of the testbench did not fire in any of them.
- The counters are checked exactly where the specification fixes them
  (`top_counters_exact`). CYCLES of a whole command stream, CONFLICT beside
  drains, DMA or vector traffic, and DMA_STALL while a contraction waits on a
  DMA command are not fixed by the specification and are only bounded. The
  preload term of CONFLICT has no directed test.
- Known weaknesses: 512-byte rows that do not follow each other in DRAM keep
  one burst a row (16.2 B a cycle of stores at a 1 KiB pitch), and loads of
  contiguous rows under 256 bytes are held by the 32-row load queue to about
  an eighth of the row length a cycle (3.5 B a cycle at 32-byte rows).
  Scoreboard entries are freed in order. A vector command whose program
  keeps the FMA busy every cycle (`ADAMW`, `QUANT`) enters the lanes only
  when the tail of the one before has left the FMA. The unit gathers such
  commands only when they are in the unit at once, so commands handed over
  more slowly than the unit walks them keep their changes of operation
  (`make test-vpu_alt_sim`). A command alone still pays 50 to 127 cycles of
  fill and drain (`make test-vpu_sim`). To keep such commands together the
  walker passes over older commands, the oldest in the unit included, and a
  passed-over command holds its own report and every newer one until it has
  run, at most behind the commands of the seven other contexts. A command
  that depends on it waits that long at the scoreboard: a `SQRT` 1 x 32
  passed over for five `ADAMW` 4 x 256 reports after 1,188 cycles, 896 later
  than with the oldest command first (`make test-vpu_mix_sim`, batch
  `batch_mix_held`). In a longer stream the contexts fill behind such a
  command, and the unit takes no new command until it reports. No rule of the
  specification covers more than eight commands, so the stream tests judge
  data, report order and progress, not cycles. In the vector unit alone, a
  stream of 64 commands with that batch at its head takes no command between
  cycles 133 and 1,188 and ends after 2,232 cycles for a bound count of
  1,833, and a stream of 64 commands drawn like the mixed batches takes 1,582
  cycles for 1,137, with no port request in 400 and 446 cycles (`make
  test-vpu_stream_sim`, streams `stream_held` and `stream_0`). Both exceed
  1.05 times their whole count plus 200 (2,124 and 1,393) and stay within
  the eight-command figure taken for each eight commands (3,524.7 and
  2,793.9). At the top level, streams of 24 to 40 commands in which
  passed-over commands hold all eight contexts, with dependent commands and
  DMA behind them, end within that per-eight figure, the closest 1,907
  cycles against 2,480.0 (`make test-top_vector_stream_walk`, `_depend`,
  `_nan`, `test-top_pnr_vector_stream_narrow`); they fail only past twice
  that figure and do not measure the wait of a single dependent command.
  Batches of one shape, several short commands, a short `QUANT`,
  a large one, a short one and an `ADAMW` last, take up to 11 cycles longer
  than with the oldest command first (401 against 390 cycles for `SCALE`
  2 x 19, `ADD` 4 x 7, `QUANT` 1 x 26, `MAX` 3 x 12, `SUB` 1 x 31, `QUANT`
  6 x 512, `QUANT` 4 x 2 and `ADAMW` 1 x 27, bound 479; `make
  test-vpu_mix_sim`, batch `batch_mix_found_20`), each within its bound by
  63 cycles or more in a search of 393 such batches.
  The `soak` streams seldom hold several `VECTOR` commands in the vector
  unit at once. Over seeds 106 to 143, 254 of the 743 commands the unit took
  (34%) joined another one held, 33 (4%) joined three or more, the unit held
  two or more in 31% of the cycles in which it held any, and none of 610
  watched commands started out of queue order. The `soak_vector` streams add
  runs of `ADAMW` and `QUANT` with short commands among them. Over seeds 200
  to 239, 1,712 of 2,453 commands (70%) joined another one held, 813 (33%)
  joined three or more and 61 joined seven, the unit held two or more in 70%
  of its busy cycles, and 119 of 1,868 watched commands (6%) started ahead of
  an older one (counts of `dv/top/soak_held.py`, see the top-level testbench
  document, section "Random soak"). The soak checks the data and registers
  of these streams but not the start order, which only the directed
  `vector_walk_` and `vector_stream_` cases and the unit tests compare with
  the walk rule.
  Fetch-block reuse in the unified memory stops after any write. Operand
  extents decide `VECTOR` overlap, so interleaved disjoint operands are
  refused. A vector read that is not the port's oldest can be passed by as
  many writes as the port's eight tags allow.
