fnp_top.sv
