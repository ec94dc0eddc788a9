# ============================================================================
# tests.mk : reduce unit tests
# ============================================================================

RED_DIR   := $(BUILD)/red
RED_MODEL := dv/unit/red/red_model.py
RED_SRC   := $(shell cat rtl/red/files.f) dv/checkers/mbt_red_sva.sv dv/unit/red/tb_red.sv

TESTS += red_random red_helical red_b2b red_reset

.PHONY: test-red_random test-red_helical test-red_b2b test-red_reset

$(RED_DIR)/tb/Vtb_red: $(RED_SRC) rtl/include/mbt_defs.vh rtl/include/mbt_red_defs.vh \
    dv/unit/common/vec_stim.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_UNIT) --top-module tb_red -Idv/unit/common -Mdir $(@D) -o Vtb_red $(RED_SRC) \
	    >$(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

# red_run NAME SCENARIO
define red_run
	@mkdir -p $(RED_DIR)/$(1)
	@$(RUN_TEST) $(1) $(RESULTS) $(TEST_TIMEOUT) bash -c '$(PYTHON) $(RED_MODEL) $(2) \
	    --out $(RED_DIR)/$(1) && $(RED_DIR)/tb/Vtb_red $(VL_RUN) \
	    +stim=$(RED_DIR)/$(1)/stim.txt +expect=$(RED_DIR)/$(1)/expect.txt'
endef

test-red_random: $(RED_DIR)/tb/Vtb_red
	$(call red_run,red_random,random)

test-red_helical: $(RED_DIR)/tb/Vtb_red
	$(call red_run,red_helical,helical)

test-red_b2b: $(RED_DIR)/tb/Vtb_red
	$(call red_run,red_b2b,b2b)

test-red_reset: $(RED_DIR)/tb/Vtb_red
	$(call red_run,red_reset,reset)
