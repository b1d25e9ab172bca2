-F ../../rtl/common/common.f
-F ../../rtl/umem/umem.f
formal/fnp_umem_check.sv
tb_fnp_umem.sv
