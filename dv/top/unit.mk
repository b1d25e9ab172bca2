# Top-level tests. Each case folder is written at test time into build/top/<case>.

TOP_BUILD := $(BUILD)/top
TOP_FILES := dv/top/top.f
TOP_TB    := tb_fnp_top
TOP_SEED  ?= 1

# Build size, as -G options of the testbench (empty for the full build). The
# Verilator runs use the four-engine build because the full build does not
# finish compiling within the test time limit, so they take only cases that
# do not depend on the engine count.
TOP_PARAMS      ?=
TOP_VLT_PARAMS  ?= -GNUM_ENGINES=4
TOP_FOUR_PARAMS ?= -GNUM_ENGINES=4

# Hand-written smoke cases come from dv/top/smoke_cases.py, every other case
# from the reference model. Add a case by adding its name to TOP_CASES.
TOP_SMOKE_CASES := smoke_regs smoke_pslverr smoke_dma smoke_dma_bp smoke_dma_oldest_last
TOP_MODEL_CASES := dma_roundtrip contract_os contract_ws contract_is contract_reduce padding_nan \
                   numerics ordering illegal_after_store illegal_codes dma_errors fetch_error \
                   abort_traffic reset_load prec_busy registers barrier_laps ttlayer_small \
                   ttlayer_mixed ttlayer_r32 vector_ops vector_quant vector_optim vector_order \
                   vector_illegal vector_nan vector_abort vector_reset vector_beat_copy \
                   vector_beat_ops contract_narrow
# Directed cases of the engine tiling (route patterns, lane reductions, drain
# segments) at edge sizes, listed in their own file
-include dv/top/tiling_cases.mk
TOP_MODEL_CASES += $(TOP_TILING_CASES)
TOP_VLT_CASES   := smoke_dma_bp reset_load dma_errors
# Sign-off cases (aborts in flight in the four-engine build, counter checks),
# listed in their own file, which adds to both lists
-include dv/top/signoff_cases.mk
# Cases placed on a chosen cycle, which the simulator runs in the four-engine build
-include dv/top/timing_cases.mk
TOP_CASES       := $(TOP_SMOKE_CASES) $(TOP_MODEL_CASES)

top_generator = $(if $(filter $(1),$(TOP_SMOKE_CASES)),dv/top/smoke_cases.py,dv/model/gen_case.py)

# Random start state. The simulator starts every flop of fnp_top from a
# two-state value drawn from the test seed, through sim_random_state from the
# tool include, and Verilator randomizes every variable at time 0
# (vlt_test). Reset then has to clear every control state, which the reset
# values read back by the cases and the testbench's reset assertions check.
# Without sim_random_state the simulator run cannot meet that, so it fails.
top_random_state = $(if $(value sim_random_state),$(call sim_random_state,$(TOP_SEED),fnp_top))
TOP_RANDOM_STATE_CHECK = $(if $(value sim_random_state),true,\
  { echo "FAIL $(1): no random start state for the simulator (sim_random_state)"; \
    echo FAIL > $(BUILD)/results/$(1).result; false; })

# Verilator would stop at the first failed assertion and print no summary
TOP_VLT_RUN := +verilator+error+limit+1000

define top_case_rules
TESTS += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1): filelists
	@mkdir -p $$(TOP_BUILD) $$(BUILD)/results
	@$$(call TOP_RANDOM_STATE_CHECK,top_$(1))
	$$(PYTHON) $$(call top_generator,$(1)) $(1) $$(TOP_BUILD)/$(1)
	$$(call sim_test,top_$(1),$$(TOP_FILES),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/$(1) $(if $(2),$(2),$$(TOP_PARAMS)) $$(top_random_state))
endef

define top_vlt_case_rules
TESTS += top_vlt_$(1)
.PHONY: test-top_vlt_$(1)
test-top_vlt_$(1): filelists
	@mkdir -p $$(TOP_BUILD)
	$$(PYTHON) $$(call top_generator,$(1)) $(1) $$(TOP_BUILD)/vlt_$(1)
	$$(call vlt_test,top_vlt_$(1),$$(TOP_FILES),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/vlt_$(1) $$(TOP_VLT_RUN) $$(TOP_VLT_PARAMS))
endef

$(foreach case,$(TOP_CASES),$(eval $(call top_case_rules,$(case))))
$(foreach case,$(TOP_FOUR_CASES),$(eval $(call top_case_rules,$(case),$(TOP_FOUR_PARAMS))))
$(foreach case,$(TOP_VLT_CASES),$(eval $(call top_vlt_case_rules,$(case))))

# The laid-out build, NUM_ENGINES and VPU_LANES from the Makefile's PNR_ENGINES and
# PNR_VPU_LANES. Its cases are generated for that build, and the model refuses one whose
# unified-memory words would meet there or whose contractions need more lanes.
TOP_PNR_PARAMS     = -GNUM_ENGINES=$(PNR_ENGINES) -GVPU_LANES=$(PNR_VPU_LANES)
TOP_PNR_CASES     := vector_ops vector_quant vector_optim vector_order vector_illegal vector_nan \
                     vector_abort vector_reset vector_beat_copy vector_beat_ops dma_roundtrip \
                     contract_narrow
TOP_VLT_PNR_CASES := vector_beat_copy vector_beat_ops contract_narrow

define top_pnr_case_rules
TESTS += top_pnr_$(1)
.PHONY: test-top_pnr_$(1)
test-top_pnr_$(1): filelists
	@mkdir -p $$(TOP_BUILD) $$(BUILD)/results
	@$$(call TOP_RANDOM_STATE_CHECK,top_pnr_$(1))
	$$(PYTHON) dv/model/gen_case.py $(1) $$(TOP_BUILD)/pnr_$(1) --engines $$(PNR_ENGINES)
	$$(call sim_test,top_pnr_$(1),$$(TOP_FILES),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/pnr_$(1) $$(TOP_PNR_PARAMS) $$(top_random_state))
endef

define top_vlt_pnr_case_rules
TESTS += top_vlt_pnr_$(1)
.PHONY: test-top_vlt_pnr_$(1)
test-top_vlt_pnr_$(1): filelists
	@mkdir -p $$(TOP_BUILD)
	$$(PYTHON) dv/model/gen_case.py $(1) $$(TOP_BUILD)/vlt_pnr_$(1) --engines $$(PNR_ENGINES)
	$$(call vlt_test,top_vlt_pnr_$(1),$$(TOP_FILES),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/vlt_pnr_$(1) $$(TOP_VLT_RUN) $$(TOP_PNR_PARAMS))
endef

$(foreach case,$(TOP_PNR_CASES),$(eval $(call top_pnr_case_rules,$(case))))
$(foreach case,$(TOP_VLT_PNR_CASES),$(eval $(call top_vlt_pnr_case_rules,$(case))))

# Performance cases. Each runs like a model case, and then dv/top/perf_check.py
# compares its METRIC lines with the targets of the requirements and writes
# the result: FAIL where the simulation failed, MISS with the names of the
# missed figures where only targets were missed, so either fails the test. The figures also go to
# build/perf/<case>.txt. perf-sweep and perf-sweep-stress run the stride
# sweeps over all 64 strides, which take too long for make test.
TOP_PERF_CASES := perf_dense perf_transpose perf_stride perf_stream perf_abort perf_ttlayer \
                  perf_b2b_os perf_b2b_ws perf_b2b_is \
                  perf_vector_adamw perf_vector_quant
# Cost of mode changes between OS, WS and IS, measured back to back
TOP_PERF_CASES += perf_modes
TOP_PERF_SWEEP := perf_stride_full
TOP_PERF_CHECK := dv/top/perf_check.py

define top_perf_rules
.PHONY: test-top_$(1)
test-top_$(1): filelists
	@mkdir -p $$(TOP_BUILD) $$(BUILD)/results $$(BUILD)/perf
	@$$(call TOP_RANDOM_STATE_CHECK,top_$(1))
	$$(PYTHON) dv/model/gen_case.py $(1) $$(TOP_BUILD)/$(1)
	-$$(call sim_test,top_$(1),$$(TOP_FILES),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/$(1) $$(TOP_PARAMS) $$(top_random_state))
	@$$(PYTHON) $$(TOP_PERF_CHECK) $(1) --case $$(TOP_BUILD)/$(1) --log $$(BUILD)/test/top_$(1)/sim.log \
	  --result $$(BUILD)/results/top_$(1).result --fail-pattern '$$(SIM_FAIL_PATTERN)' \
	  --report $$(BUILD)/perf/$(1).txt
endef

TESTS += $(addprefix top_,$(TOP_PERF_CASES))
$(foreach case,$(TOP_PERF_CASES) $(TOP_PERF_SWEEP),$(eval $(call top_perf_rules,$(case))))

.PHONY: perf-sweep-stress
perf-sweep-stress: $(addprefix test-top_,$(TOP_PERF_SWEEP))

# Planned contractions as host software runs them: bank conflicts with both
# operands at one row pitch, and transposed against plain per contraction.
# perf-sweep runs every stride from 1 to 64 in four cases side by side, and
# fails if any window is at or above the target or any case fails.
TOP_PERF_PLAN_CASES := perf_stride_plan perf_transpose_contract
TOP_PERF_PLAN_SWEEP := perf_stride_plan_full1 perf_stride_plan_full2 perf_stride_plan_full3 \
                       perf_stride_plan_full4

TESTS += $(addprefix top_,$(TOP_PERF_PLAN_CASES))
$(foreach case,$(TOP_PERF_PLAN_CASES) $(TOP_PERF_PLAN_SWEEP),$(eval $(call top_perf_rules,$(case))))

.PHONY: perf-sweep
perf-sweep:
	@mkdir -p $(BUILD)/perf; rm -f $(foreach case,$(TOP_PERF_PLAN_SWEEP),$(BUILD)/results/top_$(case).result $(BUILD)/perf/$(case).txt)
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-top_,$(TOP_PERF_PLAN_SWEEP)) > $(BUILD)/perf/sweep.log 2>&1
	@status=0; for case in $(TOP_PERF_PLAN_SWEEP); do \
	  grep -h 'CONFLICT/cycles' $(BUILD)/perf/$$case.txt 2> /dev/null; \
	  result=$$(cat $(BUILD)/results/top_$$case.result 2> /dev/null); \
	  [ "$$result" = PASS ] || { echo "FAIL top_$$case (see $(patsubst $(ROOT)/%,%,$(BUILD))/perf/sweep.log)"; status=1; }; \
	done; exit $$status

# Vector commands back to back, vector batches that the unit starts out of queue
# order, streams of more than eight vector commands whose starts the vector-unit
# monitor checks against the walk rule, and DMA bursts that span rows. These cases run with
# the burst and vector-unit monitors of dv/top/top_watch.f, which a case switches on
# with its bursts.txt and vpu_watch.txt, and dv/top/watch_check.py fails a case whose
# monitor left no report. The DMA cases also run in Verilator, on the shared build
# without the monitors, where they check the bytes and the AXI assertions only.
TOP_WATCH_FILES := dv/top/top_watch.f
TOP_WATCH_CHECK := dv/top/watch_check.py
TOP_WATCH_CASES := vector_b2b_mix vector_chain vector_nan_pair vector_abort_pair \
                   vector_walk_nan vector_walk_shapes vector_walk_depend vector_walk_abort \
                   vector_walk_barrier vector_stream_walk vector_stream_depend vector_stream_nan \
                   dma_merge dma_merge_bursts dma_strided_bursts dma_merge_slverr \
                   dma_merge_abort dma_merge_two_errors
TOP_WATCH_VLT_CASES := dma_merge dma_merge_slverr dma_merge_abort dma_merge_two_errors

# top_watch_rules CASE NAME GENERATOR_OPTIONS PARAMETER_VARIABLE
define top_watch_rules
TESTS += top_$(2)
.PHONY: test-top_$(2)
test-top_$(2): filelists
	@mkdir -p $$(TOP_BUILD) $$(BUILD)/results
	@$$(call TOP_RANDOM_STATE_CHECK,top_$(2))
	$$(PYTHON) dv/model/gen_case.py $(1) $$(TOP_BUILD)/$(2) $(3)
	-$$(call sim_test,top_$(2),$$(TOP_WATCH_FILES),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/$(2) $$($(4)) $$(top_random_state))
	@$$(PYTHON) $$(TOP_WATCH_CHECK) top_$(2) --case $$(TOP_BUILD)/$(2) --log $$(BUILD)/test/top_$(2)/sim.log \
	  --result $$(BUILD)/results/top_$(2).result
endef

$(foreach case,$(TOP_WATCH_CASES),$(eval $(call top_watch_rules,$(case),$(case),,TOP_PARAMS)))
$(foreach case,$(TOP_WATCH_VLT_CASES),$(eval $(call top_vlt_case_rules,$(case))))

# Vector batches and a stream started out of queue order on the laid-out build, whose 8
# lanes make every operation gather its commands, with the same monitors
TOP_WATCH_PNR_CASES := vector_walk_narrow vector_stream_narrow

$(foreach case,$(TOP_WATCH_PNR_CASES),$(eval $(call top_watch_rules,$(case),pnr_$(case),--engines $(PNR_ENGINES),TOP_PNR_PARAMS)))

# Eight VECTOR commands back to back, judged by dv/top/perf_check_vector.py against
# 1.05 times the sum of their port-bound counts plus 200 cycles. perf_vector_alt
# measures five batches of eight commands at a memory latency of 2 cycles, each against
# its own sum: four of short commands that alternate two operations, and one that mixes
# QUANT, ADAMW, SQRT and COPY with a SQRT that becomes the oldest command in the unit.
# perf_vector_mix measures batches of random operations, shapes and formats at the same
# latency (dv/model/vector_mix_cases.py), with the vector-unit monitor, whose lines give
# each batch's time at the unit's command port as well.
TOP_VECTOR_PERF_CASES := perf_vector_b2b perf_vector_alt

# top_vector_perf_rules CASE FILE_LIST
define top_vector_perf_rules
TESTS += top_$(1)
.PHONY: test-top_$(1)
test-top_$(1): filelists
	@mkdir -p $$(TOP_BUILD) $$(BUILD)/results $$(BUILD)/perf
	@$$(call TOP_RANDOM_STATE_CHECK,top_$(1))
	$$(PYTHON) dv/model/gen_case.py $(1) $$(TOP_BUILD)/$(1)
	-$$(call sim_test,top_$(1),$(2),$$(TOP_TB),$$(TOP_SEED),+case=$$(TOP_BUILD)/$(1) $$(TOP_PARAMS) $$(top_random_state))
	@$$(PYTHON) dv/top/perf_check_vector.py $(1) --case $$(TOP_BUILD)/$(1) --log $$(BUILD)/test/top_$(1)/sim.log \
	  --result $$(BUILD)/results/top_$(1).result --fail-pattern '$$(SIM_FAIL_PATTERN)' \
	  --report $$(BUILD)/perf/$(1).txt
endef

$(foreach case,$(TOP_VECTOR_PERF_CASES),$(eval $(call top_vector_perf_rules,$(case),$(TOP_FILES))))
$(eval $(call top_vector_perf_rules,perf_vector_mix,$(TOP_WATCH_FILES)))

# Random soak of dv/model/soak_cases.py: legal streams of every command kind with
# dependencies through shared regions, every stored byte and the fixed registers
# checked. The case soak_vector adds runs of VECTOR commands, ADAMW and QUANT among
# them, which the vector unit holds several at a time and starts out of queue
# order. Both run with the vector-unit monitor, which notes the commands the unit
# holds and the start of the commands whose inputs are their own.
#
# test-top_soak and test-top_soak_vector run seed SOAK_CI_SEED in make test. make
# soak runs SOAK_SEEDS seeds of SOAK_CASE from SOAK_FIRST, SOAK_JOBS at a time, each
# as its own test top_<case>_<seed>, and ends with a summary line and the counts of
# dv/top/soak_held.py. A soak run gets SOAK_TIMEOUT seconds a seed, because a shared
# machine can slow a seed past TEST_TIMEOUT before the testbench's cycle watchdog
# would end a hang.
SOAK_CI_SEED ?= 1
SOAK_CASE    ?= soak
SOAK_SEEDS   ?= 8
SOAK_FIRST   ?= 100
SOAK_JOBS    ?= 3
SOAK_TIMEOUT ?= 7200
SOAK_LIST     = $(shell seq $(SOAK_FIRST) $$(( $(SOAK_FIRST) + $(SOAK_SEEDS) - 1 )))
SOAK_HELD    := dv/top/soak_held.py

soak_random_state = $(if $(value sim_random_state),$(call sim_random_state,$(1),fnp_top))

# top_soak_rules NAME SEED CASE
define top_soak_rules
.PHONY: test-top_$(1)
test-top_$(1): filelists
	@mkdir -p $$(TOP_BUILD) $$(BUILD)/results
	@$$(call TOP_RANDOM_STATE_CHECK,top_$(1))
	$$(PYTHON) dv/model/gen_case.py $(3) $$(TOP_BUILD)/$(1) --seed $(2)
	-$$(call sim_test,top_$(1),$$(TOP_WATCH_FILES),$$(TOP_TB),$(2),+case=$$(TOP_BUILD)/$(1) $$(TOP_PARAMS) $$(call soak_random_state,$(2)))
	@$$(PYTHON) $$(TOP_WATCH_CHECK) top_$(1) --case $$(TOP_BUILD)/$(1) --log $$(BUILD)/test/top_$(1)/sim.log \
	  --result $$(BUILD)/results/top_$(1).result
endef

TESTS += top_soak top_soak_vector
$(eval $(call top_soak_rules,soak,$(SOAK_CI_SEED),soak))
$(eval $(call top_soak_rules,soak_vector,$(SOAK_CI_SEED),soak_vector))
ifneq ($(filter soak test-top_soak_%,$(MAKECMDGOALS)),)
$(foreach seed,$(SOAK_LIST),$(eval $(call top_soak_rules,$(SOAK_CASE)_$(seed),$(seed),$(SOAK_CASE))))
endif

.PHONY: soak
soak:
	@mkdir -p $(BUILD)/results; rm -f $(foreach seed,$(SOAK_LIST),$(BUILD)/results/top_$(SOAK_CASE)_$(seed).result)
	-@$(MAKE) --no-print-directory -k -j $(SOAK_JOBS) $(addprefix test-top_$(SOAK_CASE)_,$(SOAK_LIST)) \
	  SOAK_CASE=$(SOAK_CASE) SOAK_FIRST=$(SOAK_FIRST) SOAK_SEEDS=$(SOAK_SEEDS) TEST_TIMEOUT=$(SOAK_TIMEOUT)
	@pass=0; fail=; cycles=0; for seed in $(SOAK_LIST); do \
	  result=$$(cat $(BUILD)/results/top_$(SOAK_CASE)_$$seed.result 2> /dev/null); \
	  run=$$(sed -n 's/^METRIC run_cycles //p' $(BUILD)/test/top_$(SOAK_CASE)_$$seed/sim.log 2> /dev/null | tail -1); \
	  cycles=$$((cycles + $${run:-0})); \
	  if [ "$$result" = PASS ]; then pass=$$((pass + 1)); else fail="$$fail $$seed"; fi; \
	done; \
	echo "soak: $(words $(SOAK_LIST)) seeds of $(SOAK_CASE) from $(SOAK_FIRST), $$pass passed, $$cycles cycles, failed:$${fail:- none}"; \
	$(PYTHON) $(SOAK_HELD) $(SOAK_CASE) $(foreach seed,$(SOAK_LIST),$(TOP_BUILD)/$(SOAK_CASE)_$(seed) \
	  $(BUILD)/test/top_$(SOAK_CASE)_$(seed)/sim.log) || fail="$$fail counts"; \
	[ -z "$$fail" ]
