# Tool commands, and the make functions that run tests, lint and synthesis.
# Everything that names the simulator, synthesis, router or equivalence
# checker, or holds their options and messages, stays in this folder.

SIM                ?= poppy
SYNTH              ?= gatesyn
ROUTER             ?= laypnr
EQCHECK            ?= eqcheck
VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG              ?= slang
SBY                ?= sby
EQY                ?= eqy
VERIBLE_FORMAT     ?= verible-verilog-format

# Tools that the CI targets need on PATH
CI_TOOLS := $(SIM) $(SYNTH) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(EQY) $(SBY)

JOBS         ?= $(shell nproc 2>/dev/null || echo 2)
# Wall-clock limit of a simulator run in seconds; TEST_TIMEOUT_NAME, where
# set, takes its place for test NAME
TEST_TIMEOUT ?= 1800

# A run ends at this many errors, so that a fault repeated every cycle does
# not fill the disk with its log; the run still fails.
SIM_ERROR_LIMIT ?= 100

# Verilator's object folder of a test is removed once the test has run, or
# for a shared build once the whole run has ended (every run rebuilds it);
# KEEP_OBJ=1 keeps it for debugging.
KEEP_OBJ ?= 0

TIMESCALE    := 1ns/1ps

# Simulation models of the PDK macros behind the RAM wrappers. Simulation and
# lint read them, synthesis takes the macros from their Liberty files.
MODELS_F     := $(ROOT)/rtl/common/models/models.f
MODEL_FILES  := $(addprefix $(ROOT)/rtl/common/models/,$(shell cat $(MODELS_F) 2>/dev/null))

# Lines of a log that fail a test, as each simulator prints them
SIM_FAIL_PATTERN := TEST FAILED|^ERROR|^FATAL|Assertion failed
VLT_FAIL_PATTERN := TEST FAILED|%Error|%Fatal|Assertion failed

# judge_test,NAME,PATTERN: turns the exit code left in $$status and the log
# into build/results/NAME.result
define judge_test
if [ $$status -eq 0 ] && grep -q 'TEST PASSED' $(BUILD)/test/$(1)/sim.log \
   && ! grep -Eq '$(2)' $(BUILD)/test/$(1)/sim.log; then result=PASS; else result=FAIL; fi; \
echo $$result > $(BUILD)/results/$(1).result; \
echo "$$result $(1) (exit $$status, $$(( $$(date +%s) - start )) s, log $(patsubst $(ROOT)/%,%,$(BUILD))/test/$(1)/sim.log)"; \
[ $$result = PASS ]
endef

# Each test also leaves build/test/NAME/outcome: build (it did not compile),
# timeout, or ran.

# $(call sim_test,NAME,FILELIST,TOP,SEED,EXTRA)
# Four-state simulation with assertions on. EXTRA holds plusargs, -G and
# +define+ options.
sim_args = --timescale $(TIMESCALE) --stop-after-errors $(SIM_ERROR_LIMIT) -F $(MODELS_F) -F $(abspath $(2)) --top $(3) --seed $(4) $(5)

define sim_test
@start=$$(date +%s); rm -rf $(BUILD)/test/$(1); mkdir -p $(BUILD)/test/$(1) $(BUILD)/results; \
rm -f $(BUILD)/results/$(1).result; cd $(BUILD)/test/$(1); \
timeout $(or $(TEST_TIMEOUT_$(1)),$(TEST_TIMEOUT)) $(SIM) sim --status run_status.txt --status-ended \
  $(call sim_args,$(1),$(2),$(3),$(4),$(5)) > sim.log 2>&1; status=$$?; \
if [ $$status -eq 124 ]; then echo timeout > outcome; \
elif grep -Eq '^(ran|stopped)' run_status.txt 2>/dev/null; then echo ran > outcome; \
else echo build > outcome; fi; cd $(ROOT); \
$(call judge_test,$(1),$(SIM_FAIL_PATTERN))
endef

# $(call sim_random_state,SEED,MODULE): simulator options that start every
# flop and memory of MODULE, and of the modules below it, from a two-state
# value drawn from SEED. Goes into EXTRA of sim_test.
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# Gate-level runs. The netlist runs on the PDK's cell models without their
# timing. sim_register_start gives the options that start every flop of the
# cell models from a 0 or 1 drawn from the seed. Without them the flops start
# unknown.
SIM_GATE_ARGS = -nospecify
sim_register_start = -initreg random:$(1)

# Verilator builds the same testbench. Plusargs go to the run, everything
# else to the build.
vlt_run_args   = $(filter-out +define+% +incdir+% +libext+%,$(filter +%,$(1)))
vlt_build_args = $(filter-out $(call vlt_run_args,$(1)),$(1))

# Warnings that testbench code raises under Verilator's default set
#   none so far
VLT_TB_WAIVERS :=

ifeq ($(COVERAGE),1)
VLT_COVERAGE_BUILD := --coverage-line --coverage-user
VLT_COVERAGE_RUN    = +verilator+coverage+file+$(BUILD)/test/$(1)/coverage.dat
endif

# $(call vlt_test,NAME,FILELIST,TOP,SEED,EXTRA)
# Registers and memories start from random values drawn from SEED.
#
# Where VLT_SHARED names a folder, tests with the same build command share one
# build there, made by the first of them under a lock while the others wait.
# The folder is named after a hash of the command, so only identical builds
# meet, and whoever sets VLT_SHARED empties it before and after its run so
# that a build never outlives the sources it came from. Without VLT_SHARED
# each test builds in its own folder.
VLT_SHARED  ?=
VLT_TIMEOUT ?= $(TEST_TIMEOUT)

vlt_build = $(VERILATOR) --binary --timing --assert --timescale $(TIMESCALE) \
  -j $(JOBS) --x-assign unique --x-initial unique $(VLT_TB_WAIVERS) $(VLT_COVERAGE_BUILD) \
  --top-module $(2) -F $(MODELS_F) -F $(abspath $(1)) $(call vlt_build_args,$(3))

define vlt_test
@start=$$(date +%s); rm -rf $(BUILD)/test/$(1); mkdir -p $(BUILD)/test/$(1) $(BUILD)/results; \
rm -f $(BUILD)/results/$(1).result; cd $(BUILD)/test/$(1); \
command='$(strip $(call vlt_build,$(2),$(3),$(5)))'; place=$$PWD; \
if [ -n "$(VLT_SHARED)" ]; then \
  place=$(VLT_SHARED)/$$(printf '%s' "$$command" | md5sum | cut -c1-16); mkdir -p $$place; fi; \
( flock 9; [ -f $$place/build_status ] || { \
    (cd $$place && timeout $(VLT_TIMEOUT) $$command -Mdir obj > build.log 2>&1); \
    echo $$? > $$place/build_status; } ) 9> $$place/build.lock; \
cp $$place/build.log sim.log; \
if [ "$$(cat $$place/build_status)" = 0 ]; then \
  timeout $(VLT_TIMEOUT) $$place/obj/V$(3) +verilator+seed+$(4) +verilator+rand+reset+2 \
    $(call VLT_COVERAGE_RUN,$(1)) $(call vlt_run_args,$(5)) >> sim.log 2>&1; status=$$?; \
  if [ $$status -eq 124 ]; then echo timeout > outcome; else echo ran > outcome; fi; \
else status=1; echo build > outcome; fi; \
if [ -z "$(VLT_SHARED)" ]; then rm -f build.log build.lock build_status; \
  [ "$(KEEP_OBJ)" = 1 ] || rm -rf obj; fi; cd $(ROOT); \
$(call judge_test,$(1),$(VLT_FAIL_PATTERN))
endef

# Lint. The files in lint/ hold the waivers, each with its reason.
LINT_VLT   := $(ROOT)/lint/verilator.vlt
LINT_SLANG := $(ROOT)/lint/slang.f

# $(call lint_verilator,FILELIST,TOP,PARAMS)
lint_verilator = $(VERILATOR) --lint-only -Wall --timescale $(TIMESCALE) $(LINT_VLT) \
  -F $(MODELS_F) -F $(1) --top-module $(2) $(3)

# $(call lint_slang,FILELIST,TOP,PARAMS)
lint_slang = $(SLANG) -q --timescale $(TIMESCALE) -Wextra -Werror -f $(LINT_SLANG) -F $(MODELS_F) -F $(1) \
  --top $(2) $(3)

# $(call elab_check,FILELIST,TOP,PARAMS,CASES)
# Synthesis reads the design and refuses latches, combinational loops and
# undriven or multiply driven nets. The macro models stand in for the
# macros and are not judged.
# The assertion sections are read too (-U SYNTHESIS). CASES lists what a
# simulator would run otherwise than synthesis builds it, such as an index
# that passes the end of its array, which Verilator cuts to its width without
# a warning while the other tools drop the access. The read fails when CASES
# is not empty or the log has ELAB_FAIL_PATTERN.
elab_check = $(SYNTH) lint --top $(2) $(3) --rules chip --no-latches -U SYNTHESIS --cases $(4) \
  $(addprefix --ours ,$(MODEL_FILES)) -F $(1)
ELAB_FAIL_PATTERN := \[SV-(250|255|276)\]

# Full-size synthesis
SYNTH_SCRIPT := $(ROOT)/tools/synth.sh

# Equivalence of a netlist with its RTL
EQCHECK_SCRIPT := $(ROOT)/tools/eqcheck.sh

# Stock layout flow with the router in place of OpenROAD
ROUTER_EXE = $(shell command -v $(ROUTER))
