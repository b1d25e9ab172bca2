# Request accounting with two banks, a bounded proof of 23 cycles from reset.
# Every property holds in every cycle up to the depth, so within it no
# request is lost and none completes twice. A fetch request waits at most 16
# cycles (one word, six requesters, ten cycles of pipeline), so a longer wait
# of a request accepted in the first six cycles after reset shows up. The
# writeback and DMA bounds (22 cycles) and the vector bound (58 cycles) lie
# beyond the depth, and the unit testbench checks them with the same module.
# Each further cycle of depth takes about 1.6 times as long as the one before.
# The assembly RAMs hold only read data, which no property reads, so they are
# left as black boxes with free outputs.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 23

[engines]
bmc: abc bmc3

[script]
read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --blackboxed-module fnp_ram_1r1w --top fnp_umem_formal fnp_pkg.sv fnp_fifo.sv fnp_rr_arb.sv fnp_ram_sp.sv fnp_ram_1r1w.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_bank.sv fnp_umem_assembly.sv fnp_umem_read_port.sv fnp_umem_write_port.sv fnp_umem_fetch_gen.sv fnp_umem.sv fnp_umem_check.sv fnp_umem_formal.sv
prep -top fnp_umem_formal

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/common/fnp_fifo.sv
../../../rtl/common/fnp_rr_arb.sv
../../../rtl/common/fnp_ram_sp.sv
../../../rtl/common/fnp_ram_1r1w.sv
../../../rtl/umem/fnp_umem_pkg.sv
../../../rtl/umem/fnp_umem_queue.sv
../../../rtl/umem/fnp_umem_bank.sv
../../../rtl/umem/fnp_umem_assembly.sv
../../../rtl/umem/fnp_umem_read_port.sv
../../../rtl/umem/fnp_umem_write_port.sv
../../../rtl/umem/fnp_umem_fetch_gen.sv
../../../rtl/umem/fnp_umem.sv
fnp_umem_check.sv
fnp_umem_formal.sv
