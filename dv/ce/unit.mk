# fnp_ce: OS, WS and IS traffic against the Python engine model

CE_BUILD    := $(BUILD)/ce
CE_STIMULUS := $(CE_BUILD)/ce_stimulus.txt
CE_EXPECTED := $(CE_BUILD)/ce_expected.txt
CE_SEED     := 1

TESTS += ce_sim ce_vlt

.PHONY: ce-cases test-ce_sim test-ce_vlt

ce-cases:
	@mkdir -p $(CE_BUILD)
	$(PYTHON) dv/ce/gen_ce_cases.py --stimulus $(CE_STIMULUS) --expected $(CE_EXPECTED) --seed $(CE_SEED)

test-ce_sim: ce-cases
	$(call sim_test,ce_sim,dv/ce/tb_fnp_ce.f,tb_fnp_ce,$(CE_SEED),+stimulus=$(CE_STIMULUS) +expected=$(CE_EXPECTED))

test-ce_vlt: ce-cases
	$(call vlt_test,ce_vlt,dv/ce/tb_fnp_ce.f,tb_fnp_ce,$(CE_SEED),+stimulus=$(CE_STIMULUS) +expected=$(CE_EXPECTED))
