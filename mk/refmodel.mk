# Reference model, py3gpp cross-check and top-level cases

MODEL_DIR := dv/model
CASES_DIR := $(BUILD)/cases
SUITE     ?= all

TEST_TARGETS += test-model

.PHONY: test-model cases fxloss

test-model:
	@mkdir -p $(RESULTS) $(BUILD)/model
	$(PYTHON) $(MODEL_DIR)/test_model.py --results $(RESULTS)/test-model.txt --build $(BUILD)/model

cases:
	$(PYTHON) $(MODEL_DIR)/gen_cases.py --out $(CASES_DIR) --suite $(SUITE)

# FXLOSS_ARGS can select another py3gpp algorithm, for example
# --algorithm "Normalized min-sum"
fxloss:
	$(PYTHON) $(MODEL_DIR)/fxloss.py --out $(BUILD)/fxloss $(FXLOSS_ARGS)
