# Request accounting of the whole unit with two banks, bounded at 23 cycles,
# and the wait bounds of its parts without a bound. The README beside this
# file gives the depth's reasons and how the parts' bounds combine. The
# accounting design is cut to the cone of the assertions and assumptions bit
# by bit before the solver starts, which about halves its time. The read
# tasks prove each read port's oldest-request bound by 1-induction, with the
# strengthening invariants in the harness. The fetch port's invariants are
# proved in four layers, each assuming the ones below it, because at its
# full queue depth the induction step of all of them at once is not decided
# in reasonable time.
[tasks]
accounting
bank
write_2
write_8
read_fetch_pointers read
read_fetch_places read
read_fetch_order read
read_fetch read
read_dma read
read_vector read

[options]
accounting: mode bmc
accounting: depth 23
bank: mode prove
write_2: mode prove
write_8: mode prove
read: mode prove
read: depth 1

[engines]
accounting: abc bmc3
bank: abc pdr
write_2: abc pdr
write_8: abc pdr
read: smtbmc bitwuzla

[script]
accounting: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w --top fnp_umem_formal fnp_pkg.sv fnp_rr_arb.sv fnp_ram_sp.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_bank.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_write_buffer.sv fnp_umem_write_port.sv fnp_umem_fetch_gen.sv fnp_umem.sv fnp_umem_check.sv fnp_umem_formal.sv
accounting: prep -top fnp_umem_formal
accounting: flatten
accounting: memory_map
accounting: opt -fast
accounting: splitcells
accounting: splitnets
accounting: select -set cone t:$check %ci*
accounting: delete t:* @cone %d
accounting: opt -fast
accounting: opt_clean -purge
bank: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --top fnp_umem_bank_formal fnp_rr_arb.sv fnp_ram_sp.sv fnp_umem_bank.sv fnp_umem_bank_formal.sv
bank: prep -top fnp_umem_bank_formal
write_2: read_slang -DSYNTHESIS -G WORDS=2 --top fnp_umem_write_formal fnp_pkg.sv fnp_umem_pkg.sv fnp_umem_write_port.sv fnp_umem_write_formal.sv
write_8: read_slang -DSYNTHESIS -G WORDS=8 --top fnp_umem_write_formal fnp_pkg.sv fnp_umem_pkg.sv fnp_umem_write_port.sv fnp_umem_write_formal.sv
write_2: prep -top fnp_umem_write_formal
write_8: prep -top fnp_umem_write_formal
read_fetch_pointers: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w -G WORDS=1 -G TAGS=32 -G QUEUE_DEPTH=16 -G WAYS=4 -G LANES=2 -G HAS_REUSE=1 -G LAYER=1 --top fnp_umem_read_formal fnp_pkg.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_read_formal.sv
read_fetch_places: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w -G WORDS=1 -G TAGS=32 -G QUEUE_DEPTH=16 -G WAYS=4 -G LANES=2 -G HAS_REUSE=1 -G LAYER=2 --top fnp_umem_read_formal fnp_pkg.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_read_formal.sv
read_fetch_order: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w -G WORDS=1 -G TAGS=32 -G QUEUE_DEPTH=16 -G WAYS=4 -G LANES=2 -G HAS_REUSE=1 -G LAYER=3 --top fnp_umem_read_formal fnp_pkg.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_read_formal.sv
read_fetch: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w -G WORDS=1 -G TAGS=32 -G QUEUE_DEPTH=16 -G WAYS=4 -G LANES=2 -G HAS_REUSE=1 -G LAYER=4 --top fnp_umem_read_formal fnp_pkg.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_read_formal.sv
read_dma: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w -G WORDS=2 -G TAGS=8 -G QUEUE_DEPTH=4 -G WAYS=2 -G LANES=1 -G INPUT_SKID=1 --top fnp_umem_read_formal fnp_pkg.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_read_formal.sv
read_vector: read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w -G WORDS=8 -G TAGS=8 -G QUEUE_DEPTH=4 -G WAYS=2 -G LANES=1 -G HAS_WRITE=1 --top fnp_umem_read_formal fnp_pkg.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_read_formal.sv
read: prep -top fnp_umem_read_formal
read: flatten
read: memory_map
read: opt -fast
read: opt_clean -purge

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/common/fnp_rr_arb.sv
../../../rtl/common/fnp_ram_sp.sv
../../../rtl/common/fnp_ram_1r1w.sv
../../../rtl/umem/fnp_umem_pkg.sv
../../../rtl/umem/fnp_umem_queue.sv
../../../rtl/umem/fnp_umem_bank.sv
../../../rtl/umem/fnp_umem_assembly.sv
../../../rtl/umem/fnp_umem_read_port.sv
../../../rtl/umem/fnp_umem_write_buffer.sv
../../../rtl/umem/fnp_umem_write_port.sv
../../../rtl/umem/fnp_umem_fetch_gen.sv
../../../rtl/umem/fnp_umem.sv
fnp_umem_check.sv
fnp_umem_formal.sv
fnp_umem_bank_formal.sv
fnp_umem_write_formal.sv
fnp_umem_read_formal.sv
