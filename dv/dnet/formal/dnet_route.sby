# Routing pipeline at 16 lanes, a full proof by k-induction (depth 6)
[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
prove: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top fnp_dnet_route_formal fnp_pkg.sv fnp_dnet_route.sv fnp_dnet_route_check.sv fnp_dnet_route_formal.sv
prep -top fnp_dnet_route_formal

[files]
../../../rtl/common/fnp_pkg.sv
../../../rtl/dnet/fnp_dnet_route.sv
fnp_dnet_route_check.sv
fnp_dnet_route_formal.sv
