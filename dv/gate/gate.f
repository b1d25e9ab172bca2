../top/fnp_tb_pkg.sv
../top/fnp_tb_axi_mem.sv
../top/fnp_tb_apb_driver.sv
../top/tb_fnp_top.sv
fnp_top_shell.sv
tb_fnp_gate_reset.sv
