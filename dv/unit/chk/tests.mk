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

TESTS += chk_watchdog_busy

test-chk_watchdog_busy: $(CHK_BIN)
	$(RUN_TEST) chk_watchdog_busy $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=watchdog_busy

TESTS += chk_watchdog_bound chk_watchdog_clear_bound chk_watchdog_random

test-chk_watchdog_bound: $(CHK_BIN)
	$(RUN_TEST) chk_watchdog_bound $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=watchdog_bound

test-chk_watchdog_clear_bound: $(CHK_BIN)
	$(RUN_TEST) chk_watchdog_clear_bound $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=watchdog_clear_bound

test-chk_watchdog_random: $(CHK_BIN)
	$(RUN_TEST) chk_watchdog_random $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=watchdog_random

# ----------------------------------------------------------------------------
# Heat bound of the safe setpoint against the reference model
# ----------------------------------------------------------------------------
CHK_BUILD := $(BUILD)/chk
CHK_TB_PKG := dv/unit/lim/limchk_model_pkg.sv

TESTS += chk_bound

$(CHK_BUILD)/bound/Vtb_chk_bound: rtl/chk/mbt_chk_bound.v $(CHK_TB_PKG) dv/unit/chk/tb_chk_bound.sv
	mkdir -p $(CHK_BUILD)/bound
	$(VERILATOR) $(VL_UNIT) --Mdir $(CHK_BUILD)/bound --top-module tb_chk_bound \
	  rtl/chk/mbt_chk_bound.v $(CHK_TB_PKG) dv/unit/chk/tb_chk_bound.sv \
	  -o Vtb_chk_bound >$(CHK_BUILD)/bound/build.log 2>&1

test-chk_bound: $(CHK_BUILD)/bound/Vtb_chk_bound
	$(RUN_TEST) chk_bound $(RESULTS) $(TEST_TIMEOUT) $(CHK_BUILD)/bound/Vtb_chk_bound $(VL_RUN)

# ----------------------------------------------------------------------------
# Deliberate fault in a copy of the limiter's heat bound
# ----------------------------------------------------------------------------
# The copy is made in the build folder and scales the bound by 2^(s - 39)
# instead of 2^(s - 40), so the limiter lets commands above the heat limit
# through. The test passes when the checker catches them. The limiter's own
# assertions are left out of this build, because they would flag the fault.
CHK_FAULT_BUILD := $(CHK_BUILD)/bound_fault
CHK_FAULT_BOUND := $(CHK_FAULT_BUILD)/mbt_lim_bound.v
CHK_FAULT_RTL := rtl/common/mbt_ram_sp.v \
                 $(filter-out rtl/lim/mbt_lim_bound.v,$(shell cat rtl/lim/files.f)) \
                 $(CHK_FAULT_BOUND) $(shell cat rtl/chk/files.f)
CHK_FAULT_TB := $(CHK_TB_PKG) dv/unit/lim/limchk_rules_pkg.sv dv/unit/lim/limchk_safe_pkg.sv \
                dv/unit/lim/tb_limchk.sv dv/unit/lim/tb_limchk_tests.svh \
                dv/unit/lim/tb_limchk_rule_tests.svh dv/unit/lim/tb_limchk_safe_tests.svh \
                dv/unit/lim/tb_limchk_safe_sweep_tests.svh

TESTS += chk_bound_fault

$(CHK_FAULT_BOUND): rtl/lim/mbt_lim_bound.v
	mkdir -p $(@D)
	sed "s/= SHIFT_MAX\[MBT_LIM_SHIFT_W-1:0\] - mbt_reg_cfg_heat_shift;/= SHIFT_MAX[MBT_LIM_SHIFT_W-1:0] - 6'd1 - mbt_reg_cfg_heat_shift;/" $< > $@
	grep -q "= SHIFT_MAX\[MBT_LIM_SHIFT_W-1:0\] - 6'd1 - mbt_reg_cfg_heat_shift;" $@ || { rm -f $@; echo "FAIL fault not planted"; exit 1; }

$(CHK_FAULT_BUILD)/Vtb_limchk: $(CHK_FAULT_RTL) dv/checkers/mbt_heat_sva.sv dv/checkers/mbt_chk_sva.sv \
    dv/checkers/mbt_reset_sva.sv \
    $(CHK_FAULT_TB)
	mkdir -p $(CHK_FAULT_BUILD)
	$(VERILATOR) $(VL_UNIT) -Idv/unit/lim --Mdir $(CHK_FAULT_BUILD) --top-module tb_limchk \
	  $(CHK_FAULT_RTL) dv/checkers/mbt_heat_sva.sv dv/checkers/mbt_chk_sva.sv dv/checkers/mbt_reset_sva.sv \
	  $(CHK_TB_PKG) dv/unit/lim/limchk_rules_pkg.sv dv/unit/lim/limchk_safe_pkg.sv \
	  dv/unit/lim/tb_limchk.sv -o Vtb_limchk >$(CHK_FAULT_BUILD)/build.log 2>&1

test-chk_bound_fault: $(CHK_FAULT_BUILD)/Vtb_limchk
	$(RUN_TEST) chk_bound_fault $(RESULTS) $(TEST_TIMEOUT) $(CHK_FAULT_BUILD)/Vtb_limchk \
	  $(VL_RUN) +test=bound_fault

# ----------------------------------------------------------------------------
# Safe-state causes, clears and events against the safe-state reference
# ----------------------------------------------------------------------------
SAFE_TESTS := clear_race clear_after_fail two_causes in_safe disabled setpoint setpoint_entry
SAFE_TESTS += backward_edges events reset random sweep event_order dr17
SAFE_TESTS += fallback_commit

TESTS += $(addprefix chk_safe_,$(SAFE_TESTS))

$(addprefix test-chk_safe_,$(SAFE_TESTS)): test-chk_safe_%: $(CHK_BIN)
	$(RUN_TEST) chk_safe_$* $(RESULTS) $(TEST_TIMEOUT) $(CHK_BIN) $(VL_RUN) +test=safe_$*
