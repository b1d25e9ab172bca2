-F ../../rtl/common/common.f
-F ../../rtl/vpu/vpu.f
tb_fnp_vpu.sv
