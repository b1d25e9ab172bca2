# fnp_dnet: routes, masks and hold entries in the simulator and in Verilator,
# and the route proof at 16 lanes

DNET_SEED := 1

TESTS += dnet_sim dnet_vlt dnet16_sim dnet16_vlt
FORMAL += dnet_route

.PHONY: test-dnet_sim test-dnet_vlt test-dnet16_sim test-dnet16_vlt

test-dnet_sim:
	$(call sim_test,dnet_sim,dv/dnet/tb_fnp_dnet.f,tb_fnp_dnet,$(DNET_SEED),)

test-dnet_vlt:
	$(call vlt_test,dnet_vlt,dv/dnet/tb_fnp_dnet.f,tb_fnp_dnet,$(DNET_SEED),)

test-dnet16_sim:
	$(call sim_test,dnet16_sim,dv/dnet/tb_fnp_dnet.f,tb_fnp_dnet,$(DNET_SEED),-GLANES=16)

test-dnet16_vlt:
	$(call vlt_test,dnet16_vlt,dv/dnet/tb_fnp_dnet.f,tb_fnp_dnet,$(DNET_SEED),-GLANES=16)
