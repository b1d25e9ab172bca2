# fnp_vpu_divsqrt: SoftFloat cases in the simulator and in Verilator, on different seeds

DIVSQRT_BUILD    := $(BUILD)/divsqrt
DIVSQRT_COUNT    := 500000
DIVSQRT_SIM_SEED := 1
DIVSQRT_VLT_SEED := 2

TESTS += divsqrt_sim divsqrt_vlt

.PHONY: divsqrt-cases-sim divsqrt-cases-vlt test-divsqrt_sim test-divsqrt_vlt divsqrt-sweep \
  test-divsqrt_sqrt_sweep_vlt

# Expected results come from SoftFloat, written afresh on every run
divsqrt-cases-sim:
	@mkdir -p $(DIVSQRT_BUILD)
	$(PYTHON) dv/divsqrt/gen_divsqrt_cases.py --out $(DIVSQRT_BUILD)/cases_sim.txt \
	  --count $(DIVSQRT_COUNT) --seed $(DIVSQRT_SIM_SEED)

divsqrt-cases-vlt:
	@mkdir -p $(DIVSQRT_BUILD)
	$(PYTHON) dv/divsqrt/gen_divsqrt_cases.py --out $(DIVSQRT_BUILD)/cases_vlt.txt \
	  --count $(DIVSQRT_COUNT) --seed $(DIVSQRT_VLT_SEED)

DIVSQRT_TB := dv/divsqrt/tb_fnp_vpu_divsqrt.f

test-divsqrt_sim: divsqrt-cases-sim
	$(call sim_test,divsqrt_sim,$(DIVSQRT_TB),tb_fnp_vpu_divsqrt,$(DIVSQRT_SIM_SEED),+cases=$(DIVSQRT_BUILD)/cases_sim.txt)

test-divsqrt_vlt: divsqrt-cases-vlt
	$(call vlt_test,divsqrt_vlt,$(DIVSQRT_TB),tb_fnp_vpu_divsqrt,$(DIVSQRT_VLT_SEED),+cases=$(DIVSQRT_BUILD)/cases_vlt.txt)

# Every positive subnormal radicand and every mantissa under both exponent
# parities, about 25 million square roots. It takes several minutes, so it
# runs outside make test.
divsqrt-sweep: test-divsqrt_sqrt_sweep_vlt

test-divsqrt_sqrt_sweep_vlt:
	@mkdir -p $(DIVSQRT_BUILD)
	$(PYTHON) dv/divsqrt/gen_divsqrt_cases.py --sqrt-sweep --out $(DIVSQRT_BUILD)/cases_sqrt_sweep.txt
	$(call vlt_test,divsqrt_sqrt_sweep_vlt,$(DIVSQRT_TB),tb_fnp_vpu_divsqrt,$(DIVSQRT_VLT_SEED),+cases=$(DIVSQRT_BUILD)/cases_sqrt_sweep.txt +reset_at=0)
