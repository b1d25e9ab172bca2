# fnp_fp32_add: SoftFloat cases in the simulator and in Verilator

FADD_BUILD := $(BUILD)/fadd
FADD_CASES := $(FADD_BUILD)/fadd_cases.txt
FADD_SEED  := 1
FADD_COUNT := 200000

TESTS += fadd_sim fadd_vlt

.PHONY: fadd-cases test-fadd_sim test-fadd_vlt

fadd-cases:
	@mkdir -p $(FADD_BUILD)
	$(PYTHON) dv/fadd/gen_fadd_cases.py --out $(FADD_CASES) --count $(FADD_COUNT) --seed $(FADD_SEED)

test-fadd_sim: fadd-cases
	$(call sim_test,fadd_sim,dv/fadd/tb_fnp_fp32_add.f,tb_fnp_fp32_add,$(FADD_SEED),+cases=$(FADD_CASES))

test-fadd_vlt: fadd-cases
	$(call vlt_test,fadd_vlt,dv/fadd/tb_fnp_fp32_add.f,tb_fnp_fp32_add,$(FADD_SEED),+cases=$(FADD_CASES))
