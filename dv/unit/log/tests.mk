# ============================================================================
# tests.mk : log unit tests
# ============================================================================

LOG_DIR   := $(BUILD)/log
LOG_MODEL := dv/unit/log/log_model.py
LOG_SRC   := $(shell cat rtl/log/files.f) dv/checkers/mbt_log_sva.sv dv/unit/log/tb_log.sv

TESTS += log_accuracy log_accuracy_min log_bhc log_stream log_stream_min

.PHONY: test-log_accuracy test-log_accuracy_min test-log_bhc test-log_stream test-log_stream_min

# testbench per build: 1 default, 0 minimum
$(LOG_DIR)/bhc%/Vtb_log: $(LOG_SRC) rtl/include/mbt_defs.vh rtl/include/mbt_log_defs.vh \
    dv/unit/common/vec_stim.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_UNIT) --top-module tb_log -Idv/unit/common -GBEAM_HARDENING_ON=$* \
	    -Mdir $(@D) -o Vtb_log $(LOG_SRC) >$(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

# log_run NAME SCENARIO BUILD
define log_run
	@mkdir -p $(LOG_DIR)/$(1)
	@$(RUN_TEST) $(1) $(RESULTS) $(TEST_TIMEOUT) bash -c '$(PYTHON) $(LOG_MODEL) $(2) \
	    --bhc $(3) --out $(LOG_DIR)/$(1) && $(LOG_DIR)/bhc$(3)/Vtb_log $(VL_RUN) \
	    +stim=$(LOG_DIR)/$(1)/stim.txt +expect=$(LOG_DIR)/$(1)/expect.txt'
endef

test-log_accuracy: $(LOG_DIR)/bhc1/Vtb_log
	$(call log_run,log_accuracy,accuracy,1)

test-log_accuracy_min: $(LOG_DIR)/bhc0/Vtb_log
	$(call log_run,log_accuracy_min,accuracy,0)

test-log_bhc: $(LOG_DIR)/bhc1/Vtb_log
	$(call log_run,log_bhc,bhc,1)

test-log_stream: $(LOG_DIR)/bhc1/Vtb_log
	$(call log_run,log_stream,stream,1)

test-log_stream_min: $(LOG_DIR)/bhc0/Vtb_log
	$(call log_run,log_stream_min,stream,0)
