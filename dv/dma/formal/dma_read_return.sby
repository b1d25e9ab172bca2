# Read return of the read side: every accepted AR delivered once, whole and
# in AR order to its requester. Unbounded by k-induction with the
# strengthening assertions of the harness, which read the landing buffer as
# a memory, so it is not mapped to flops here.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --top fnp_dma_read_formal fnp_pkg.sv fnp_dma_pkg.sv fnp_rr_arb.sv fnp_fifo.sv fnp_ram_1r1w.sv fnp_dma_read.sv fnp_dma_read_formal.sv
prep -top fnp_dma_read_formal
flatten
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
