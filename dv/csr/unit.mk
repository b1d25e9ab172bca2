# Register block tests, in the simulator and in Verilator

TESTS += csr_sim csr_vlt
.PHONY: test-csr_sim test-csr_vlt
test-csr_sim:
	$(call sim_test,csr_sim,dv/csr/tb.f,tb_fnp_csr,1,)
test-csr_vlt:
	$(call vlt_test,csr_vlt,dv/csr/tb.f,tb_fnp_csr,1,)
