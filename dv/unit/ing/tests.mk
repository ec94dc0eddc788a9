# ============================================================================
# tests.mk : ingest unit tests
# ============================================================================

ING_DIR   := dv/unit/ing
ING_BUILD := $(BUILD)/ing
ING_RTL   := rtl/common/mbt_ram_sp.v rtl/common/mbt_crc32_step.v $(shell cat rtl/ing/files.f)
ING_SVA   := dv/checkers/mbt_ing_sva.sv
ING_TB    := $(ING_BUILD)/obj_ing/Vtb_ing
ING_CRCTB := $(ING_BUILD)/obj_crc/Vtb_crc
ING_CASES := crc full small bubbles framing badch reset table wrap spacing

TESTS += ing_crc_step $(addprefix ing_,$(ING_CASES))

$(ING_TB): $(ING_RTL) $(ING_SVA) $(ING_DIR)/tb_ing.sv rtl/include/mbt_defs.vh rtl/include/mbt_ing_defs.vh
	@mkdir -p $(ING_BUILD)
	$(VERILATOR) $(VL_UNIT) --top-module tb_ing -Mdir $(ING_BUILD)/obj_ing -o Vtb_ing \
	  $(ING_RTL) $(ING_SVA) $(ING_DIR)/tb_ing.sv >$(ING_BUILD)/build_ing.log 2>&1 || \
	  (cat $(ING_BUILD)/build_ing.log; false)

$(ING_CRCTB): rtl/common/mbt_crc32_step.v $(ING_DIR)/tb_crc.sv
	@mkdir -p $(ING_BUILD)
	$(VERILATOR) $(VL_UNIT) --top-module tb_crc -Mdir $(ING_BUILD)/obj_crc -o Vtb_crc \
	  rtl/common/mbt_crc32_step.v $(ING_DIR)/tb_crc.sv >$(ING_BUILD)/build_crc.log 2>&1 || \
	  (cat $(ING_BUILD)/build_crc.log; false)

.PHONY: test-ing_crc_step
test-ing_crc_step: $(ING_CRCTB)
	@$(RUN_TEST) ing_crc_step $(RESULTS) $(TEST_TIMEOUT) \
	  $(PYTHON) $(ING_DIR)/run_crc.py --work $(ING_BUILD)/crc_step -- $(ING_CRCTB) $(VL_RUN)

define ING_CASE_RULE
.PHONY: test-ing_$(1)
test-ing_$(1): $(ING_TB)
	@$$(RUN_TEST) ing_$(1) $$(RESULTS) $$(TEST_TIMEOUT) \
	  $$(PYTHON) $$(ING_DIR)/run_ing.py --case $(1) --work $$(ING_BUILD)/$(1) -- $$(ING_TB) $$(VL_RUN)
endef
$(foreach c,$(ING_CASES),$(eval $(call ING_CASE_RULE,$(c))))

# Outputs cleared by reset, without a reference model
ING_CLRTB := $(ING_BUILD)/obj_clear/Vtb_ing_clear
TESTS     += ing_clear

$(ING_CLRTB): $(ING_RTL) $(ING_SVA) $(ING_DIR)/tb_ing_clear.sv rtl/include/mbt_defs.vh rtl/include/mbt_ing_defs.vh
	@mkdir -p $(ING_BUILD)
	$(VERILATOR) $(VL_UNIT) --top-module tb_ing_clear -Mdir $(ING_BUILD)/obj_clear -o Vtb_ing_clear \
	  $(ING_RTL) $(ING_SVA) $(ING_DIR)/tb_ing_clear.sv >$(ING_BUILD)/build_clear.log 2>&1 || \
	  (cat $(ING_BUILD)/build_clear.log; false)

.PHONY: test-ing_clear
test-ing_clear: $(ING_CLRTB)
	@$(RUN_TEST) ing_clear $(RESULTS) $(TEST_TIMEOUT) $(ING_CLRTB) $(VL_RUN)
