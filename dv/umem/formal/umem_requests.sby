# Request accounting with two banks, a bounded proof of 28 cycles from reset
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 28

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFNP_RAM_GENERIC --top fnp_umem_formal fnp_pkg.sv fnp_fifo.sv fnp_rr_arb.sv fnp_ram_sp.sv fnp_umem_pkg.sv fnp_umem_queue.sv fnp_umem_bank.sv fnp_umem_port.sv fnp_umem_fetch_gen.sv fnp_umem.sv fnp_umem_check.sv fnp_umem_formal.sv
prep -top fnp_umem_formal

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/common/fnp_fifo.sv
../../../rtl/common/fnp_rr_arb.sv
../../../rtl/common/fnp_ram_sp.sv
../../../rtl/umem/fnp_umem_pkg.sv
../../../rtl/umem/fnp_umem_queue.sv
../../../rtl/umem/fnp_umem_bank.sv
../../../rtl/umem/fnp_umem_port.sv
../../../rtl/umem/fnp_umem_fetch_gen.sv
../../../rtl/umem/fnp_umem.sv
fnp_umem_check.sv
fnp_umem_formal.sv
