# fnp_rnet: SoftFloat reductions at 8 and 16 lanes and at full size, for every
# legal (p, g), with PAIR sequences, unpaired updates between the halves and aborts

RNET_BUILD := $(BUILD)/rnet
RNET_SEED  := 3

# Simulation twin of the rnet_lanes proof, bound into every fnp_rnet
RNET_CHECKS := $(ROOT)/dv/rnet/fnp_rnet_lanes_check.sv $(ROOT)/dv/rnet/fnp_rnet_lanes_bind.sv

TESTS += rnet8_sim rnet8_vlt rnet16_sim rnet16_vlt rnet128_sim rnet128_vlt

.PHONY: rnet-cases test-rnet8_sim test-rnet8_vlt test-rnet16_sim test-rnet16_vlt test-rnet128_sim test-rnet128_vlt

rnet-cases:
	@mkdir -p $(RNET_BUILD)
	$(PYTHON) dv/rnet/gen_rnet_cases.py --out $(RNET_BUILD)/cases8.txt --lanes 8 --count 1000 --seed $(RNET_SEED)
	$(PYTHON) dv/rnet/gen_rnet_cases.py --out $(RNET_BUILD)/cases16.txt --lanes 16 --count 3000 --seed $(RNET_SEED)
	$(PYTHON) dv/rnet/gen_rnet_cases.py --out $(RNET_BUILD)/cases128.txt --lanes 128 --count 600 --seed $(RNET_SEED)

test-rnet8_sim: rnet-cases
	$(call sim_test,rnet8_sim,dv/rnet/tb_fnp_rnet.f,tb_fnp_rnet,$(RNET_SEED),$(RNET_CHECKS) -GLANES=8 +cases=$(RNET_BUILD)/cases8.txt)

test-rnet8_vlt: rnet-cases
	$(call vlt_test,rnet8_vlt,dv/rnet/tb_fnp_rnet.f,tb_fnp_rnet,$(RNET_SEED),$(RNET_CHECKS) -GLANES=8 +cases=$(RNET_BUILD)/cases8.txt)

test-rnet16_sim: rnet-cases
	$(call sim_test,rnet16_sim,dv/rnet/tb_fnp_rnet.f,tb_fnp_rnet,$(RNET_SEED),$(RNET_CHECKS) -GLANES=16 +cases=$(RNET_BUILD)/cases16.txt)

test-rnet16_vlt: rnet-cases
	$(call vlt_test,rnet16_vlt,dv/rnet/tb_fnp_rnet.f,tb_fnp_rnet,$(RNET_SEED),$(RNET_CHECKS) -GLANES=16 +cases=$(RNET_BUILD)/cases16.txt)

test-rnet128_sim: rnet-cases
	$(call sim_test,rnet128_sim,dv/rnet/tb_fnp_rnet.f,tb_fnp_rnet,$(RNET_SEED),$(RNET_CHECKS) -GLANES=128 +cases=$(RNET_BUILD)/cases128.txt)

test-rnet128_vlt: rnet-cases
	$(call vlt_test,rnet128_vlt,dv/rnet/tb_fnp_rnet.f,tb_fnp_rnet,$(RNET_SEED),$(RNET_CHECKS) -GLANES=128 +cases=$(RNET_BUILD)/cases128.txt)

# Proof that every partial-sum lane reaches exactly one output (16 lanes, every
# legal (p, g) and PAIR)
FORMAL += rnet_lanes
