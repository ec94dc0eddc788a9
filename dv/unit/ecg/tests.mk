# ============================================================================
# tests.mk : ECG gating unit tests
# ============================================================================

ECG_DIR   := dv/unit/ecg
ECG_BUILD := $(BUILD)/ecg
ECG_RTL   := $(filter rtl/common/%.v,$(shell cat $(RTL_F))) $(shell cat rtl/ecg/files.f)
ECG_SVA   := dv/checkers/mbt_ecg_sva.sv dv/checkers/mbt_ecg_cov.sv
ECG_TB    := $(ECG_BUILD)/obj/Vtb_ecg
ECG_CASES := rate40 rate75 rate120 rate180 states dr20 refract loss trigger_high enable \
             reset commit m1 m2 m4 m8 phase weight queue reaction random1 random2 random3

TESTS += ecg_model_selftest $(addprefix ecg_,$(ECG_CASES))

$(ECG_TB): $(ECG_RTL) $(ECG_SVA) $(ECG_DIR)/tb_ecg.sv rtl/include/mbt_defs.vh rtl/include/mbt_ecg_defs.vh
	@mkdir -p $(ECG_BUILD)
	$(VERILATOR) $(VL_UNIT) --top-module tb_ecg -Mdir $(ECG_BUILD)/obj -o Vtb_ecg \
	  $(ECG_RTL) $(ECG_SVA) $(ECG_DIR)/tb_ecg.sv >$(ECG_BUILD)/build.log 2>&1 || \
	  (cat $(ECG_BUILD)/build.log; false)

.PHONY: test-ecg_model_selftest
test-ecg_model_selftest:
	@$(RUN_TEST) ecg_model_selftest $(RESULTS) $(TEST_TIMEOUT) $(PYTHON) dv/model/ecg_selftest.py

define ECG_CASE_RULE
.PHONY: test-ecg_$(1)
test-ecg_$(1): $(ECG_TB)
	@$$(RUN_TEST) ecg_$(1) $$(RESULTS) $$(TEST_TIMEOUT) \
	  $$(PYTHON) $$(ECG_DIR)/run_ecg.py --case $(1) --work $$(ECG_BUILD)/$(1) -- $$(ECG_TB) $$(VL_RUN)
endef
$(foreach c,$(ECG_CASES),$(eval $(call ECG_CASE_RULE,$(c))))
