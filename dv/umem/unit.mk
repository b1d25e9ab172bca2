# fnp_umem: every port against a reference memory, the bounded wait, the
# stride sweep, and the request proof with two banks

UMEM_SEED := 1
UMEM_SHORT := -GRANDOM_CYCLES=100 -GLOAD_CYCLES=100

TESTS += umem_sim umem_vlt umem4_sim umem4_vlt umem_offset_sim umem_latency_sim
FORMAL += umem_requests

.PHONY: test-umem_sim test-umem_vlt test-umem4_sim test-umem4_vlt test-umem_offset_sim \
        test-umem_latency_sim umem-hash umem-stream

test-umem_sim:
	$(call sim_test,umem_sim,dv/umem/tb_fnp_umem.f,tb_fnp_umem,$(UMEM_SEED),)

test-umem_vlt:
	$(call vlt_test,umem_vlt,dv/umem/tb_fnp_umem.f,tb_fnp_umem,$(UMEM_SEED),)

# Layout build: four banks, two-word blocks
test-umem4_sim:
	$(call sim_test,umem4_sim,dv/umem/tb_fnp_umem.f,tb_fnp_umem,$(UMEM_SEED),-GNUM_BANKS=4)

test-umem4_vlt:
	$(call vlt_test,umem4_vlt,dv/umem/tb_fnp_umem.f,tb_fnp_umem,$(UMEM_SEED),-GNUM_BANKS=4)

# Stride sweep with operand B three words past a row boundary. The testbench
# leaves the sweep's stall figure to dv/umem/sweep_check.py, which writes MISS
# with the cases above the target where every data check passed.
test-umem_offset_sim:
	-$(call sim_test,umem_offset_sim,dv/umem/tb_fnp_umem.f,tb_fnp_umem,$(UMEM_SEED),$(UMEM_SHORT) +sweep_b_offset=3 +sweep_unjudged)
	@$(PYTHON) dv/umem/sweep_check.py umem_offset_sim --log $(BUILD)/test/umem_offset_sim/sim.log \
	  --result $(BUILD)/results/umem_offset_sim.result --fail-pattern '$(SIM_FAIL_PATTERN)'

# Request-to-data latency of an idle memory against the package constant
test-umem_latency_sim:
	$(call sim_test,umem_latency_sim,dv/umem/tb_fnp_umem.f,tb_fnp_umem,$(UMEM_SEED),-GNUM_BANKS=4 $(UMEM_SHORT) +no_sweep +check_latency +min_words=500)

# Bank-map matrix search, printed with its sweep
umem-hash:
	@mkdir -p $(BUILD)/umem
	$(PYTHON) dv/umem/choose_hash.py > $(BUILD)/umem/choose_hash.txt

# Cycle model of the fetch path, the design against the alternatives it was
# chosen over, with the top-level stride pattern and the unit sweep
UMEM_STREAM := $(PYTHON) dv/umem/stream_model.py
UMEM_STREAM_VARIANTS := "--order rr --lanes 0 --reuse 0" "--order age --lanes 0 --reuse 0" \
  "--order age --lanes 1" "--order age --lanes 2 --reuse 0" "--order age --lanes 2" \
  "--order age --lanes 3" "--order age --lane-bit 0" "--order age --late-lanes 1" \
  "--order age --lanes 2 --credits 32"

umem-stream:
	@mkdir -p $(BUILD)/umem
	@for variant in $(UMEM_STREAM_VARIANTS); do echo "variant: $$variant"; $(UMEM_STREAM) $$variant; done \
	  > $(BUILD)/umem/stream_top.txt
	@for variant in "--offset 0" "--offset 3" "--offset 3 --queue 32" "--offset 3 --lanes 3"; do \
	  echo "variant: $$variant"; $(UMEM_STREAM) --pattern unit --strides 31,32,33,62,63,64 $$variant; done \
	  > $(BUILD)/umem/stream_unit.txt
	@grep -E '^(variant|total)' $(BUILD)/umem/stream_top.txt $(BUILD)/umem/stream_unit.txt
