fnp_vpu_divsqrt_pkg.sv
fnp_vpu_divsqrt.sv
fnp_vpu_fma_mul.sv
fnp_vpu_fma.sv
fnp_vpu_program_pkg.sv
fnp_vpu_decode.sv
fnp_vpu_sched.sv
fnp_vpu_load.sv
fnp_vpu_inbuf.sv
fnp_vpu_lane.sv
fnp_vpu_amax.sv
fnp_vpu_store_walk.sv
fnp_vpu_store.sv
fnp_vpu_port.sv
fnp_vpu.sv
