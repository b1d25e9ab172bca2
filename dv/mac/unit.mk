# fnp_mac: generated cases in the simulator and in Verilator

MAC_BUILD := $(BUILD)/mac
MAC_CASES := $(MAC_BUILD)/mac_cases.txt
MAC_SEED  := 1
MAC_COUNT := 200000

TESTS += mac_sim mac_vlt

.PHONY: mac-cases test-mac_sim test-mac_vlt

# Expected results come from SoftFloat, written afresh on every run
mac-cases:
	@mkdir -p $(MAC_BUILD)
	$(PYTHON) dv/mac/gen_mac_cases.py --out $(MAC_CASES) --count $(MAC_COUNT) --seed $(MAC_SEED)

test-mac_sim: mac-cases
	$(call sim_test,mac_sim,dv/mac/tb_fnp_mac.f,tb_fnp_mac,$(MAC_SEED),+cases=$(MAC_CASES))

test-mac_vlt: mac-cases
	$(call vlt_test,mac_vlt,dv/mac/tb_fnp_mac.f,tb_fnp_mac,$(MAC_SEED),+cases=$(MAC_CASES))
