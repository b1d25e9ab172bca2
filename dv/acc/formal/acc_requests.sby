# Accumulation requests at 16 lanes and 4 rows, bounded at 19 cycles. A
# drain reaches the writeback port 10 cycles after its update and can land
# two cycles later, so the bound covers drains that wait in the buffer,
# retire and leave the unit quiet. The memories are mapped to flops and the
# design is cut to the cone of the assertions and assumptions bit by bit, so
# that the FP32 data path, which no property reads, is gone before the solver
# starts.
[options]
mode bmc
depth 19

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --top acc_requests fnp_pkg.sv fnp_fifo.sv fnp_ram_1r1w.sv fnp_fp32_add.sv fnp_acc_wb.sv fnp_acc_drain.sv fnp_acc.sv acc_requests.sv
prep -top acc_requests
flatten
memory_map
opt -fast
splitcells
splitnets
select -set cone t:$check %ci*
delete t:* @cone %d
opt -fast
opt_clean -purge

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/common/fnp_fifo.sv
../../../rtl/common/fnp_ram_1r1w.sv
../../../rtl/rnet/fnp_fp32_add.sv
../../../rtl/acc/fnp_acc_wb.sv
../../../rtl/acc/fnp_acc_drain.sv
../../../rtl/acc/fnp_acc.sv
acc_requests.sv
