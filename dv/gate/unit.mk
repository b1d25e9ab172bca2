# Gate-level tests of the four-engine netlist, run by make gate and not by
# make test, because the netlist comes from synthesis (make pnr or make gate).
#
# gate_smoke runs a top-level smoke case on the netlist with the top-level
# testbench and its checks, from a random start of every flop as in the RTL
# runs, and gate_vector does the same with a model case of a VECTOR generated
# for the netlist's build. gate_reset starts the netlist from unknown values,
# holds reset and checks that every control output is known from then on.

GATE_BUILD       := $(BUILD)/gate
GATE_SEED        ?= 1
GATE_CASE        ?= smoke_dma
GATE_VECTOR_CASE ?= vector_beat_copy
GATE_TESTS       := gate_smoke gate_vector gate_reset
GATE_JOBS        ?= 1
GATE_SOURCES     := $(ROOT)/dv/gate/gate.f
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The netlist and the file list of the RTL it was built from, both left by
# the synthesis run of the four-engine build
GATE_SYNTH    = $(BUILD)/synth/engines$(PNR_ENGINES)
GATE_NETLIST  = $(GATE_SYNTH)/fnp_top.v
GATE_RTL_LIST = $(shell cat $(GATE_SYNTH)/filelist.txt 2>/dev/null)

# The netlist's module becomes fnp_top_netlist behind the stand-in top of
# dv/gate, and the package comes from the tree that the netlist was built from
.PHONY: gate-list
gate-list:
	@[ -s "$(GATE_NETLIST)" ] || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@[ -f "$(GATE_RTL_LIST)" ] || { echo "gate: $(GATE_SYNTH)/filelist.txt names no file list"; exit 1; }
	@[ -n "$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)" ] || \
	  { echo "gate: no cell models in the layout flow"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@sed -e '0,/^module fnp_top(/s//module fnp_top_netlist(/' $(GATE_NETLIST) > $(GATE_BUILD)/fnp_top_netlist.v
	@grep -q '^module fnp_top_netlist(' $(GATE_BUILD)/fnp_top_netlist.v || \
	  { echo "gate: the netlist has no module fnp_top"; exit 1; }
	@{ echo "$(dir $(GATE_RTL_LIST))common/fnp_pkg.sv"; echo "$(dir $(GATE_RTL_LIST))common/fnp_cycles_since_reset.sv"; \
	  echo "-F $(GATE_SOURCES)"; \
	  echo "$(GATE_BUILD)/fnp_top_netlist.v"; for model in $(GATE_CELL_MODELS); do echo $$model; done; \
	} > $(GATE_BUILD)/gate.f

.PHONY: $(addprefix test-,$(GATE_TESTS))
test-gate_smoke: gate-list
	@mkdir -p $(GATE_BUILD) $(BUILD)/results
	$(PYTHON) $(call top_generator,$(GATE_CASE)) $(GATE_CASE) $(GATE_BUILD)/$(GATE_CASE)
	$(call sim_test,gate_smoke,$(GATE_BUILD)/gate.f,tb_fnp_top,$(GATE_SEED),+case=$(GATE_BUILD)/$(GATE_CASE) \
	  -GNUM_ENGINES=$(PNR_ENGINES) -GVPU_LANES=$(PNR_VPU_LANES) $(SIM_GATE_ARGS) $(call sim_register_start,$(GATE_SEED)))

test-gate_vector: gate-list
	@mkdir -p $(GATE_BUILD) $(BUILD)/results
	$(PYTHON) dv/model/gen_case.py $(GATE_VECTOR_CASE) $(GATE_BUILD)/$(GATE_VECTOR_CASE) --engines $(PNR_ENGINES)
	$(call sim_test,gate_vector,$(GATE_BUILD)/gate.f,tb_fnp_top,$(GATE_SEED),+case=$(GATE_BUILD)/$(GATE_VECTOR_CASE) \
	  -GNUM_ENGINES=$(PNR_ENGINES) -GVPU_LANES=$(PNR_VPU_LANES) $(SIM_GATE_ARGS) $(call sim_register_start,$(GATE_SEED)))

test-gate_reset: gate-list
	@mkdir -p $(GATE_BUILD) $(BUILD)/results
	$(call sim_test,gate_reset,$(GATE_BUILD)/gate.f,tb_fnp_gate_reset,$(GATE_SEED),\
	  -GNUM_ENGINES=$(PNR_ENGINES) -GVPU_LANES=$(PNR_VPU_LANES) $(SIM_GATE_ARGS))
