# Reduction lanes at 16 lanes for every legal (p, g) and PAIR, bounded at 20
# cycles. A reduction taken in cycle 1, the first out of reset, comes out in
# cycle 17. A pair whose first half is taken in cycle 1, with an unpaired
# update or an abort in cycle 2 and the second half in cycle 3, comes out in
# cycle 19, the last of the bound. The argument for later and longer
# sequences is under "Depth" in "Reduction-network proof". The proof runs on
# the bit-level model, where bmc3 decides it several times faster than
# smtbmc with bitwuzla.
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top rnet_lanes fnp_pkg.sv fnp_fp32_add.sv fnp_rnet_delay.sv fnp_rnet_stage.sv fnp_rnet_pair.sv fnp_rnet.sv rnet_lanes.sv
prep -top rnet_lanes

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/rnet/fnp_fp32_add.sv
../../../rtl/rnet/fnp_rnet_delay.sv
../../../rtl/rnet/fnp_rnet_stage.sv
../../../rtl/rnet/fnp_rnet_pair.sv
../../../rtl/rnet/fnp_rnet.sv
rnet_lanes.sv
