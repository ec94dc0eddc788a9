# ============================================================================
# tests.mk : register unit tests
# ============================================================================

REG_DIR   := dv/unit/reg
REG_BUILD := $(BUILD)/reg
REG_RTL   := rtl/common/mbt_fifo.v $(shell cat rtl/reg/files.f)
REG_SVA   := dv/checkers/mbt_reg_sva.sv
REG_DEPS  := $(REG_RTL) $(REG_SVA) $(REG_DIR)/tb_reg.sv rtl/include/mbt_defs.vh \
             rtl/include/mbt_reg_defs.vh rtl/include/mbt_ecg_defs.vh
REG_TB    := $(REG_BUILD)/obj_full/Vtb_reg
REG_TBMIN := $(REG_BUILD)/obj_min/Vtb_reg
REG_CASES := apb valid commit commit_heat events clear_events stats stats_pair stats_slot drain commit_margin event_flood \
             ecg_apb ecg_valid ecg_events ecg_stats
REG_MIN_CASES := ecg_apb ecg_valid ecg_events ecg_stats

TESTS += $(addprefix reg_,$(REG_CASES)) reg_apb_min $(addprefix reg_,$(addsuffix _min,$(REG_MIN_CASES)))

$(REG_TB): $(REG_DEPS)
	@mkdir -p $(REG_BUILD)
	$(VERILATOR) $(VL_UNIT) --top-module tb_reg -Mdir $(REG_BUILD)/obj_full -o Vtb_reg \
	  $(REG_RTL) $(REG_SVA) $(REG_DIR)/tb_reg.sv >$(REG_BUILD)/build_full.log 2>&1 || \
	  (cat $(REG_BUILD)/build_full.log; false)

$(REG_TBMIN): $(REG_DEPS)
	@mkdir -p $(REG_BUILD)
	$(VERILATOR) $(VL_UNIT) --top-module tb_reg -GFULL=0 -Mdir $(REG_BUILD)/obj_min -o Vtb_reg \
	  $(REG_RTL) $(REG_SVA) $(REG_DIR)/tb_reg.sv >$(REG_BUILD)/build_min.log 2>&1 || \
	  (cat $(REG_BUILD)/build_min.log; false)

define REG_CASE_RULE
.PHONY: test-reg_$(1)
test-reg_$(1): $(REG_TB)
	@$$(RUN_TEST) reg_$(1) $$(RESULTS) $$(TEST_TIMEOUT) $$(REG_TB) $$(VL_RUN) +test=$(1)
endef
$(foreach c,$(REG_CASES),$(eval $(call REG_CASE_RULE,$(c))))

.PHONY: test-reg_apb_min
test-reg_apb_min: $(REG_TBMIN)
	@$(RUN_TEST) reg_apb_min $(RESULTS) $(TEST_TIMEOUT) $(REG_TBMIN) $(VL_RUN) +test=apb

define REG_MIN_CASE_RULE
.PHONY: test-reg_$(1)_min
test-reg_$(1)_min: $(REG_TBMIN)
	@$$(RUN_TEST) reg_$(1)_min $$(RESULTS) $$(TEST_TIMEOUT) $$(REG_TBMIN) $$(VL_RUN) +test=$(1)
endef
$(foreach c,$(REG_MIN_CASES),$(eval $(call REG_MIN_CASE_RULE,$(c))))
