# =============================================================================
# unit.mk
# Receiver model checks
# =============================================================================

TESTS += model model-buffered-asymptotic

MODEL_DIR    := dv/model
MODEL_BUILD  := $(BUILD)/model
MODEL_PYTHON ?= python3
MODEL_NUMPY  := $(MODEL_PYTHON) -c "import numpy" || \
  { echo "FAIL model ($(MODEL_PYTHON) with NumPy is required)"; exit 1; }

.PHONY: model-accuracy

test-model:
	@$(MODEL_NUMPY)
	@mkdir -p $(MODEL_BUILD)
	@$(MODEL_PYTHON) $(MODEL_DIR)/test_model.py --out $(MODEL_BUILD)

# The buffered build against (22) alone, a listed known issue
test-model-buffered-asymptotic:
	@$(MODEL_NUMPY)
	@mkdir -p $(MODEL_BUILD)
	@$(MODEL_PYTHON) $(MODEL_DIR)/test_model.py --buffered-asymptotic

# 200 packets at the accuracy-target settings, outside the test target
model-accuracy:
	@$(MODEL_NUMPY)
	@mkdir -p $(MODEL_BUILD)
	@$(MODEL_PYTHON) $(MODEL_DIR)/test_model.py --accuracy --out $(MODEL_BUILD)
