# fnp_vpu: every operation and format, in-place outputs, quantization corners,
# NaN reports, abort and reset in mid-command, and the cycle count of ADAMW and
# QUANT against their port-bound counts

VPU_BUILD := $(BUILD)/vpu
VPU_SEED  := 1
VPU_TB_F  := dv/vpu/tb_fnp_vpu.f
VPU_GEN   := dv/vpu/gen_vpu_cases.py

# The port stalls 30% of cycles at 6 to 14 cycles of latency, except for the
# measured commands, which see a port that is always ready at 6 cycles
VPU_ARGS      := +stall=30 +lat_min=6 +lat_max=14 +max_overhead=150 +max_growth=4
VPU_SLOW_ARGS := +stall=75 +lat_min=6 +lat_max=40 +max_overhead=150 +max_growth=4

# Verilator needs a long C++ build for the 32 FMA and divider lanes, so its
# build runs without optimization, which the short run does not miss
VPU_VLT_BUILD_ARGS := -CFLAGS -O0

TESTS += vpu_sim vpu_slow_sim vpu_vlt

# Port, command and load-side proofs of the vector unit (dv/vpu/formal)
FORMAL += vpu_port vpu_load

.PHONY: vpu-cases test-vpu_sim test-vpu_slow_sim test-vpu_vlt

# Expected images come from the generator, written afresh on every run
vpu-cases:
	@mkdir -p $(VPU_BUILD)
	$(PYTHON) $(VPU_GEN) --test all --seed $(VPU_SEED) --out $(VPU_BUILD)/cases_all.txt

# Registers start from random two-state values, as in Verilator
test-vpu_sim: vpu-cases
	$(call sim_test,vpu_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),+cases=$(VPU_BUILD)/cases_all.txt \
	  $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_slow_sim: vpu-cases
	$(call sim_test,vpu_slow_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),+cases=$(VPU_BUILD)/cases_all.txt \
	  $(VPU_SLOW_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_vlt: vpu-cases
	$(call vlt_test,vpu_vlt,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),+cases=$(VPU_BUILD)/cases_all.txt \
	  $(VPU_ARGS) $(VPU_VLT_BUILD_ARGS))
