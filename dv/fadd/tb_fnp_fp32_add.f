-F ../../rtl/common/common.f
../../rtl/rnet/fnp_fp32_add.sv
tb_fnp_fp32_add.sv
