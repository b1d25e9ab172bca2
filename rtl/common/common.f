fnp_pkg.sv
fnp_cycles_since_reset.sv
fnp_fifo.sv
fnp_skid.sv
fnp_rr_arb.sv
fnp_ram_sp.sv
fnp_ram_1r1w.sv
