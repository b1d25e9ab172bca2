# fnp_dma: generated cases in the simulator and in Verilator

DMA_BUILD := $(BUILD)/dma
DMA_SEED  := 1
DMA_TB_F  := dv/dma/tb_fnp_dma.f
DMA_GEN   := dv/dma/gen_dma_cases.py

# Test name, generator case and plusargs. Bandwidth runs once without
# backpressure against the targets and once with it against a lower floor.
DMA_TESTS := strided bandwidth bandwidth_stall abort reset errors fetch hold merge merge_errors \
             merge_abort merge_reset reset_one merge_reset_one abort_errors

dma_case_strided          := strided
dma_args_strided          := +interleave +check_bursts
dma_case_bandwidth        := bandwidth
dma_args_bandwidth        := +stall=0 +umem_stall=0 +fetch_stall=0 +min_load_bw=2800 +min_store_bw=3000 \
                             +check_bursts
dma_case_bandwidth_stall  := bandwidth
dma_args_bandwidth_stall  := +stall=20 +umem_stall=20 +min_load_bw=2200 +min_store_bw=2300 \
                             +check_bursts
dma_case_abort            := abort
dma_args_abort            := +mode=abort +interrupt_after=600 +umem_stall=5
dma_case_reset            := reset
dma_args_reset            := +mode=reset +interrupt_after=400
dma_case_errors           := errors
dma_args_errors           :=
dma_case_fetch            := fetch
dma_args_fetch            := +interleave
dma_case_hold             := hold
dma_args_hold             := +hold_every=17 +hold_cycles=1500 +slots_required=32 +check_bursts
dma_case_merge            := merge
dma_args_merge            := +interleave +check_bursts
dma_case_merge_errors     := merge_errors
dma_args_merge_errors     := +beat_resp +check_bursts
dma_case_merge_abort      := merge_abort
dma_args_merge_abort      := +mode=abort +interrupt_after=400 +umem_stall=5
dma_case_merge_reset      := merge_reset
dma_args_merge_reset      := +mode=reset +interrupt_after=300
dma_case_reset_one        := reset
dma_args_reset_one        := +mode=reset +interrupt_after=400 +reset_cycles=1
dma_case_merge_reset_one  := merge_reset
dma_args_merge_reset_one  := +mode=reset +interrupt_after=300 +reset_cycles=1
dma_case_abort_errors     := abort_errors
dma_args_abort_errors     := +mode=abort_error +beat_resp

TESTS += $(foreach t,$(DMA_TESTS),dma_$(t)_sim dma_$(t)_vlt)

.PHONY: $(foreach t,$(DMA_TESTS),test-dma_$(t)_sim test-dma_$(t)_vlt)

# Expected images come from the generator, written afresh on every run
define dma_test_rules
test-dma_$(1)_sim:
	@mkdir -p $(DMA_BUILD)/cases
	$(PYTHON) $(DMA_GEN) --test $(dma_case_$(1)) --seed $(DMA_SEED) --out $(DMA_BUILD)/cases/$(1)_sim
	$$(call sim_test,dma_$(1)_sim,$(DMA_TB_F),tb_fnp_dma,$(DMA_SEED),+cases=$(DMA_BUILD)/cases/$(1)_sim $(dma_args_$(1)))

test-dma_$(1)_vlt:
	@mkdir -p $(DMA_BUILD)/cases
	$(PYTHON) $(DMA_GEN) --test $(dma_case_$(1)) --seed $(DMA_SEED) --out $(DMA_BUILD)/cases/$(1)_vlt
	$$(call vlt_test,dma_$(1)_vlt,$(DMA_TB_F),tb_fnp_dma,$(DMA_SEED),+cases=$(DMA_BUILD)/cases/$(1)_vlt $(dma_args_$(1)))
endef

$(foreach t,$(DMA_TESTS),$(eval $(call dma_test_rules,$(t))))

# Read return, read IDs and RREADY of the read side (dv/dma/formal)
FORMAL += dma_read_return dma_read_ids
