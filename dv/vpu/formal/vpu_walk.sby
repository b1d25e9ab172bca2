# Walk order of the vector unit with 32 lanes, where only ADAMW and QUANT
# keep a lane unit busy. Completion, the load side's readiness and the
# port's clear state are cut free, so a walked command may report in any
# cycle and the walker may start the next one in any cycle.
#
# prove: the walker starts the command its rule picks, unbounded by
# induction of depth 8, with the walk state invariants of the harness.
#
# narrow: the same with 8 lanes, where every operation keeps a lane unit
# busy, so the first pick after reset or abort must not follow the last
# operation's reset value.
#
# cover: the oldest command passed over, also in the cycle right after a
# report, when the pick was made a cycle ahead.
[tasks]
prove
narrow
cover

[options]
prove: mode prove
prove: depth 8
narrow: mode prove
narrow: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
~narrow: read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --unroll-limit=100000 -G LANES=32 --blackboxed-module fnp_vpu_lane --blackboxed-module fnp_vpu_amax --blackboxed-module fnp_vpu_inbuf --top fnp_vpu_formal -F common/common.f -F vpu/vpu.f fnp_vpu_check.sv fnp_vpu_load_check.sv fnp_vpu_store_check.sv fnp_vpu_bind.sv fnp_vpu_formal.sv
narrow: read_slang -D SYNTHESIS -D FNP_RAM_GENERIC --unroll-limit=100000 -G LANES=8 --blackboxed-module fnp_vpu_lane --blackboxed-module fnp_vpu_amax --blackboxed-module fnp_vpu_inbuf --top fnp_vpu_formal -F common/common.f -F vpu/vpu.f fnp_vpu_check.sv fnp_vpu_load_check.sv fnp_vpu_store_check.sv fnp_vpu_bind.sv fnp_vpu_formal.sv
prep -top fnp_vpu_formal
chformal -assert2assume c:finish_walked
chformal -assert -remove * c:walk_* %d
chformal -assume -remove c:port_*
chformal -assume -remove fnp_vpu_check fnp_vpu_load_check fnp_vpu_store_check
flatten
cutpoint w:u_vpu.finish w:u_vpu.load_ready w:u_vpu.port_clear
cutpoint -blackbox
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
