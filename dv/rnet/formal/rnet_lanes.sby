# Reduction lanes at 16 lanes, bounded at 18 cycles. The network is a
# feed-forward pipeline of rnet_latency(16) = 16 cycles whose data registers
# are all reloaded on the way to an output. A reduction taken in cycle 1, the
# first out of reset, comes out in cycle 17, the last of the bound, and every
# later output is a case of it.
[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top rnet_lanes fnp_pkg.sv fnp_fp32_add.sv fnp_rnet_stage.sv fnp_rnet.sv rnet_lanes.sv
prep -top rnet_lanes

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/rnet/fnp_fp32_add.sv
../../../rtl/rnet/fnp_rnet_stage.sv
../../../rtl/rnet/fnp_rnet.sv
rnet_lanes.sv
