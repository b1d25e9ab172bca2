# Tests of the common library, each run in the simulator and in Verilator

COMMON_TB_F := dv/common/tb.f

# $(call common_test,NAME,TOP,SEED,EXTRA,DUT) runs in both simulators and
# $(call common_sim_test,...) in the simulator alone, for variants that add
# no coverage. Every run starts the DUT from random register and memory values.
define common_sim_test
TESTS += common_$(1)_sim
.PHONY: test-common_$(1)_sim
test-common_$(1)_sim:
	$$(call sim_test,common_$(1)_sim,$(COMMON_TB_F),$(2),$(3),$(4) $$(call sim_random_state,$(3),$(5)))
endef

define common_test
TESTS += common_$(1)_sim common_$(1)_vlt
.PHONY: test-common_$(1)_sim test-common_$(1)_vlt
test-common_$(1)_sim:
	$$(call sim_test,common_$(1)_sim,$(COMMON_TB_F),$(2),$(3),$(4) $$(call sim_random_state,$(3),$(5)))
test-common_$(1)_vlt:
	$$(call vlt_test,common_$(1)_vlt,$(COMMON_TB_F),$(2),$(3),$(4))
endef

$(eval $(call common_sim_test,fifo_depth4,tb_fnp_fifo,1,-GDEPTH=4,fnp_fifo))
$(eval $(call common_test,fifo_depth5,tb_fnp_fifo,2,-GDEPTH=5 -GWIDTH=9,fnp_fifo))
$(eval $(call common_sim_test,fifo_depth1,tb_fnp_fifo,3,-GDEPTH=1,fnp_fifo))
$(eval $(call common_test,skid,tb_fnp_skid,4,,fnp_skid))
$(eval $(call common_test,rr_arb_n5,tb_fnp_rr_arb,5,-GN=5,fnp_rr_arb))
$(eval $(call common_sim_test,rr_arb_n32,tb_fnp_rr_arb,6,-GN=32,fnp_rr_arb))
$(eval $(call common_sim_test,rr_arb_n1,tb_fnp_rr_arb,7,-GN=1,fnp_rr_arb))

# Flop array, then macro tilings: 8 deep, 3 deep, narrow, and two columns
$(eval $(call common_test,ram_sp_flops,tb_fnp_ram_sp,8,-GWORDS=64 -GWIDTH=32,fnp_ram_sp))
$(eval $(call common_test,ram_sp_umem,tb_fnp_ram_sp,9,-GWORDS=2048 -GWIDTH=128,fnp_ram_sp))
$(eval $(call common_sim_test,ram_sp_odd,tb_fnp_ram_sp,10,-GWORDS=700 -GWIDTH=72,fnp_ram_sp))
$(eval $(call common_test,ram_sp_narrow,tb_fnp_ram_sp,11,-GWORDS=512 -GWIDTH=40,fnp_ram_sp))
$(eval $(call common_sim_test,ram_sp_wide,tb_fnp_ram_sp,12,-GWORDS=256 -GWIDTH=200,fnp_ram_sp))

# Flop array, the accumulation bank, shallow macros in two columns, and 3 deep
$(eval $(call common_test,ram_1r1w_flops,tb_fnp_ram_1r1w,13,-GWORDS=32 -GWIDTH=64,fnp_ram_1r1w))
$(eval $(call common_test,ram_1r1w_acc,tb_fnp_ram_1r1w,14,-GWORDS=512 -GWIDTH=256,fnp_ram_1r1w))
$(eval $(call common_test,ram_1r1w_shallow,tb_fnp_ram_1r1w,15,-GWORDS=100 -GWIDTH=80,fnp_ram_1r1w))
$(eval $(call common_sim_test,ram_1r1w_odd,tb_fnp_ram_1r1w,16,-GWORDS=300 -GWIDTH=64,fnp_ram_1r1w))

# Proofs of the FIFO and the arbiter (dv/common/formal)
FORMAL += fifo rr_arb
