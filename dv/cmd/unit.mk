# fnp_cmd: directed scenarios and model-checked loop nests, in the simulator and in Verilator

CMD_BUILD := $(BUILD)/cmd
CMD_TB    := dv/cmd/tb_fnp_cmd.f
CMD_SEEDS := 1 2 3

# Scenarios that need no case file, and those that also run in Verilator for coverage
CMD_DIRECTED := order full wrap empty illegal dma_error fetch_error barrier codes retail stall \
                vector_nan vector_abort stop_clear compare_retire abort_fetch clear_beat idle_start
CMD_VLT      := order fetch_error barrier codes retail vector_nan vector_abort stop_clear \
                compare_retire abort_fetch clear_beat idle_start

CMD_TESTS := $(foreach seed,$(CMD_SEEDS),cmd_steps_$(seed)_sim cmd_steps_late_$(seed)_sim) \
             cmd_steps_small_sim cmd_abort_sim cmd_dense_os_sim cmd_dense_ws_sim \
             cmd_gapless_os_sim cmd_gapless_ws_sim cmd_fields_sim cmd_fields_small_sim \
             cmd_b2b_ws_sim cmd_b2b_is_sim cmd_preload_order_sim cmd_steps_mode_sim \
             cmd_preload_cross_sim cmd_abort_preload_sim \
             cmd_b2b_ws_vlt cmd_steps_mode_vlt \
             cmd_row_overlap_sim cmd_row_overlap_vlt cmd_row_overlap_small_sim cmd_row_overlap_small_vlt \
             $(addprefix cmd_,$(addsuffix _sim,$(CMD_DIRECTED))) \
             cmd_steps_1_vlt cmd_steps_small_vlt cmd_abort_vlt \
             $(foreach seed,$(CMD_SEEDS),cmd_vector_$(seed)_sim) cmd_vector_order_sim \
             cmd_vector_small_sim cmd_vector_1_vlt cmd_vector_order_vlt \
             $(addprefix cmd_,$(addsuffix _vlt,$(CMD_VLT)))

TESTS += $(CMD_TESTS)

.PHONY: cmd-cases $(addprefix test-,$(CMD_TESTS))

# Expected steps come from the Python model, written afresh on every run
cmd-cases:
	@mkdir -p $(CMD_BUILD)
	@for seed in $(CMD_SEEDS); do \
	  $(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/steps_$$seed.txt --seed $$seed || exit 1; \
	done
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/steps_small.txt --seed 7 --lanes 16
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/dense_os.txt --seed 5 --dense --mode 0
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/dense_ws.txt --seed 6 --dense --mode 1
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/gapless_os.txt --seed 8 --dense --mode 0 --aligned
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/gapless_ws.txt --seed 9 --dense --mode 1 --aligned
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/fields.txt --fields
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/fields_small.txt --fields --lanes 16
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/b2b_ws.txt --stationary b2b --mode 1
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/b2b_is.txt --stationary b2b --mode 2
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/modes.txt --stationary modes
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/cross.txt --stationary cross
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/overlap.txt --overlap
	$(PYTHON) dv/cmd/step_model.py --out $(CMD_BUILD)/overlap_small.txt --overlap --lanes 16

define cmd_steps_rules
test-cmd_steps_$(1)_sim: cmd-cases
	$$(call sim_test,cmd_steps_$(1)_sim,$(CMD_TB),tb_fnp_cmd,$(1),+test=steps +cases=$(CMD_BUILD)/steps_$(1).txt)

test-cmd_steps_late_$(1)_sim: cmd-cases
	$$(call sim_test,cmd_steps_late_$(1)_sim,$(CMD_TB),tb_fnp_cmd,$(1),+test=steps +late +cases=$(CMD_BUILD)/steps_$(1).txt)
endef

$(foreach seed,$(CMD_SEEDS),$(eval $(call cmd_steps_rules,$(seed))))

test-cmd_steps_1_vlt: cmd-cases
	$(call vlt_test,cmd_steps_1_vlt,$(CMD_TB),tb_fnp_cmd,1,+test=steps +late +cases=$(CMD_BUILD)/steps_1.txt)

# Layout build, four engines
test-cmd_steps_small_sim: cmd-cases
	$(call sim_test,cmd_steps_small_sim,$(CMD_TB),tb_fnp_cmd,7,-GNUM_ENGINES=4 +test=steps +late +cases=$(CMD_BUILD)/steps_small.txt)

test-cmd_steps_small_vlt: cmd-cases
	$(call vlt_test,cmd_steps_small_vlt,$(CMD_TB),tb_fnp_cmd,7,-GNUM_ENGINES=4 +test=steps +cases=$(CMD_BUILD)/steps_small.txt)

# Back-to-back contractions in one mode must issue nearly every cycle
test-cmd_dense_os_sim: cmd-cases
	$(call sim_test,cmd_dense_os_sim,$(CMD_TB),tb_fnp_cmd,5,+test=steps +min_rate=95 +cases=$(CMD_BUILD)/dense_os.txt)

test-cmd_dense_ws_sim: cmd-cases
	$(call sim_test,cmd_dense_ws_sim,$(CMD_TB),tb_fnp_cmd,6,+test=steps +min_rate=95 +cases=$(CMD_BUILD)/dense_ws.txt)

# Consecutive contractions whose first step may follow the previous last step
test-cmd_gapless_os_sim: cmd-cases
	$(call sim_test,cmd_gapless_os_sim,$(CMD_TB),tb_fnp_cmd,8,+test=steps +steady +max_boundary_gaps=0 +cases=$(CMD_BUILD)/gapless_os.txt)

test-cmd_gapless_ws_sim: cmd-cases
	$(call sim_test,cmd_gapless_ws_sim,$(CMD_TB),tb_fnp_cmd,9,+test=steps +steady +max_boundary_gaps=0 +cases=$(CMD_BUILD)/gapless_ws.txt)

# Preload and compute pairs on slots 0 and 1 and slots 2 and 3 in turn. After
# the first pair every preload step runs beside a compute step, and compute
# steps issue in every cycle.
CMD_B2B_ARGS := +test=steps +steady +max_boundary_gaps=0 +min_rate=100 +max_alone=8

test-cmd_b2b_ws_sim: cmd-cases
	$(call sim_test,cmd_b2b_ws_sim,$(CMD_TB),tb_fnp_cmd,3,$(CMD_B2B_ARGS) +cases=$(CMD_BUILD)/b2b_ws.txt)

test-cmd_b2b_is_sim: cmd-cases
	$(call sim_test,cmd_b2b_is_sim,$(CMD_TB),tb_fnp_cmd,4,$(CMD_B2B_ARGS) +cases=$(CMD_BUILD)/b2b_is.txt)

test-cmd_b2b_ws_vlt: cmd-cases
	$(call vlt_test,cmd_b2b_ws_vlt,$(CMD_TB),tb_fnp_cmd,3,$(CMD_B2B_ARGS) +cases=$(CMD_BUILD)/b2b_ws.txt)

# The same pairs with late blocks, so that a compute command may wait with no
# step in flight while the preload of its slots waits for it
test-cmd_preload_order_sim: cmd-cases
	$(call sim_test,cmd_preload_order_sim,$(CMD_TB),tb_fnp_cmd,5,+test=steps +late +cases=$(CMD_BUILD)/b2b_ws.txt)

# Preloads into the slots of the compute command before them, in the other
# mode, with blocks that arrive at once
test-cmd_preload_cross_sim: cmd-cases
	$(call sim_test,cmd_preload_cross_sim,$(CMD_TB),tb_fnp_cmd,7,+test=steps +steady +cases=$(CMD_BUILD)/cross.txt)

# OS, WS, IS and OS compute with the preloads ahead, each boundary at the
# idle cycles of the specification
test-cmd_steps_mode_sim: cmd-cases
	$(call sim_test,cmd_steps_mode_sim,$(CMD_TB),tb_fnp_cmd,6,+test=steps +steady +cases=$(CMD_BUILD)/modes.txt)

test-cmd_steps_mode_vlt: cmd-cases
	$(call vlt_test,cmd_steps_mode_vlt,$(CMD_TB),tb_fnp_cmd,6,+test=steps +steady +cases=$(CMD_BUILD)/modes.txt)

# OS tiles that update rows of the tile before, so the issue stage must hold
# each tile until the rows it shares are ACC_UPDATE_GAP cycles apart
test-cmd_row_overlap_sim: cmd-cases
	$(call sim_test,cmd_row_overlap_sim,$(CMD_TB),tb_fnp_cmd,4,+test=steps +steady +cases=$(CMD_BUILD)/overlap.txt)

test-cmd_row_overlap_vlt: cmd-cases
	$(call vlt_test,cmd_row_overlap_vlt,$(CMD_TB),tb_fnp_cmd,4,+test=steps +steady +cases=$(CMD_BUILD)/overlap.txt)

test-cmd_row_overlap_small_sim: cmd-cases
	$(call sim_test,cmd_row_overlap_small_sim,$(CMD_TB),tb_fnp_cmd,5,-GNUM_ENGINES=4 +test=steps +steady +cases=$(CMD_BUILD)/overlap_small.txt)

test-cmd_row_overlap_small_vlt: cmd-cases
	$(call vlt_test,cmd_row_overlap_small_vlt,$(CMD_TB),tb_fnp_cmd,5,-GNUM_ENGINES=4 +test=steps +steady +cases=$(CMD_BUILD)/overlap_small.txt)

# One directed CONTRACT per field rule, at the full and the layout size
test-cmd_fields_sim: cmd-cases
	$(call sim_test,cmd_fields_sim,$(CMD_TB),tb_fnp_cmd,1,+test=fields +cases=$(CMD_BUILD)/fields.txt)

test-cmd_fields_small_sim: cmd-cases
	$(call sim_test,cmd_fields_small_sim,$(CMD_TB),tb_fnp_cmd,2,-GNUM_ENGINES=4 +test=fields +cases=$(CMD_BUILD)/fields_small.txt)

# VECTOR decode, illegal codes and regions, and its ordering against other commands
.PHONY: cmd-vector-cases
cmd-vector-cases:
	@mkdir -p $(CMD_BUILD)
	@for seed in $(CMD_SEEDS); do \
	  $(PYTHON) dv/cmd/vector_model.py --out $(CMD_BUILD)/vector_$$seed.txt --seed $$seed || exit 1; \
	done
	$(PYTHON) dv/cmd/vector_model.py --out $(CMD_BUILD)/vector_order.txt --scenario order

define cmd_vector_rules
test-cmd_vector_$(1)_sim: cmd-vector-cases
	$$(call sim_test,cmd_vector_$(1)_sim,$(CMD_TB),tb_fnp_cmd,$(1),+test=vector +cases=$(CMD_BUILD)/vector_$(1).txt)
endef

$(foreach seed,$(CMD_SEEDS),$(eval $(call cmd_vector_rules,$(seed))))

test-cmd_vector_1_vlt: cmd-vector-cases
	$(call vlt_test,cmd_vector_1_vlt,$(CMD_TB),tb_fnp_cmd,1,+test=vector +cases=$(CMD_BUILD)/vector_1.txt)

test-cmd_vector_small_sim: cmd-vector-cases
	$(call sim_test,cmd_vector_small_sim,$(CMD_TB),tb_fnp_cmd,2,-GNUM_ENGINES=4 +test=vector +cases=$(CMD_BUILD)/vector_2.txt)

test-cmd_vector_order_sim: cmd-vector-cases
	$(call sim_test,cmd_vector_order_sim,$(CMD_TB),tb_fnp_cmd,1,+test=vector +cases=$(CMD_BUILD)/vector_order.txt)

test-cmd_vector_order_vlt: cmd-vector-cases
	$(call vlt_test,cmd_vector_order_vlt,$(CMD_TB),tb_fnp_cmd,2,+test=vector +cases=$(CMD_BUILD)/vector_order.txt)

test-cmd_abort_sim: cmd-cases
	$(call sim_test,cmd_abort_sim,$(CMD_TB),tb_fnp_cmd,1,+test=abort +cases=$(CMD_BUILD)/steps_1.txt)

# Abort with a compute command and a preload in flight, then the same
# preloads and compute commands again
test-cmd_abort_preload_sim: cmd-cases
	$(call sim_test,cmd_abort_preload_sim,$(CMD_TB),tb_fnp_cmd,8,+test=abort +rerun +abort_at=150 +cases=$(CMD_BUILD)/b2b_ws.txt)

test-cmd_abort_vlt: cmd-cases
	$(call vlt_test,cmd_abort_vlt,$(CMD_TB),tb_fnp_cmd,2,+test=abort +cases=$(CMD_BUILD)/steps_2.txt)

define cmd_directed_rules
test-cmd_$(1)_sim:
	$$(call sim_test,cmd_$(1)_sim,$(CMD_TB),tb_fnp_cmd,1,+test=$(1))

test-cmd_$(1)_vlt:
	$$(call vlt_test,cmd_$(1)_vlt,$(CMD_TB),tb_fnp_cmd,2,+test=$(1))
endef

$(foreach test,$(CMD_DIRECTED),$(eval $(call cmd_directed_rules,$(test))))

# Lint of the unit at the full and the layout size
.PHONY: lint-cmd
lint-cmd:
	$(call lint_verilator,dv/cmd/fnp_cmd_lint.f,fnp_cmd,)
	$(call lint_verilator,dv/cmd/fnp_cmd_lint.f,fnp_cmd,-GNUM_ENGINES=4)
	$(call lint_slang,dv/cmd/fnp_cmd_lint.f,fnp_cmd,)
	$(call lint_slang,dv/cmd/fnp_cmd_lint.f,fnp_cmd,-GNUM_ENGINES=4)
