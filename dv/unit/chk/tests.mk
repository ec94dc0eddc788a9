# ============================================================================
# tests.mk : checker tests on the shared limiter and checker testbench
# ============================================================================

# The binary and its rule come from dv/unit/lim/tests.mk.
CHK_BIN := $(BUILD)/lim/limchk/Vtb_limchk

TESTS += chk_safe chk_watchdog

test-chk_safe: $(CHK_BIN)
	$(RUN_TEST) chk_safe $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=safe

test-chk_watchdog: $(CHK_BIN)
	$(RUN_TEST) chk_watchdog $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=watchdog
