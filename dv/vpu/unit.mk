# fnp_vpu: every operation and format, in-place outputs, quantization corners,
# NaN reports, abort and reset in mid-command, the walk order of held commands,
# and the cycle count of ADAMW and QUANT against their bound counts, at 32
# lanes and at the 8 and 16 lanes whose beats take several passes, batches
# of eight commands against the batch bound, and streams of 64 commands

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

TESTS += vpu_sim vpu_slow_sim vpu_vlt vpu_l8_sim vpu_l16_sim vpu_l8_vlt vpu_l16_vlt vpu_alt_sim
TESTS += vpu_mix_sim vpu_l8_mix_sim vpu_l16_mix_sim
TESTS += vpu_stream_sim vpu_l16_stream_sim vpu_l8_stream_sim vpu_stream_vlt

# Port, command, load-side and walk-order proofs of the vector unit (dv/vpu/formal)
FORMAL += vpu_port vpu_load vpu_walk

.PHONY: vpu-cases vpu-lane-cases vpu-alt-cases vpu-mix-cases vpu-stream-cases test-vpu_sim \
  test-vpu_slow_sim test-vpu_vlt test-vpu_l8_sim test-vpu_l16_sim test-vpu_l8_vlt test-vpu_l16_vlt \
  test-vpu_alt_sim test-vpu_mix_sim test-vpu_l8_mix_sim test-vpu_l16_mix_sim test-vpu_stream_sim \
  test-vpu_l16_stream_sim test-vpu_l8_stream_sim test-vpu_stream_vlt

# Expected images come from the generator, written afresh on every run. The
# batches of alternating operations run apart at 32 lanes.
vpu-cases:
	@mkdir -p $(VPU_BUILD)
	$(PYTHON) $(VPU_GEN) --test all --seed $(VPU_SEED) --out $(VPU_BUILD)/cases_all.txt

vpu-lane-cases:
	@mkdir -p $(VPU_BUILD)
	$(PYTHON) $(VPU_GEN) --test all,alternate --seed $(VPU_SEED) --out $(VPU_BUILD)/cases_lanes.txt

vpu-alt-cases:
	@mkdir -p $(VPU_BUILD)
	$(PYTHON) $(VPU_GEN) --test alternate --seed $(VPU_SEED) --out $(VPU_BUILD)/cases_alt.txt

vpu-mix-cases:
	@mkdir -p $(VPU_BUILD)
	$(PYTHON) $(VPU_GEN) --test mix --seed $(VPU_SEED) --out $(VPU_BUILD)/cases_mix.txt

vpu-stream-cases:
	@mkdir -p $(VPU_BUILD)
	$(PYTHON) $(VPU_GEN) --test stream --seed $(VPU_SEED) --out $(VPU_BUILD)/cases_stream.txt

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

# 8 and 16 lanes, the layout build's 8 among them
test-vpu_l8_sim: vpu-lane-cases
	$(call sim_test,vpu_l8_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=8 \
	  +cases=$(VPU_BUILD)/cases_lanes.txt $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_l16_sim: vpu-lane-cases
	$(call sim_test,vpu_l16_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=16 \
	  +cases=$(VPU_BUILD)/cases_lanes.txt $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_l8_vlt: vpu-lane-cases
	$(call vlt_test,vpu_l8_vlt,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=8 \
	  +cases=$(VPU_BUILD)/cases_lanes.txt $(VPU_ARGS) $(VPU_VLT_BUILD_ARGS))

test-vpu_l16_vlt: vpu-lane-cases
	$(call vlt_test,vpu_l16_vlt,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=16 \
	  +cases=$(VPU_BUILD)/cases_lanes.txt $(VPU_ARGS) $(VPU_VLT_BUILD_ARGS))

test-vpu_alt_sim: vpu-alt-cases
	-$(call sim_test,vpu_alt_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),+cases=$(VPU_BUILD)/cases_alt.txt \
	  +batch_unjudged $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))
	@$(PYTHON) dv/vpu/batch_check.py vpu_alt_sim --log $(BUILD)/test/vpu_alt_sim/sim.log \
	  --result $(BUILD)/results/vpu_alt_sim.result --fail-pattern '$(SIM_FAIL_PATTERN)'

# Random mixed batches, the same ones at 32, 16 and 8 lanes
vpu_mix_check = @$(PYTHON) dv/vpu/batch_check.py $(1) --log $(BUILD)/test/$(1)/sim.log \
  --result $(BUILD)/results/$(1).result --fail-pattern '$(SIM_FAIL_PATTERN)'

test-vpu_mix_sim: vpu-mix-cases
	-$(call sim_test,vpu_mix_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),+cases=$(VPU_BUILD)/cases_mix.txt \
	  +batch_unjudged $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))
	$(call vpu_mix_check,vpu_mix_sim)

test-vpu_l16_mix_sim: vpu-mix-cases
	-$(call sim_test,vpu_l16_mix_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=16 \
	  +cases=$(VPU_BUILD)/cases_mix.txt +batch_unjudged $(VPU_ARGS) \
	  $(call sim_random_state,$(VPU_SEED),fnp_vpu))
	$(call vpu_mix_check,vpu_l16_mix_sim)

test-vpu_l8_mix_sim: vpu-mix-cases
	-$(call sim_test,vpu_l8_mix_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=8 \
	  +cases=$(VPU_BUILD)/cases_mix.txt +batch_unjudged $(VPU_ARGS) \
	  $(call sim_random_state,$(VPU_SEED),fnp_vpu))
	$(call vpu_mix_check,vpu_l8_mix_sim)

# Streams of 64 commands, the same ones at 32, 16 and 8 lanes. The Verilator
# run shares the build of vpu_vlt.
test-vpu_stream_sim: vpu-stream-cases
	$(call sim_test,vpu_stream_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED), \
	  +cases=$(VPU_BUILD)/cases_stream.txt $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_l16_stream_sim: vpu-stream-cases
	$(call sim_test,vpu_l16_stream_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=16 \
	  +cases=$(VPU_BUILD)/cases_stream.txt $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_l8_stream_sim: vpu-stream-cases
	$(call sim_test,vpu_l8_stream_sim,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED),-GLANES=8 \
	  +cases=$(VPU_BUILD)/cases_stream.txt $(VPU_ARGS) $(call sim_random_state,$(VPU_SEED),fnp_vpu))

test-vpu_stream_vlt: vpu-stream-cases
	$(call vlt_test,vpu_stream_vlt,$(VPU_TB_F),tb_fnp_vpu,$(VPU_SEED), \
	  +cases=$(VPU_BUILD)/cases_stream.txt $(VPU_ARGS) $(VPU_VLT_BUILD_ARGS))
