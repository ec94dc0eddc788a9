# ============================================================================
# tests.mk : fit unit tests
# ============================================================================

FIT_DIR := $(BUILD)/fit
FIT_SRC := rtl/common/mbt_ram_sp.v rtl/common/mbt_fifo.v \
           rtl/ang/mbt_sincos_rom.v rtl/ang/mbt_sincos.v \
           $(shell cat rtl/fit/files.f) \
           dv/checkers/mbt_fit_sva.sv dv/unit/fit/tb_fit.sv
FIT_RUN := $(PYTHON) dv/unit/fit/run_fit.py

FIT_TESTS := lstsq sums opposite refonly reset correct usable
TESTS     += $(addprefix fit_,$(FIT_TESTS)) fit_noopp

.PHONY: $(addprefix test-fit_,$(FIT_TESTS)) test-fit_noopp

# testbench per build: opp1 default, opp0 without the opposite view
$(FIT_DIR)/opp%/Vtb_fit: $(FIT_SRC) rtl/include/mbt_defs.vh rtl/include/mbt_fit_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_UNIT) --top-module tb_fit -GOPPOSITE_ON=$* \
	    -Mdir $(@D) -o Vtb_fit $(FIT_SRC) >$(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(addprefix test-fit_,$(FIT_TESTS)): test-fit_%: $(FIT_DIR)/opp1/Vtb_fit
	@$(RUN_TEST) fit_$* $(RESULTS) $(TEST_TIMEOUT) $(FIT_RUN) $* $(FIT_DIR)/opp1/Vtb_fit \
	    $(FIT_DIR)/$* --plusargs "$(VL_RUN)"

test-fit_noopp: $(FIT_DIR)/opp0/Vtb_fit
	@$(RUN_TEST) fit_noopp $(RESULTS) $(TEST_TIMEOUT) $(FIT_RUN) noopp $(FIT_DIR)/opp0/Vtb_fit \
	    $(FIT_DIR)/noopp --plusargs "$(VL_RUN)" --opposite 0
