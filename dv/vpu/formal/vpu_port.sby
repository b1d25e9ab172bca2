# Port, command and request-register properties of the vector unit with
# eight lanes, a bounded proof of 25 cycles from reset. The lanes, the
# maximum finder and the input buffer carry only data that no property reads,
# so they are black boxes with free outputs. The load side's read returns are
# proved in vpu_load, so its checker is left out here.
[options]
mode bmc
depth 25

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --unroll-limit=100000 --blackboxed-module fnp_vpu_lane --blackboxed-module fnp_vpu_amax --blackboxed-module fnp_vpu_inbuf --top fnp_vpu_formal -F common/common.f -F vpu/vpu.f fnp_vpu_check.sv fnp_vpu_load_check.sv fnp_vpu_store_check.sv fnp_vpu_bind.sv fnp_vpu_formal.sv
prep -top fnp_vpu_formal
chformal -assert -remove a:src=fnp_vpu_load_check.sv*
cutpoint -blackbox
flatten
memory_map
opt -fast
opt_clean -purge

[files]
../../../rtl/common
../../../rtl/vpu
fnp_vpu_check.sv
fnp_vpu_load_check.sv
fnp_vpu_store_check.sv
fnp_vpu_bind.sv
fnp_vpu_formal.sv
