# =============================================================================
# model.mk : transaction-level model checks
# =============================================================================
MODEL_DIR := dv/model
MODEL_SRC := $(wildcard $(MODEL_DIR)/*.py $(MODEL_DIR)/jcsmodel/*.py)

TESTS += model_selfcheck
run-model_selfcheck: $(MODEL_SRC)
	@scripts/run_test model_selfcheck $(PYTHON) $(MODEL_DIR)/selfcheck.py

TESTS += model_loopback
run-model_loopback: $(MODEL_SRC)
	@scripts/run_test model_loopback $(PYTHON) $(MODEL_DIR)/loopback.py
