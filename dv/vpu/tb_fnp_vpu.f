-F ../../rtl/common/common.f
-F ../../rtl/vpu/vpu.f
tb_fnp_vpu.sv
formal/fnp_vpu_check.sv
formal/fnp_vpu_load_check.sv
formal/fnp_vpu_store_check.sv
formal/fnp_vpu_bind.sv
