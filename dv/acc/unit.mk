# fnp_acc: update streams at 8 and 16 lanes and at full size, with aborts

ACC_BUILD := $(BUILD)/acc
ACC_SEED  := 5

# Simulation twin of the acc_requests proof, bound into every fnp_acc
ACC_CHECKS := $(ROOT)/dv/acc/fnp_acc_requests_check.sv $(ROOT)/dv/acc/fnp_acc_requests_bind.sv

TESTS += acc8_sim acc8_vlt acc16_sim acc16_vlt acc16_slow_sim acc128_sim acc128_vlt

.PHONY: acc-cases test-acc8_sim test-acc8_vlt test-acc16_sim test-acc16_vlt test-acc16_slow_sim test-acc128_sim test-acc128_vlt

acc-cases:
	@mkdir -p $(ACC_BUILD)
	$(PYTHON) dv/acc/gen_acc_cases.py --out $(ACC_BUILD)/cases8.txt --lanes 8 --rows 16 --count 2000 --aborts 2 --seed $(ACC_SEED)
	$(PYTHON) dv/acc/gen_acc_cases.py --out $(ACC_BUILD)/cases16.txt --lanes 16 --rows 32 --count 6000 --aborts 4 --seed $(ACC_SEED)
	$(PYTHON) dv/acc/gen_acc_cases.py --out $(ACC_BUILD)/cases128.txt --lanes 128 --rows 512 --count 800 --aborts 2 --seed $(ACC_SEED)

ACC8_ARGS   := -GLANES=8 -GACC_ROWS=16 +cases=$(ACC_BUILD)/cases8.txt
ACC16_ARGS  := -GLANES=16 -GACC_ROWS=32 +cases=$(ACC_BUILD)/cases16.txt
ACC128_ARGS := -GLANES=128 -GACC_ROWS=512 +cases=$(ACC_BUILD)/cases128.txt

test-acc8_sim: acc-cases
	$(call sim_test,acc8_sim,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC8_ARGS))

test-acc8_vlt: acc-cases
	$(call vlt_test,acc8_vlt,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC8_ARGS))

test-acc16_sim: acc-cases
	$(call sim_test,acc16_sim,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC16_ARGS))

test-acc16_vlt: acc-cases
	$(call vlt_test,acc16_vlt,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC16_ARGS))

# A slow unified memory, so credits run out and the buffer fills
test-acc16_slow_sim: acc-cases
	$(call sim_test,acc16_slow_sim,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC16_ARGS) +ready=15)

test-acc128_sim: acc-cases
	$(call sim_test,acc128_sim,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC128_ARGS))

test-acc128_vlt: acc-cases
	$(call vlt_test,acc128_vlt,dv/acc/tb_fnp_acc.f,tb_fnp_acc,$(ACC_SEED),$(ACC_CHECKS) $(ACC128_ARGS))

# Proof that no accumulation request is lost or duplicated (16 lanes, bounded)
FORMAL += acc_requests
