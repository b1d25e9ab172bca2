-F ../../rtl/common/common.f
tb_fnp_fifo.sv
tb_fnp_skid.sv
tb_fnp_rr_arb.sv
tb_fnp_ram_sp.sv
tb_fnp_ram_1r1w.sv
