# ============================================================================
# tests.mk : ECG gating unit tests
# ============================================================================

ECG_DIR   := dv/unit/ecg
ECG_BUILD := $(BUILD)/ecg

TESTS += ecg_model_selftest

.PHONY: test-ecg_model_selftest
test-ecg_model_selftest:
	@$(RUN_TEST) ecg_model_selftest $(RESULTS) $(TEST_TIMEOUT) $(PYTHON) dv/model/ecg_selftest.py
