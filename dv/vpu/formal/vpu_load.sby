# Read returns of the vector unit's load side with 4 input slots and 4 reads
# in flight: every read returns once to its own beat's slot, a beat enters
# only whole, and abort leaves no stray write. A bounded proof of 11 cycles
# from reset.
[options]
mode bmc
depth 11

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --top fnp_vpu_load_formal -F common/common.f vpu/fnp_vpu_load.sv fnp_vpu_load_check.sv fnp_vpu_load_formal.sv
prep -top fnp_vpu_load_formal
flatten
memory_map
opt -fast
opt_clean -purge

[files]
../../../rtl/common
../../../rtl/vpu
fnp_vpu_load_check.sv
fnp_vpu_load_formal.sv
