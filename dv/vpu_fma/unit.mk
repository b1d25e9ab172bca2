# fnp_vpu_fma: SoftFloat cases in the simulator and in Verilator

VPU_FMA_BUILD := $(BUILD)/vpu_fma
VPU_FMA_CASES := $(VPU_FMA_BUILD)/vpu_fma_cases.txt
VPU_FMA_SEED  := 1
VPU_FMA_COUNT := 300000

TESTS += vpu_fma_sim vpu_fma_vlt

.PHONY: vpu_fma-cases test-vpu_fma_sim test-vpu_fma_vlt

# Expected results come from SoftFloat, written afresh on every run
vpu_fma-cases:
	@mkdir -p $(VPU_FMA_BUILD)
	$(PYTHON) dv/vpu_fma/gen_vpu_fma_cases.py --out $(VPU_FMA_CASES) --count $(VPU_FMA_COUNT) \
	  --seed $(VPU_FMA_SEED)

# The datapath registers start from random values, as in Verilator
test-vpu_fma_sim: vpu_fma-cases
	$(call sim_test,vpu_fma_sim,dv/vpu_fma/tb_fnp_vpu_fma.f,tb_fnp_vpu_fma,$(VPU_FMA_SEED),+cases=$(VPU_FMA_CASES) \
	  $(call sim_random_state,$(VPU_FMA_SEED),fnp_vpu_fma))

test-vpu_fma_vlt: vpu_fma-cases
	$(call vlt_test,vpu_fma_vlt,dv/vpu_fma/tb_fnp_vpu_fma.f,tb_fnp_vpu_fma,$(VPU_FMA_SEED),+cases=$(VPU_FMA_CASES))
