# Reduction lanes at 16 lanes, bounded at 20 cycles. The network is a
# feed-forward pipeline of rnet_latency(16) = 16 cycles whose data registers
# are all reloaded on the way to an output, so every output from the
# seventeenth cycle on is a case of this bound.
[options]
mode bmc
depth 20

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
