# ============================================================================
# tests.mk : limiter tests, shared limiter and checker testbench
# ============================================================================

LIM_BUILD := $(BUILD)/lim
LIMCHK_RTL := rtl/common/mbt_ram_sp.v $(shell cat rtl/lim/files.f rtl/chk/files.f)
LIMCHK_SVA := dv/checkers/mbt_heat_sva.sv dv/checkers/mbt_lim_sva.sv dv/checkers/mbt_chk_sva.sv \
              dv/checkers/mbt_reset_sva.sv
LIMCHK_TB  := dv/unit/lim/limchk_model_pkg.sv dv/unit/lim/limchk_rules_pkg.sv \
              dv/unit/lim/limchk_safe_pkg.sv dv/unit/lim/tb_limchk.sv
LIMCHK_INC := dv/unit/lim/tb_limchk_tests.svh dv/unit/lim/tb_limchk_rule_tests.svh \
              dv/unit/lim/tb_limchk_safe_tests.svh dv/unit/lim/tb_limchk_safe_sweep_tests.svh
LIMCHK_BIN := $(LIM_BUILD)/limchk/Vtb_limchk

TESTS += lim_caps lim_random lim_history

$(LIMCHK_BIN): $(LIMCHK_RTL) $(LIMCHK_SVA) $(LIMCHK_TB) $(LIMCHK_INC)
	mkdir -p $(LIM_BUILD)/limchk
	$(VERILATOR) $(VL_UNIT) -Idv/unit/lim --Mdir $(LIM_BUILD)/limchk --top-module tb_limchk \
	  $(LIMCHK_RTL) $(LIMCHK_SVA) $(LIMCHK_TB) -o Vtb_limchk >$(LIM_BUILD)/limchk/build.log 2>&1

test-lim_caps: $(LIMCHK_BIN)
	$(RUN_TEST) lim_caps $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=caps

test-lim_random: $(LIMCHK_BIN)
	$(RUN_TEST) lim_random $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=random

test-lim_history: $(LIMCHK_BIN)
	$(RUN_TEST) lim_history $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=history

TESTS += lim_cool_coeff

test-lim_cool_coeff: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_coeff $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_coeff

TESTS += lim_cool_short_period

test-lim_cool_short_period: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_short_period $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_short_period

TESTS += lim_cool_in_flight

test-lim_cool_in_flight: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_in_flight $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_in_flight

# ----------------------------------------------------------------------------
# Cooling hold, expectations from the watchdog and cooling reference alone
# ----------------------------------------------------------------------------
TESTS += lim_cool_hold_edge lim_cool_static_writes lim_cool_drain_b2b
TESTS += lim_cool_period_equal lim_cool_period_below lim_cool_period_one lim_cool_period_zero
TESTS += lim_cool_period_due_cycle lim_cool_kcool_every5 lim_cool_random

test-lim_cool_hold_edge: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_hold_edge $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_hold_edge

test-lim_cool_static_writes: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_static_writes $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_static_writes

test-lim_cool_period_equal: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_period_equal $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_period_equal

test-lim_cool_period_below: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_period_below $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_period_below

test-lim_cool_period_one: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_period_one $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_period_one

test-lim_cool_period_zero: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_period_zero $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_period_zero

test-lim_cool_period_due_cycle: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_period_due_cycle $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_period_due_cycle

test-lim_cool_kcool_every5: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_kcool_every5 $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_kcool_every5

test-lim_cool_drain_b2b: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_drain_b2b $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_drain_b2b

test-lim_cool_random: $(LIMCHK_BIN)
	$(RUN_TEST) lim_cool_random $(RESULTS) $(TEST_TIMEOUT) $(LIMCHK_BIN) $(VL_RUN) +test=cool_random
