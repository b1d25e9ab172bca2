fnp_mac.sv
fnp_ce_pe.sv
fnp_ce.sv
