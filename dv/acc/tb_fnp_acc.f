-F ../../rtl/common/common.f
../../rtl/rnet/fnp_fp32_add.sv
-F ../../rtl/acc/acc.f
tb_fnp_acc.sv
