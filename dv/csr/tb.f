-F ../../rtl/common/common.f
-F ../../rtl/csr/csr.f
tb_fnp_csr.sv
