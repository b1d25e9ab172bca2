# Fulvetta-NPU build, lint and test entry points

ROOT  := $(abspath .)
BUILD := $(ROOT)/build
PYTHON ?= python3

include tools/tools.mk

# Size of the build that make pnr lays out. Lint and the synthesis read
# build it too, and it is set ahead of the unit files so that their tests can
# take it. The vector unit has eight lanes, as in its port proof, because with
# 32 lanes the four-engine build is 1,050,144 cells and its placement ran out
# of memory on an eight-core machine with 23 GB.
PNR_ENGINES   := 4
PNR_VPU_LANES := 8

# Unit and top-level tests and proofs register themselves here
TESTS :=
FORMAL :=
MUTANT_JOBS ?= 4
FORMAL_TIMEOUT ?= 1800
# The unified-memory proof took 1,602 s with its seven tasks side by side on a loaded machine
FORMAL_TIMEOUT_umem_requests ?= 3000
# The vector-unit proof has taken from 159 s to 1,641 s, depending on the machine's load
FORMAL_TIMEOUT_vpu_port ?= 3000
# The planned-stride case took 1,515 s and the transposed-contraction case
# 1,219 s on a loaded machine, and the latter ran past 1,800 s twice under a
# heavier load. The testbench's cycle watchdog still ends a hang.
TEST_TIMEOUT_top_perf_stride_plan ?= 3600
TEST_TIMEOUT_top_perf_transpose_contract ?= 3600
-include $(sort $(wildcard dv/*/unit.mk))

.PHONY: all lint test elab formal coverage mutants mutants-check synth pnr clean filelists check-filelists \
  unit-lists check-tools
all: lint test elab

# File lists
#
# Units in the order of the top-level file list. rtl/fnp_top.f is written
# from the unit lists that exist, so the design grows one unit at a time.
UNITS      := csr dma cmd umem dnet ce rnet acc vpu
UNIT_LISTS := $(foreach unit,$(UNITS),$(wildcard rtl/$(unit)/$(unit).f))
TOP_SOURCE := $(wildcard rtl/top/fnp_top.sv)
TOP_LIST   := $(wildcard rtl/top/top.f)
TOP_F      := rtl/fnp_top.f
ALL_LISTS  := rtl/common/common.f rtl/common/models/models.f $(UNIT_LISTS) $(TOP_LIST)

filelists:
	@{ echo "// Whole design. Written by make from the unit file lists that exist."; \
	  echo "-F common/common.f"; \
	  for list in $(patsubst rtl/%,%,$(UNIT_LISTS)); do echo "-F $$list"; done; \
	  if [ -n "$(TOP_LIST)" ]; then echo "-F top/top.f"; \
	  elif [ -n "$(TOP_SOURCE)" ]; then echo "top/fnp_top.sv"; fi; \
	} > $(TOP_F).new; \
	if cmp -s $(TOP_F).new $(TOP_F); then rm -f $(TOP_F).new; else mv $(TOP_F).new $(TOP_F); \
	  echo "updated $(TOP_F)"; fi

# Every list names at least one file, and every file it names exists
check-filelists: filelists
	@status=0; for list in $(ALL_LISTS) $(TOP_F); do \
	  dir=$$(dirname $$list); entries=0; \
	  while read -r word path rest; do \
	    case "$$word" in ''|//*|\#*) continue ;; -F|-f) file=$$path ;; -*|+*) continue ;; *) file=$$word ;; esac; \
	    entries=$$((entries + 1)); \
	    [ -f "$$dir/$$file" ] || { echo "$$list: $$file does not exist"; status=1; }; \
	  done < $$list; \
	  [ $$entries -gt 0 ] || { echo "$$list: empty file list"; status=1; }; \
	done; exit $$status

# $(call require_tools,TOOLS)
require_tools = for tool in $(1); do command -v $$tool > /dev/null \
  || { echo "$$tool: not found on PATH"; exit 1; }; done

# Every tool that the CI targets run
check-tools:
	@$(call require_tools,$(CI_TOOLS) $(PYTHON))
	@echo "tools found: $(CI_TOOLS) $(PYTHON)"

# Lint and synthesis read
#
# Each build is NAME:FILELIST:TOP:PARAMS with commas between parameters.
# Until the top level exists, each unit is read alone with its own top.
#
# Lint reads the full-size top, the four-engine top of the Verilator tests
# (top4, 32 vector lanes) and the build that make pnr lays out (layout).
# Synthesis reads the full-size top and the laid-out build.
COMMON_BUILDS := fifo:rtl/common/common.f:fnp_fifo: \
                 skid:rtl/common/common.f:fnp_skid: \
                 rr_arb:rtl/common/common.f:fnp_rr_arb: \
                 ram_sp_flops:rtl/common/common.f:fnp_ram_sp:-GWORDS=64,-GWIDTH=32 \
                 ram_sp_umem:rtl/common/common.f:fnp_ram_sp:-GWORDS=2048,-GWIDTH=128 \
                 ram_1r1w_flops:rtl/common/common.f:fnp_ram_1r1w:-GWORDS=32,-GWIDTH=64 \
                 ram_1r1w_acc:rtl/common/common.f:fnp_ram_1r1w:-GWORDS=512,-GWIDTH=256

ifneq ($(TOP_SOURCE)$(TOP_LIST),)
LAYOUT_BUILD  := layout:$(TOP_F):fnp_top:-GNUM_ENGINES=$(PNR_ENGINES),-GVPU_LANES=$(PNR_VPU_LANES)
DESIGN_BUILDS := top:$(TOP_F):fnp_top: top4:$(TOP_F):fnp_top:-GNUM_ENGINES=4 $(LAYOUT_BUILD)
ELAB_BUILDS   := top:$(TOP_F):fnp_top: $(LAYOUT_BUILD)
else
DESIGN_BUILDS := $(foreach list,$(UNIT_LISTS),$(notdir $(basename $(list))):$(BUILD)/lists/$(notdir $(list)):fnp_$(notdir $(basename $(list))):)
ELAB_BUILDS   := $(DESIGN_BUILDS)
endif

build_field = $(word $(2),$(subst :, ,$(1)))
build_params = $(subst $(comma), ,$(call build_field,$(1),4))
comma := ,

# A unit read alone also needs the package and the common library
unit-lists:
	@mkdir -p $(BUILD)/lists; for list in $(UNIT_LISTS); do \
	  { echo "-F $(ROOT)/rtl/common/common.f"; echo "-F $(ROOT)/$$list"; } > $(BUILD)/lists/$$(basename $$list); done

# Each build is linted as a job of its own, so that the builds run side by side
LINT_BUILDS := $(COMMON_BUILDS) $(DESIGN_BUILDS)
LINT_NAMES  := $(foreach build,$(LINT_BUILDS),$(call build_field,$(build),1))
lint_entry   = $(filter $(1):%,$(LINT_BUILDS))

.PHONY: $(addprefix lint-build-,$(LINT_NAMES))
$(addprefix lint-build-,$(LINT_NAMES)): lint-build-%: unit-lists
	@mkdir -p $(BUILD)/lint; rm -f $(BUILD)/lint/$*.result; verilator=clean; slang=clean; \
	$(call lint_verilator,$(call build_field,$(call lint_entry,$*),2),$(call build_field,$(call lint_entry,$*),3),$(call build_params,$(call lint_entry,$*))) \
	  > $(BUILD)/lint/$*.verilator.log 2>&1 || verilator=FAILED; \
	$(call lint_slang,$(call build_field,$(call lint_entry,$*),2),$(call build_field,$(call lint_entry,$*),3),$(call build_params,$(call lint_entry,$*))) \
	  > $(BUILD)/lint/$*.slang.log 2>&1 || slang=FAILED; \
	echo "$$verilator $$slang" > $(BUILD)/lint/$*.result; [ $$verilator$$slang = cleanclean ]

lint: check-filelists unit-lists pool
	@$(call require_tools,$(VERILATOR) $(SLANG))
	@status=0; for name in $(LINT_NAMES); do \
	  read verilator slang < $(BUILD)/lint/$$name.result || { verilator="FAILED (no result)"; slang=$$verilator; }; \
	  echo "lint verilator $$name: $$verilator"; \
	  [ "$$verilator" = clean ] || { grep -E '^%' $(BUILD)/lint/$$name.verilator.log | head -40; status=1; }; \
	  echo "lint slang $$name: $$slang"; \
	  [ "$$slang" = clean ] || { grep -E 'error|warning' $(BUILD)/lint/$$name.slang.log | head -40; status=1; }; \
	done 2> /dev/null; \
	[ -n "$(DESIGN_BUILDS)" ] || { echo "lint: no unit file list exists yet"; status=1; }; \
	exit $$status

elab: check-filelists unit-lists
	@$(call require_tools,$(SYNTH))
	@mkdir -p $(BUILD)/elab; status=0; \
	$(foreach build,$(COMMON_BUILDS) $(ELAB_BUILDS), \
	  name=$(call build_field,$(build),1); \
	  rm -f $(BUILD)/elab/$$name.cases; \
	  if $(call elab_check,$(call build_field,$(build),2),$(call build_field,$(build),3),$(call build_params,$(build)),$(BUILD)/elab/$$name.cases) \
	       > $(BUILD)/elab/$$name.log 2>&1 && [ -f $(BUILD)/elab/$$name.cases ] && [ ! -s $(BUILD)/elab/$$name.cases ] \
	       && ! grep -Eq '$(ELAB_FAIL_PATTERN)' $(BUILD)/elab/$$name.log; \
	  then echo "elab $$name: clean"; \
	  else echo "elab $$name: FAILED"; grep -E 'ERROR|Warning' $(BUILD)/elab/$$name.log | head -40; \
	    cat $(BUILD)/elab/$$name.cases 2> /dev/null | head -20; status=1; fi;) \
	[ -n "$(ELAB_BUILDS)" ] || { echo "elab: no unit file list exists yet"; status=1; }; \
	exit $$status

# Tests
test: pool
	@$(call require_tools,$(SIM) $(VERILATOR))
	@$(PYTHON) dv/summarize.py $(BUILD)/results dv/known_failures.txt $(TESTS)

# Line and branch coverage of the RTL, and the cover points of dv/cover, over
# every Verilator test. Only the Verilator tests run, because the simulator
# counts neither. dv/cover/unit.mk binds the cover modules into their builds.
# The run fails below COVERAGE_MIN percent of lines or of branches, on a cover
# point that no test hits, and on a test that left no coverage data. The
# exclusions, each with its reason, are listed in dv/cover/README.rst.
#
# With test among the goals, the Verilator tests of make test are built with
# coverage counters and this target reads their data, so each is built once.
# A build with counters compiles slower, so each build and run gets
# COVERAGE_TIMEOUT seconds, and dv/cover/unit.mk compiles the models without
# optimization.
COVERAGE_MIN     ?= 90
COVERAGE_TIMEOUT ?= 3600
COVERAGE_TESTS   := $(filter top_vlt_%,$(TESTS)) $(filter %_vlt,$(TESTS))
COVERAGE_DATA     = $(foreach test,$(COVERAGE_TESTS),$(BUILD)/test/$(test)/coverage.dat)
coverage: pool
	@$(call require_tools,$(VERILATOR) $(VERILATOR_COVERAGE))
	@[ -n "$(COVERAGE_TESTS)" ] || { echo "coverage: no Verilator test is registered"; exit 1; }
	@mkdir -p $(BUILD)/coverage; rm -f $(BUILD)/coverage/coverage.info
	@data=$$(ls $(COVERAGE_DATA) 2>/dev/null); \
	if [ -n "$$data" ]; then \
	  $(VERILATOR_COVERAGE) --write-info $(BUILD)/coverage/coverage.info $$data || exit 1; \
	  $(VERILATOR_COVERAGE) --annotate $(BUILD)/coverage/annotated $$data > $(BUILD)/coverage/annotate.log || exit 1; \
	fi; \
	$(PYTHON) scripts/coverage_summary --info $(BUILD)/coverage/coverage.info --rtl $(ROOT)/rtl \
	  --cover $(ROOT)/dv/cover --minimum $(COVERAGE_MIN) $(COVERAGE_DATA) > $(BUILD)/coverage/summary.txt; \
	status=$$?; cat $(BUILD)/coverage/summary.txt; exit $$status

# One pool of jobs for lint, tests, proofs and coverage
#
# Whichever of lint, test, formal and coverage are goals of one make have
# their jobs run here in one pool of JOBS, and each goal then reads its
# results. Verilator tests with the same build command share one build
# (VLT_SHARED in the tool include).
#
# POOL_FIRST starts first, the longest jobs of the last CI run ahead. Tests
# that share a build with an earlier test of their unit start last, because
# they would only hold a job slot while that build runs. The prerequisites of
# the jobs (case generators and file lists) are made before the pool and then
# taken as made (-o), because make starts a goal whose prerequisites are
# still running only after it has started every later goal.
POOL_GOALS := $(filter lint test formal coverage,$(patsubst all,lint test,$(or $(MAKECMDGOALS),all)))
POOL_FIRST := test-top_vlt_% lint-build-top test-rnet128_vlt test-umem_vlt formal-umem_requests \
  test-vpu_vlt formal-vpu_port test-csr_vlt test-acc128_vlt test-cmd_%_vlt formal-acc_requests \
  formal-rnet_lanes test-rnet16_vlt lint-build-top4 lint-build-layout formal-dnet_route test-top_ttlayer_%

# Tests of a unit share one build, the unit being the first word of a test's
# name. A unit that builds its testbench in a second size names that build
# for each test of it in VLT_BUILD_<test>, so that its first test starts
# early too.
VLT_TESTS   := $(filter top_vlt_% %_vlt,$(TESTS))
vlt_unit     = $(or $(VLT_BUILD_$(1)),$(firstword $(subst _, ,$(1))))
VLT_LATE    :=
VLT_UNITS   :=
$(foreach test,$(VLT_TESTS),$(if $(filter $(call vlt_unit,$(test)),$(VLT_UNITS)),\
  $(eval VLT_LATE += $(test)),$(eval VLT_UNITS += $(call vlt_unit,$(test)))))

uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))

POOL_JOBS = $(if $(filter lint,$(POOL_GOALS)),$(addprefix lint-build-,$(LINT_NAMES))) \
  $(addprefix test-,$(if $(filter test,$(POOL_GOALS)),$(TESTS),$(if $(filter coverage,$(POOL_GOALS)),$(COVERAGE_TESTS)))) \
  $(if $(filter formal,$(POOL_GOALS)),$(addprefix formal-,$(FORMAL)))
POOL_LATE  = $(filter $(addprefix test-,$(VLT_LATE)),$(POOL_JOBS))
POOL_EARLY = $(filter-out $(POOL_LATE),$(POOL_JOBS))
POOL_ORDER = $(call uniq,$(foreach job,$(POOL_FIRST),$(filter $(job),$(POOL_EARLY))) $(POOL_EARLY) $(POOL_LATE))
POOL_TOOLS = $(if $(filter lint,$(POOL_GOALS)),$(VERILATOR) $(SLANG)) \
  $(if $(filter test,$(POOL_GOALS)),$(SIM) $(VERILATOR)) $(if $(filter formal,$(POOL_GOALS)),$(SBY)) \
  $(if $(filter coverage,$(POOL_GOALS)),$(VERILATOR) $(VERILATOR_COVERAGE))
POOL_COVERAGE = $(if $(filter coverage,$(POOL_GOALS)),COVERAGE=1 VLT_TIMEOUT=$(COVERAGE_TIMEOUT))

.PHONY: pool
pool: check-filelists unit-lists
	@$(call require_tools,$(POOL_TOOLS))
	@mkdir -p $(BUILD)/lint $(BUILD)/results $(BUILD)/formal $(BUILD)/formal_results
	@rm -rf $(BUILD)/vlt $(if $(filter lint,$(POOL_GOALS)),$(BUILD)/lint/*.result) \
	  $(if $(filter test,$(POOL_GOALS)),$(BUILD)/results/*.result) \
	  $(if $(filter formal,$(POOL_GOALS)),$(BUILD)/formal_results/*.result) \
	  $(if $(filter coverage,$(POOL_GOALS)),$(COVERAGE_DATA))
	-@start=$$(date +%s); needed=; \
	[ -z "$(strip $(POOL_ORDER))" ] || needed=$$($(MAKE) -pq --no-print-directory $(POOL_ORDER) 2> /dev/null | awk -v jobs=" $(POOL_ORDER) " \
	  '/^[^#\t].*:/ && !/=/ { split($$0, rule, ":"); if (index(jobs, " " rule[1] " ")) print rule[2] }' | tr ' ' '\n' | sort -u); \
	[ -z "$$needed" ] || $(MAKE) --no-print-directory -k -j $(JOBS) $$needed; \
	[ -z "$(strip $(POOL_ORDER))" ] || $(MAKE) --no-print-directory -k -j $(JOBS) \
	  $$(for target in $$needed; do printf -- '-o %s ' $$target; done) $(POOL_ORDER) $(POOL_COVERAGE) VLT_SHARED=$(BUILD)/vlt; \
	status=$$?; echo "$(POOL_GOALS): $(words $(POOL_ORDER)) jobs in $$(( $$(date +%s) - start )) s"; \
	[ "$(KEEP_OBJ)" = 1 ] || rm -rf $(BUILD)/vlt; exit $$status

# Proofs: dv/<unit>/formal/NAME.sby, registered with FORMAL += NAME. A proof
# listed in dv/known_proof_failures.txt as formal_NAME is reported without
# failing. The proofs run in the pool beside the other jobs, and a proof that
# is not decided within FORMAL_TIMEOUT seconds fails. FORMAL_TIMEOUT_NAME,
# where set, takes its place for proof NAME. A proof file with tasks passes
# only when every task passes.
formal: pool
	@$(call require_tools,$(SBY))
	@[ -n "$(FORMAL)" ] || { echo "formal: no proof is registered"; exit 1; }
	@$(PYTHON) dv/summarize.py $(BUILD)/formal_results dv/known_proof_failures.txt $(addprefix formal_,$(FORMAL))

.PHONY: $(addprefix formal-,$(FORMAL))
$(addprefix formal-,$(FORMAL)): formal-%:
	@mkdir -p $(BUILD)/formal $(BUILD)/formal_results; rm -f $(BUILD)/formal_results/formal_$*.result; \
	file=$$(ls dv/*/formal/$*.sby 2>/dev/null | head -1); start=$$(date +%s); \
	if [ -n "$$file" ] && (cd $$(dirname $$file) && \
	     timeout $(or $(FORMAL_TIMEOUT_$*),$(FORMAL_TIMEOUT)) $(SBY) -f --prefix $(BUILD)/formal/$* $*.sby \
	       > $(BUILD)/formal/$*.log 2>&1) \
	   && status=$$(ls $(BUILD)/formal/$*/status $(BUILD)/formal/$*_*/status 2>/dev/null || true) \
	   && [ -n "$$status" ] && [ -z "$$(grep -L '^PASS' $$status)" ]; then result=PASS; else result=FAIL; fi; \
	echo $$result > $(BUILD)/formal_results/formal_$*.result; \
	echo "$$result $* in $$(( $$(date +%s) - start )) s (log $(patsubst $(ROOT)/%,%,$(BUILD))/formal/$*.log)"; \
	[ $$result = PASS ]

# Mutants: dv/mutants/mutants.tsv, each row run against a copy of the tree
mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --root $(ROOT) \
	  --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) --equivalent dv/mutants/equivalent.tsv
	@cd dv/mutants && EQY=$(EQY) SBY=$(SBY) $(PYTHON) prove_equivalent.py --table mutants.tsv --equivalent equivalent.tsv \
	  --root $(ROOT) --work $(BUILD)/equivalent

# Only locate every mutant row in the current tree and list the rows whose line moved
mutants-check:
	@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --root $(ROOT) --check

# Synthesis at the slow corner, and layout of the four-engine build
#
# The full-size top is synthesized and timed in one run. The units in
# SYNTH_TOP_KEEP stay modules and each is built once with its own ports, so
# that the engine is built once for its 32 instances and the large unique
# units are built apart. SYNTH_TOPS can name
# units instead, each then run alone and timed against the port budgets of
# its own layout. A run waits while another synthesis
# runs, uses at most FLOW_JOBS threads and stops past SYNTH_MEMORY_CAP_GB of
# virtual memory. Flop arrays above SYNTH_MEMORY_MAX_BITS stop synthesis,
# because they belong in macros. SYNTH_UNITS names the instances whose worst
# slack the summary lists. The four-engine build keeps the same units, and
# also writes them as modules for layout and the unit-by-unit equivalence.
# The full-size run peaked at 15.8 GB, so the cap leaves room on a 24 GiB
# machine with little else running.
FLOW_JOBS  := 4
SYNTH_TOPS := fnp_top
SYNTH_MEMORY_MAX_BITS := 4096
SYNTH_MEMORY_CAP_GB := 20
SYNTH_TOP_KEEP := fnp_csr fnp_cmd fnp_dma fnp_umem fnp_dnet fnp_ce fnp_rnet fnp_acc fnp_vpu
SYNTH_UNITS := u_csr u_cmd u_dma u_umem u_dnet_a u_dnet_b g_engine* u_rnet u_acc u_vpu
# Instance patterns whose worst slack a run of a unit alone lists, for example
# SYNTH_PATTERNS='g_lane*.u_lane.u_divsqrt' with SYNTH_TOPS=fnp_vpu
SYNTH_PATTERNS :=
SYNTH_LIST ?= $(ROOT)/$(TOP_F)
SYNTH_ENV = SYNTH_THREADS=$(FLOW_JOBS) SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) \
  SYNTH_MEMORY_CAP_GB=$(SYNTH_MEMORY_CAP_GB)
synth: check-filelists
	@$(call require_tools,$(SYNTH))
	@[ -n "$(TOP_SOURCE)$(TOP_LIST)" ] || { echo "synth: rtl/top/fnp_top.sv does not exist yet"; exit 1; }
	@status=0; for top in $(SYNTH_TOPS); do \
	  keep=; units="$(SYNTH_PATTERNS)"; [ $$top != fnp_top ] || { keep="$(SYNTH_TOP_KEEP)"; units="$(SYNTH_UNITS)"; }; \
	  SYNTH_KEEP="$$keep" SYNTH_KEEP_APART=1 SYNTH_UNITS="$$units" $(SYNTH_ENV) bash $(SYNTH_SCRIPT) $(ROOT) $(BUILD)/synth/$$top $$top \
	    $(SYNTH_LIST) || status=1; \
	done; exit $$status

# The four-engine build is laid out unit by unit, because in one
# hierarchical run it had reached only global placement after hours. Its
# netlist is split into the units of SYNTH_TOP_KEEP and the top's own cells
# (fnp_top_glue), and each is laid out flat in a run of its own from
# syn/config.mk and syn/fnp_top.sdc, PNR_PARALLEL runs side by side with
# PNR_CORES cores each. A unit with several instances (the engine, the
# distribution network) is laid out once. make pnr-unit-UNIT lays out one of
# them again from the netlist that the last make pnr-split wrote, so a
# changed unit can be re-laid alone after make synth-engines and make
# pnr-split.
#
# Each run passes only with every report present and clean at both corners,
# and with a minimum and a maximum delay on every port
# (scripts/check_layout_reports). make pnr checks every unit's reports again
# at the end and joins the routed units into one netlist for the equivalence
# check. PNR_LIST can name a copy of the file list, to lay out a tree that
# stood still. PNR_ENGINES and PNR_VPU_LANES are set at the top of this file.
PNR_PARAMS    := -G NUM_ENGINES=$(PNR_ENGINES) -G VPU_LANES=$(PNR_VPU_LANES)
PNR_LIST      ?= $(ROOT)/$(TOP_F)
PNR_CORNERS   := WC BC
PNR_SYNTH     := $(BUILD)/synth/engines$(PNR_ENGINES)
PNR_UNITS     := $(SYNTH_TOP_KEEP)
PNR_BLOCKS    := $(PNR_UNITS) fnp_top_glue
PNR_NETLISTS  := $(BUILD)/pnr/netlists
PNR_ROUTED    := $(BUILD)/pnr/fnp_top.routed.v
PNR_PARALLEL  ?= 2
PNR_CORES     ?= 2
# Largest first, so that the long runs overlap the short ones
PNR_ORDER     := fnp_vpu fnp_cmd fnp_ce fnp_rnet fnp_dma fnp_umem fnp_acc fnp_dnet fnp_csr fnp_top_glue

# The four-engine netlist, with the file list it was built from, which the
# equivalence check and the gate-level tests read
.PHONY: synth-engines eqcheck gate
synth-engines: check-filelists
	@$(call require_tools,$(SYNTH))
	@[ -n "$(TOP_SOURCE)$(TOP_LIST)" ] || { echo "synth: rtl/top/fnp_top.sv does not exist yet"; exit 1; }
	@[ -d "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME does not name the layout flow"; exit 1; }
	@rm -f $(PNR_SYNTH)/filelist.txt
	@SYNTH_KEEP="$(SYNTH_TOP_KEEP)" SYNTH_KEEP_APART=1 SYNTH_HIER_NETLIST=1 SYNTH_UNITS="$(SYNTH_UNITS)" \
	  $(SYNTH_ENV) bash $(SYNTH_SCRIPT) $(ROOT) $(PNR_SYNTH) fnp_top $(PNR_LIST) $(PNR_PARAMS)
	@echo $(abspath $(PNR_LIST)) > $(PNR_SYNTH)/filelist.txt

.PHONY: pnr pnr-split pnr-check pnr-join $(addprefix pnr-unit-,$(PNR_BLOCKS))
pnr: synth-engines
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-split && \
	$(MAKE) --no-print-directory -k -j $(PNR_PARALLEL) $(addprefix pnr-unit-,$(PNR_ORDER)); \
	$(MAKE) --no-print-directory pnr-check; status=$$?; \
	echo "pnr: layout of every unit in $$(( $$(date +%s) - start )) s"; exit $$status

# The units' netlists and the top's own cells, from the four-engine netlist
pnr-split:
	@[ -s $(PNR_SYNTH)/fnp_top.hier.v ] || { echo "pnr: no four-engine netlist, run make synth-engines"; exit 1; }
	@rm -rf $(PNR_NETLISTS)
	@$(PYTHON) scripts/split_netlist split $(PNR_SYNTH)/fnp_top.hier.v fnp_top $(PNR_NETLISTS) $(PNR_UNITS)

# One unit from the start of the flow. The flow's own logs give each step's
# time and peak memory. The flow runs its steps one after another, and a step
# that its rules leave implicit is not found when make runs them side by
# side, so the flow's make gets none of our flags.
$(addprefix pnr-unit-,$(PNR_BLOCKS)): pnr-unit-%:
	@$(call require_tools,$(ROUTER))
	@[ -s $(PNR_NETLISTS)/$*.v ] || { echo "pnr: no netlist of $*, run make pnr-split"; exit 1; }
	@rm -rf $(BUILD)/pnr/$*; mkdir -p $(BUILD)/pnr/$*
	@echo "pnr: $* started"; start=$$(date +%s); \
	MAKEFLAGS= $(MAKE) -j1 -C $(BUILD)/pnr/$* -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	  OPENROAD_EXE=$(ROUTER_EXE) FNP_ROOT=$(ROOT) FNP_UNIT=$* \
	  SYNTH_NETLIST_FILES=$(PNR_NETLISTS)/$*.v \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(BUILD)/pnr/$* > $(BUILD)/pnr/$*/flow.log 2>&1; status=$$?; \
	echo "$$(( $$(date +%s) - start ))" > $(BUILD)/pnr/$*/wall_seconds; \
	echo "pnr: $* flow ended with $$status after $$(( $$(date +%s) - start )) s (log $(patsubst $(ROOT)/%,%,$(BUILD))/pnr/$*/flow.log)"
	@$(PYTHON) scripts/check_layout_reports $(BUILD)/pnr --corners $(PNR_CORNERS) --units $*

# Every unit's reports, and the routed netlist of the whole build for the
# equivalence check
pnr-check:
	@$(PYTHON) scripts/check_layout_reports $(BUILD)/pnr --corners $(PNR_CORNERS) --units $(PNR_BLOCKS) \
	  > $(BUILD)/pnr/summary.txt; status=$$?; cat $(BUILD)/pnr/summary.txt; \
	$(MAKE) --no-print-directory pnr-join || status=1; exit $$status

# The routed units and top cells joined with the top module of synthesis
pnr-join:
	@rm -rf $(PNR_ROUTED) $(BUILD)/pnr/routed; mkdir -p $(BUILD)/pnr/routed
	@for block in $(PNR_BLOCKS); do \
	  netlist=$(BUILD)/pnr/$$block/results/asap7/$$block/base/6_final.v; \
	  [ -s "$$netlist" ] || { echo "pnr: no routed netlist of $$block"; exit 1; }; \
	  cp $$netlist $(BUILD)/pnr/routed/$$block.v; done
	@cp $(PNR_NETLISTS)/fnp_top_glue.cells $(BUILD)/pnr/routed/
	@$(PYTHON) scripts/split_netlist join $(PNR_SYNTH)/fnp_top.hier.v fnp_top $(BUILD)/pnr/routed $(PNR_ROUTED) \
	  $(PNR_UNITS)

# Equivalence of the routed netlist of make pnr with its RTL, unit by unit:
# the top level with every unit in EQ_UNITS as a black box, then each unit
# module of the netlist alone, EQ_PARALLEL jobs at a time. EQ_NETLIST=synth
# proves the synthesized netlist instead. The stages of synthesis guide the
# search, and a job without an answer within EQ_WALL_S seconds fails.
# EQ_ONLY names the jobs to run (unit modules, and fnp_top for the top
# level), all of them where it is empty.
EQ_UNITS    := fnp_csr fnp_cmd fnp_dma fnp_umem fnp_dnet fnp_ce fnp_rnet fnp_acc fnp_vpu
EQ_WALL_S   ?= 3600
EQ_RSS_GB   ?= 10
EQ_PARALLEL ?= 1
EQ_NETLIST  ?= routed
EQ_ONLY     ?=
# The vector unit's and the sequencer's jobs find no relation between the
# registers of the two designs from an arbitrary power-up state and end
# without an answer, so they are checked from a reset instead, which covers
# every run that starts with one. Their routed modules are proved through the
# synthesized netlist, which their jobs are then given as well.
EQ_RESET_UNITS := fnp_vpu fnp_cmd
EQ_NETLIST_FILE = $(if $(filter synth,$(EQ_NETLIST)),$(PNR_SYNTH)/fnp_top.hier.v,$(PNR_ROUTED))
EQ_SYNTH_FILE = $(if $(filter synth,$(EQ_NETLIST)),,$(PNR_SYNTH)/fnp_top.hier.v)
eqcheck:
	@$(call require_tools,$(SYNTH) $(EQCHECK))
	@list=$$(cat $(PNR_SYNTH)/filelist.txt 2>/dev/null); \
	[ -f "$$list" ] || { echo "eqcheck: no four-engine netlist with its file list, run make pnr"; exit 1; }; \
	[ -s $(EQ_NETLIST_FILE) ] || { echo "eqcheck: no netlist $(EQ_NETLIST_FILE), run make pnr"; exit 1; }; \
	[ ! $(PNR_SYNTH)/fnp_top.hier.v -nt $(EQ_NETLIST_FILE) ] || { echo "eqcheck: the routed netlist is older than synthesis"; exit 1; }; \
	EQCHECK_UNITS="$(EQ_UNITS)" EQCHECK_WALL_S=$(EQ_WALL_S) EQCHECK_RSS_GB=$(EQ_RSS_GB) EQCHECK_THREADS=$(FLOW_JOBS) \
	  EQCHECK_PARALLEL=$(EQ_PARALLEL) EQCHECK_ONLY="$(EQ_ONLY)" EQCHECK_RESET_UNITS="$(EQ_RESET_UNITS)" \
	  EQCHECK_SYNTH_NETLIST=$(EQ_SYNTH_FILE) bash $(EQCHECK_SCRIPT) $(ROOT) $(BUILD)/eqcheck/$(EQ_NETLIST) fnp_top $$list $(EQ_NETLIST_FILE) $(PNR_SYNTH)/stages \
	  $(PNR_PARAMS)

# One unit's routed netlist alone, after make pnr-unit-UNIT: the synthesized
# netlist with that unit's module taken from its layout
.PHONY: $(addprefix eqcheck-unit-,$(PNR_UNITS))
$(addprefix eqcheck-unit-,$(PNR_UNITS)): eqcheck-unit-%:
	@$(call require_tools,$(SYNTH) $(EQCHECK))
	@list=$$(cat $(PNR_SYNTH)/filelist.txt 2>/dev/null); \
	[ -f "$$list" ] || { echo "eqcheck: no four-engine netlist with its file list, run make pnr"; exit 1; }; \
	routed=$(BUILD)/pnr/$*/results/asap7/$*/base/6_final.v; \
	[ -s $$routed ] || { echo "eqcheck: no routed netlist of $*, run make pnr-unit-$*"; exit 1; }; \
	[ ! $(PNR_SYNTH)/fnp_top.hier.v -nt $$routed ] || { echo "eqcheck: the routed netlist is older than synthesis"; exit 1; }; \
	mkdir -p $(BUILD)/eqcheck/unit-$*; cat $(PNR_SYNTH)/fnp_top.hier.v $$routed > $(BUILD)/eqcheck/unit-$*.v; \
	EQCHECK_UNITS="$(EQ_UNITS)" EQCHECK_ONLY=$* EQCHECK_RESET_UNITS="$(EQ_RESET_UNITS)" EQCHECK_WALL_S=$(EQ_WALL_S) EQCHECK_RSS_GB=$(EQ_RSS_GB) \
	  EQCHECK_THREADS=$(FLOW_JOBS) EQCHECK_PARALLEL=1 EQCHECK_SYNTH_NETLIST=$(PNR_SYNTH)/fnp_top.hier.v \
	  bash $(EQCHECK_SCRIPT) $(ROOT) $(BUILD)/eqcheck/unit-$* fnp_top $$list $(BUILD)/eqcheck/unit-$*.v \
	  $(PNR_SYNTH)/stages $(PNR_PARAMS)

# Gate-level tests of the four-engine netlist (dv/gate), which is synthesized
# first where it is missing
gate:
	@$(call require_tools,$(SIM))
	@[ -s $(PNR_SYNTH)/fnp_top.v ] && [ -s $(PNR_SYNTH)/filelist.txt ] || $(MAKE) --no-print-directory synth-engines
	@mkdir -p $(BUILD)/results; rm -f $(foreach test,$(GATE_TESTS),$(BUILD)/results/$(test).result)
	-@$(MAKE) --no-print-directory -k -j $(GATE_JOBS) $(addprefix test-,$(GATE_TESTS))
	@$(PYTHON) dv/summarize.py $(BUILD)/results /dev/null $(GATE_TESTS)

clean:
	rm -rf $(BUILD)
