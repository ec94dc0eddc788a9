# ============================================================================
# tests.mk : limiter tests, shared limiter and checker testbench
# ============================================================================

LIM_BUILD := $(BUILD)/lim
LIMCHK_RTL := rtl/common/mbt_ram_sp.v $(shell cat rtl/lim/files.f rtl/chk/files.f)
LIMCHK_SVA := dv/checkers/mbt_heat_sva.sv dv/checkers/mbt_lim_sva.sv dv/checkers/mbt_chk_sva.sv
LIMCHK_TB  := dv/unit/lim/limchk_model_pkg.sv dv/unit/lim/tb_limchk.sv
LIMCHK_BIN := $(LIM_BUILD)/limchk/Vtb_limchk

TESTS += lim_caps lim_random lim_history

$(LIMCHK_BIN): $(LIMCHK_RTL) $(LIMCHK_SVA) $(LIMCHK_TB) dv/unit/lim/tb_limchk_tests.svh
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
