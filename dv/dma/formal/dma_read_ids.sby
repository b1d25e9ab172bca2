# Read IDs, AR channel and RREADY of the read side, with free abort and
# reset. Unbounded by k-induction with the strengthening assertions of the
# harness.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FNP_RAM_GENERIC -G ABORTS=1 --top fnp_dma_read_formal fnp_pkg.sv fnp_dma_pkg.sv fnp_rr_arb.sv fnp_fifo.sv fnp_ram_1r1w.sv fnp_dma_read.sv fnp_dma_read_formal.sv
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
