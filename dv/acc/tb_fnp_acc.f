-F ../../rtl/common/common.f
../../rtl/umem/fnp_umem_pkg.sv
../../rtl/rnet/fnp_fp32_add.sv
-F ../../rtl/acc/acc.f
tb_fnp_acc.sv
