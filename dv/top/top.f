-F ../../rtl/fnp_top.f
fnp_tb_pkg.sv
fnp_tb_axi_mem.sv
fnp_tb_apb_driver.sv
tb_fnp_top.sv
