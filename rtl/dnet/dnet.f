fnp_dnet_route.sv
fnp_dnet.sv
