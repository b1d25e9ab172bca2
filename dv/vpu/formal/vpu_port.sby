# Port proofs of the vector unit, three tasks.
#
# unit: port, command and request-register properties of the whole unit with
# eight lanes, a bounded proof of 21 cycles from reset. The lanes, the maximum
# finder and the input buffer carry only data that no property reads, so they
# are black boxes with free outputs. The load side's read returns are proved
# in vpu_load, so its checker is left out here.
#
# arbiter: the request register alone against a free store head, a free load
# walker and a port that takes a request within two cycles, unbounded by
# PDR: the write and read wait bounds and the request handshake.
#
# read: the load side and the request register together, unbounded by
# induction: a read of the walker holds until taken and waits within its
# bound, against a free store head and the same port.
[tasks]
unit
arbiter
read

[options]
unit: mode bmc
unit: depth 21
arbiter: mode prove
read: mode prove
read: depth 2

[engines]
unit: smtbmc yices
arbiter: abc pdr
read: smtbmc bitwuzla

[script]
unit: read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --unroll-limit=100000 --blackboxed-module fnp_vpu_lane --blackboxed-module fnp_vpu_amax --blackboxed-module fnp_vpu_inbuf --top fnp_vpu_formal -F common/common.f -F vpu/vpu.f fnp_vpu_check.sv fnp_vpu_load_check.sv fnp_vpu_store_check.sv fnp_vpu_bind.sv fnp_vpu_formal.sv
unit: prep -top fnp_vpu_formal
unit: chformal -assert -remove a:src=fnp_vpu_load_check.sv*
unit: cutpoint -blackbox
arbiter: read_slang -D SYNTHESIS --top fnp_vpu_port_formal -F common/common.f vpu/fnp_vpu_port.sv fnp_vpu_port_env.sv fnp_vpu_port_formal.sv
arbiter: prep -top fnp_vpu_port_formal
read: read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --top fnp_vpu_read_formal -F common/common.f vpu/fnp_vpu_load.sv vpu/fnp_vpu_port.sv fnp_vpu_port_env.sv fnp_vpu_read_formal.sv
read: prep -top fnp_vpu_read_formal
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
fnp_vpu_port_env.sv
fnp_vpu_port_formal.sv
fnp_vpu_read_formal.sv
