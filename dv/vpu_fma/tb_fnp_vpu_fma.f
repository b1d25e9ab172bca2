../../rtl/common/fnp_pkg.sv
../../rtl/vpu/fnp_vpu_fma_mul.sv
../../rtl/vpu/fnp_vpu_fma.sv
../vpu/fnp_tb_lane_cases_pkg.sv
tb_fnp_vpu_fma.sv
