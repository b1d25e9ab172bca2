../../rtl/common/fnp_pkg.sv
../../rtl/vpu/fnp_vpu_divsqrt_pkg.sv
../../rtl/vpu/fnp_vpu_divsqrt.sv
../vpu/fnp_tb_lane_cases_pkg.sv
tb_fnp_vpu_divsqrt.sv
