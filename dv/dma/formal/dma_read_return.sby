# Read return of the read side: every accepted AR delivered once, whole and
# in AR order to its requester, unbounded by 1-induction (depth 2 is the base
# step and one induction step). The structure task proves the strengthening
# invariants of the ID table, the slot ring and the beat stream. The return
# task takes them as assumptions and proves the watched beat and the beat
# stream properties. The landing buffer is built one bit wide by the harness
# and every memory is mapped to flops.
#
# The proof runs a reduced build with 4 read IDs and 8 landing slots, half as
# many IDs as slots as in the full build, so that both can run out. The
# copies of the two packages are edited before they are read, and the
# script stops if either value is not found.
[tasks]
structure
return

[options]
mode prove
depth 2

[engines]
structure: smtbmc bitwuzla
return: smtbmc yices

[script]
exec -expect-return 0 -- sed -i -e 's/AXI_MAX_READS = 16;/AXI_MAX_READS = 4;/' fnp_pkg.sv
exec -expect-return 0 -- grep -q 'AXI_MAX_READS = 4;' fnp_pkg.sv
exec -expect-return 0 -- sed -i -e 's/LANDING_SLOTS = 32;/LANDING_SLOTS = 8;/' fnp_dma_pkg.sv
exec -expect-return 0 -- grep -q 'LANDING_SLOTS = 8;' fnp_dma_pkg.sv
structure: read_slang -D SYNTHESIS -D FNP_RAM_GENERIC -G STRUCTURE=1 --top fnp_dma_read_formal fnp_pkg.sv fnp_dma_pkg.sv fnp_rr_arb.sv fnp_fifo.sv fnp_ram_1r1w.sv fnp_dma_read.sv fnp_dma_read_formal.sv
return: read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --top fnp_dma_read_formal fnp_pkg.sv fnp_dma_pkg.sv fnp_rr_arb.sv fnp_fifo.sv fnp_ram_1r1w.sv fnp_dma_read.sv fnp_dma_read_formal.sv
prep -top fnp_dma_read_formal
flatten
memory_map
opt -fast
opt_clean -purge

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/common/fnp_rr_arb.sv
../../../rtl/common/fnp_fifo.sv
../../../rtl/common/fnp_ram_1r1w.sv
../../../rtl/dma/fnp_dma_pkg.sv
../../../rtl/dma/fnp_dma_read.sv
fnp_dma_read_formal.sv
