# Register block tests, in the simulator and in Verilator

# The atomic-read test forces a counter just below a carry into its upper
# half, so Verilator sees the testbench's force as a second driver.
CSR_VLT_WAIVERS := -Wno-MULTIDRIVEN

TESTS += csr_sim csr_vlt
.PHONY: test-csr_sim test-csr_vlt
test-csr_sim:
	$(call sim_test,csr_sim,dv/csr/tb.f,tb_fnp_csr,1,)
test-csr_vlt:
	$(call vlt_test,csr_vlt,dv/csr/tb.f,tb_fnp_csr,1,$(CSR_VLT_WAIVERS))
