# Reference model self-test and the case generator that top-level tests call

MODEL_DIR   := $(ROOT)/dv/model
MODEL_BUILD := $(BUILD)/model
GEN_CASE    := $(PYTHON) $(MODEL_DIR)/gen_case.py

TESTS += model_selftest

.PHONY: model-selftest test-model_selftest

model-selftest:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_DIR) && $(PYTHON) selftest.py

test-model_selftest:
	@mkdir -p $(MODEL_BUILD) $(BUILD)/results
	@cd $(MODEL_DIR) && $(PYTHON) selftest.py > $(MODEL_BUILD)/selftest.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo $$result > $(BUILD)/results/model_selftest.result; \
	echo "$$result model_selftest (log build/model/selftest.log)"; [ $$result = PASS ]
