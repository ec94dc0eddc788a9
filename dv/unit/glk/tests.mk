# ============================================================================
# tests.mk : command link unit tests
# ============================================================================

GLK_TESTS   := deadline late unknown overflow backpressure safe readback crc latency commit
GLK_BUILD   := $(BUILD)/glk
GLK_SRC     := rtl/common/mbt_fifo.v rtl/common/mbt_ram_sp.v rtl/common/mbt_crc32_step.v \
               $(shell cat rtl/glk/files.f) dv/checkers/mbt_glk_sva.sv dv/checkers/mbt_reset_sva.sv \
               dv/unit/glk/glk_ref.sv dv/unit/glk/tb_glk.sv
GLK_SEED    := +verilator+seed+4711

TESTS += $(addprefix glk_,$(GLK_TESTS)) glk_minimal

$(GLK_BUILD)/rb1/Vtb_glk: $(GLK_SRC) rtl/include/mbt_defs.vh rtl/include/mbt_glk_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_UNIT) --top-module tb_glk -Mdir $(@D) -o Vtb_glk $(GLK_SRC) > $(@D)/build.log 2>&1

$(GLK_BUILD)/rb0/Vtb_glk: $(GLK_SRC) rtl/include/mbt_defs.vh rtl/include/mbt_glk_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_UNIT) --top-module tb_glk -GREADBACK_ON=0 -Mdir $(@D) -o Vtb_glk $(GLK_SRC) > $(@D)/build.log 2>&1

define GLK_TEST_RULE
.PHONY: test-glk_$(1)
test-glk_$(1): $(GLK_BUILD)/rb1/Vtb_glk
	@$(RUN_TEST) glk_$(1) $(RESULTS) $(TEST_TIMEOUT) bash -c \
	  "$(GLK_BUILD)/rb1/Vtb_glk $(VL_RUN) $(GLK_SEED) +test=$(1) +frames=$(GLK_BUILD)/$(1).frames && \
	   $(PYTHON) dv/unit/glk/check_frames.py $(GLK_BUILD)/$(1).frames"
endef
$(foreach t,$(GLK_TESTS),$(eval $(call GLK_TEST_RULE,$(t))))

# Minimal build: acks, resends and their events without the readback monitor
.PHONY: test-glk_minimal
test-glk_minimal: $(GLK_BUILD)/rb0/Vtb_glk
	@$(RUN_TEST) glk_minimal $(RESULTS) $(TEST_TIMEOUT) bash -c \
	  "$(GLK_BUILD)/rb0/Vtb_glk $(VL_RUN) $(GLK_SEED) +test=backpressure +frames=$(GLK_BUILD)/minimal.frames && \
	   $(PYTHON) dv/unit/glk/check_frames.py $(GLK_BUILD)/minimal.frames"
