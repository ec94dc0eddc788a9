# ============================================================================
# tests.mk : top-level tests of both builds and the model self-test
# ============================================================================

TOP_CASES    := axial helical large errors ring_wrap lookahead_wrap ack_deadline \
                safe_backward safe_watchdog safe_readback safe_ack safe_overflow \
                safe_queue watchdog_idle halt_timeout reset_traffic enable_disable \
                commit commit_budget dr1_budget dr6_readback dr7_heat heat_cooling \
                dr8_slew disable_drain zref_bad_view apb_map random1 random2 random3 \
                prediction prediction16 prediction32
TOP_CASES    += stats_axial stats_errors stats_acks stats_caps stats_dr12 stats_dr13 \
                stats_dr14 stats_reset stats_saturate stats_edges stats_helical
TOP_BUILDS   := default minimum
TOP_CASES    += dr11_opposite opposite_random1 opposite_random2 opposite_limits
TOP_CASES    += halt_disable drain_heat commit_heat commit_heat_pass commit_heat_late commit_heat_keep
TOP_CASES    += safe_dr17 safe_dr17_ready_low safe_queue_gap safe_storm
TOP_CASES    += ecg_inert ecg_window ecg_reset
TOP_TESTS    := $(foreach c,$(TOP_CASES),$(foreach b,$(TOP_BUILDS),top_$(c)_$(b)))

# These run their check failures on the limiter fault copy, below.
TOP_SAFE_CASES := safe_offsets safe_offsets_ready_low safe_random1 safe_random2
TOP_TESTS      += $(foreach c,$(TOP_SAFE_CASES),$(foreach b,$(TOP_BUILDS),top_$(c)_$(b)))
TOP_TESTS      += $(foreach b,$(TOP_BUILDS),top_safe_dr18_$(b))

# The minimum build has no opposite view and no ECG unit, so these cases run
# in the default build only.
TOP_DEFAULT_CASES := prediction_long
TOP_DEFAULT_CASES += ecg_rhythm_40 ecg_rhythm_75 ecg_rhythm_120 ecg_rhythm_180 ecg_dr20 \
                     ecg_loss ecg_dr21 ecg_commit ecg_dr22 ecg_trigger_high ecg_safe ecg_stats
TOP_TESTS         += $(foreach c,$(TOP_DEFAULT_CASES),top_$(c)_default)
TOP_DIR      := $(BUILD)/top
TOP_TB       := dv/top/mbt_tb_if.sv dv/top/mbt_tb_pkg.sv dv/top/mbt_tb_stats.sv dv/top/tb_top.sv
TOP_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
TOP_RTL      := $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f')
TOP_MODEL    := $(wildcard dv/model/*.py)

TESTS += top_model_selftest top_stats_selftest $(TOP_TESTS) top_latency

# Both simulators and the longest cases, ahead of every unit test
TEST_FIRST += $(TOP_DIR)/default/Vtb_top $(TOP_DIR)/minimum/Vtb_top \
              test-top_prediction_long_default test-top_prediction_default \
              test-top_prediction_minimum

# The model runs from the source tree, so it must leave no bytecode there
export PYTHONDONTWRITEBYTECODE := 1

# ----------------------------------------------------------------------------
# Simulators, one per build
# ----------------------------------------------------------------------------
$(TOP_DIR)/default/Vtb_top: $(TOP_TB) $(TOP_CHECKERS) $(TOP_RTL)
	@mkdir -p $(TOP_DIR)/default
	$(VERILATOR) $(VL_TOP) -f $(RTL_F) $(TOP_CHECKERS) $(TOP_TB) --top-module tb_top \
	    -Mdir $(TOP_DIR)/default > $(TOP_DIR)/default/build.log 2>&1 || \
	    (tail -40 $(TOP_DIR)/default/build.log; false)

# The minimum build leaves out the ECG unit as well
TOP_VL_MIN   := $(VL_MIN) $(if $(findstring ECG_ON,$(VL_MIN)),,-GECG_ON=0)

$(TOP_DIR)/minimum/Vtb_top: $(TOP_TB) $(TOP_CHECKERS) $(TOP_RTL)
	@mkdir -p $(TOP_DIR)/minimum
	$(VERILATOR) $(VL_TOP) $(TOP_VL_MIN) -f $(RTL_F) $(TOP_CHECKERS) $(TOP_TB) --top-module tb_top \
	    -Mdir $(TOP_DIR)/minimum > $(TOP_DIR)/minimum/build.log 2>&1 || \
	    (tail -40 $(TOP_DIR)/minimum/build.log; false)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Each test writes its case into its own folder, runs it and checks the frames
# again with zlib and the limits. The frame check also runs after a failed
# simulation, so its figures are printed, and the test fails if either
# fails. A simulator that does not build leaves the test without a result,
# which counts as a failure.
define TOP_TEST_RULE
.PHONY: test-top_$(1)_$(2)
test-top_$(1)_$(2): $(TOP_DIR)/$(2)/Vtb_top $(TOP_MODEL)
	@rm -rf $(TOP_DIR)/run/$(1)_$(2) && mkdir -p $(TOP_DIR)/run/$(1)_$(2)
	@$(RUN_TEST) top_$(1)_$(2) $(RESULTS) $(TEST_TIMEOUT) /bin/sh -c \
	    '$(PYTHON) dv/model/cases.py $(1) $(2) $(TOP_DIR)/run/$(1)_$(2) && { \
	     $(TOP_DIR)/$(2)/Vtb_top +case=$(TOP_DIR)/run/$(1)_$(2) $(VL_RUN); sim=$$$$?; \
	     $(PYTHON) dv/model/check.py $(TOP_DIR)/run/$(1)_$(2); frames=$$$$?; \
	     test $$$$sim -eq 0 -a $$$$frames -eq 0; }'
endef
$(foreach c,$(TOP_CASES),$(foreach b,$(TOP_BUILDS),$(eval $(call TOP_TEST_RULE,$(c),$(b)))))
$(foreach c,$(TOP_DEFAULT_CASES),$(eval $(call TOP_TEST_RULE,$(c),default)))

.PHONY: test-top_model_selftest test-top_stats_selftest test-top_latency
test-top_model_selftest:
	@$(RUN_TEST) top_model_selftest $(RESULTS) $(TEST_TIMEOUT) $(PYTHON) dv/model/selftest.py

test-top_stats_selftest:
	@$(RUN_TEST) top_stats_selftest $(RESULTS) $(TEST_TIMEOUT) $(PYTHON) dv/model/stats_selftest.py

# The latency figure is the maximum over every top-level test that ran.
test-top_latency: $(addprefix test-,$(TOP_TESTS))
	@$(RUN_TEST) top_latency $(RESULTS) $(TEST_TIMEOUT) $(PYTHON) dv/model/latency.py \
	    $(RESULTS) $(TOP_TESTS)
	@grep -h "^latency max" $(RESULTS)/top_latency.log || true

# ----------------------------------------------------------------------------
# Limiter fault planted in a copy
# ----------------------------------------------------------------------------
# The copy of mbt_lim.v in the build folder leaves the max of the active kV
# out of the upper caps, so commands above max reach the checker, whose trip
# the case checks. These simulators are built without the limiter's own
# assertions, which would flag the fault.
TOP_FAULT_DIR      := $(TOP_DIR)/lim_fault
TOP_FAULT_LIM      := $(TOP_FAULT_DIR)/mbt_lim.v
TOP_FAULT_F        := $(TOP_FAULT_DIR)/files.f
TOP_FAULT_CHECKERS := $(filter-out dv/checkers/mbt_lim_sva.sv,$(TOP_CHECKERS))
TOP_FAULT_TESTS    := $(foreach b,$(TOP_BUILDS),top_cap_fault_$(b))

TESTS += $(TOP_FAULT_TESTS)

$(TOP_FAULT_LIM): rtl/lim/mbt_lim.v
	@mkdir -p $(@D)
	sed "s/(mbt_reg_cfg_ma_max < mbt_lim_act_pcap) ? mbt_reg_cfg_ma_max : mbt_lim_act_pcap;/mbt_lim_act_pcap;/" \
	    $< > $@
	grep -q "^ *mbt_lim_act_pcap;$$" $@ || { rm -f $@; echo "FAIL fault not planted"; exit 1; }

$(TOP_FAULT_F): rtl/mbt_default.f rtl/lim/files.f
	@mkdir -p $(@D)
	sed "s#^rtl/lim/mbt_lim.v\$$#$(TOP_FAULT_LIM)#" rtl/lim/files.f > $(TOP_FAULT_DIR)/lim_files.f
	sed "s#^-f rtl/lim/files.f\$$#-f $(TOP_FAULT_DIR)/lim_files.f#" rtl/mbt_default.f > $@
	grep -q "^$(TOP_FAULT_LIM)$$" $(TOP_FAULT_DIR)/lim_files.f && \
	  grep -q "^-f $(TOP_FAULT_DIR)/lim_files.f$$" $@ || { rm -f $@; echo "FAIL file list"; exit 1; }

$(TOP_FAULT_DIR)/default/Vtb_top: $(TOP_TB) $(TOP_FAULT_CHECKERS) $(TOP_RTL) $(TOP_FAULT_LIM) $(TOP_FAULT_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TOP) -f $(TOP_FAULT_F) $(TOP_FAULT_CHECKERS) $(TOP_TB) --top-module tb_top \
	    -Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

$(TOP_FAULT_DIR)/minimum/Vtb_top: $(TOP_TB) $(TOP_FAULT_CHECKERS) $(TOP_RTL) $(TOP_FAULT_LIM) $(TOP_FAULT_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TOP) $(TOP_VL_MIN) -f $(TOP_FAULT_F) $(TOP_FAULT_CHECKERS) $(TOP_TB) \
	    --top-module tb_top -Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

define TOP_FAULT_RULE
.PHONY: test-top_cap_fault_$(1)
test-top_cap_fault_$(1): $(TOP_FAULT_DIR)/$(1)/Vtb_top $(TOP_MODEL)
	@rm -rf $(TOP_DIR)/run/cap_fault_$(1) && mkdir -p $(TOP_DIR)/run/cap_fault_$(1)
	@$(RUN_TEST) top_cap_fault_$(1) $(RESULTS) $(TEST_TIMEOUT) /bin/sh -c \
	    '$(PYTHON) dv/model/cases.py cap_fault $(1) $(TOP_DIR)/run/cap_fault_$(1) && { \
	     $(TOP_FAULT_DIR)/$(1)/Vtb_top +case=$(TOP_DIR)/run/cap_fault_$(1) $(VL_RUN); sim=$$$$?; \
	     $(PYTHON) dv/model/check.py $(TOP_DIR)/run/cap_fault_$(1); frames=$$$$?; \
	     test $$$$sim -eq 0 -a $$$$frames -eq 0; }'
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call TOP_FAULT_RULE,$(b))))

# ----------------------------------------------------------------------------
# Safe-state cases with check failures
# ----------------------------------------------------------------------------
# Every cause but a check failure runs on the design. A check failure needs
# a command above a cap, which only the limiter fault copy makes, so the
# CAP episodes of the same case run on that simulator, in a folder and
# coverage file of their own.
define TOP_SAFE_RULE
.PHONY: test-top_$(1)_$(2)
test-top_$(1)_$(2): $(TOP_DIR)/$(2)/Vtb_top $(TOP_FAULT_DIR)/$(2)/Vtb_top $(TOP_MODEL)
	@rm -rf $(TOP_DIR)/run/$(1)_$(2) $(TOP_DIR)/run/$(1)_cap_$(2)
	@mkdir -p $(TOP_DIR)/run/$(1)_$(2) $(TOP_DIR)/run/$(1)_cap_$(2)
	@$(RUN_TEST) top_$(1)_$(2) $(RESULTS) $(TEST_TIMEOUT) /bin/sh -c \
	    '$(PYTHON) dv/model/cases.py $(1) $(2) $(TOP_DIR)/run/$(1)_$(2) && \
	     $(PYTHON) dv/model/cases.py $(1)_cap $(2) $(TOP_DIR)/run/$(1)_cap_$(2) && { \
	     $(TOP_DIR)/$(2)/Vtb_top +case=$(TOP_DIR)/run/$(1)_$(2) $(VL_RUN); sim=$$$$?; \
	     $(PYTHON) dv/model/check.py $(TOP_DIR)/run/$(1)_$(2); frames=$$$$?; \
	     $(TOP_FAULT_DIR)/$(2)/Vtb_top +case=$(TOP_DIR)/run/$(1)_cap_$(2) +verilator+rand+reset+2 \
	         $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DATA)/top_$(1)_cap_$(2).dat); \
	     cap=$$$$?; \
	     $(PYTHON) dv/model/check.py $(TOP_DIR)/run/$(1)_cap_$(2); cap_frames=$$$$?; \
	     test $$$$sim -eq 0 -a $$$$frames -eq 0 -a $$$$cap -eq 0 -a $$$$cap_frames -eq 0; }'
endef
$(foreach c,$(TOP_SAFE_CASES),$(foreach b,$(TOP_BUILDS),$(eval $(call TOP_SAFE_RULE,$(c),$(b)))))

define TOP_DR18_RULE
.PHONY: test-top_safe_dr18_$(1)
test-top_safe_dr18_$(1): $(TOP_FAULT_DIR)/$(1)/Vtb_top $(TOP_MODEL)
	@rm -rf $(TOP_DIR)/run/safe_dr18_$(1) && mkdir -p $(TOP_DIR)/run/safe_dr18_$(1)
	@$(RUN_TEST) top_safe_dr18_$(1) $(RESULTS) $(TEST_TIMEOUT) /bin/sh -c \
	    '$(PYTHON) dv/model/cases.py safe_dr18 $(1) $(TOP_DIR)/run/safe_dr18_$(1) && { \
	     $(TOP_FAULT_DIR)/$(1)/Vtb_top +case=$(TOP_DIR)/run/safe_dr18_$(1) $(VL_RUN); sim=$$$$?; \
	     $(PYTHON) dv/model/check.py $(TOP_DIR)/run/safe_dr18_$(1); frames=$$$$?; \
	     test $$$$sim -eq 0 -a $$$$frames -eq 0; }'
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call TOP_DR18_RULE,$(b))))

# ----------------------------------------------------------------------------
# Full-size runs outside CI
# ----------------------------------------------------------------------------
# The scans of 1,024 x 8 take tens of minutes each, so the cases run in
# parallel, one job per core. A case writes its views in segments, so a
# running case holds under 100 MB of memory.
FULL_TESTS   := full_axial_600 full_helical_600 full_prediction_1024 full_axial_4800 \
                full_helical_4800 full_axial_4800_minimum
FULL_DIR     := $(BUILD)/full
FULL_RESULTS := $(FULL_DIR)/results
FULL_TIMEOUT ?= 10800

.PHONY: test-full
test-full: $(TOP_DIR)/default/Vtb_top $(TOP_DIR)/minimum/Vtb_top
	@rm -rf $(FULL_RESULTS) && mkdir -p $(FULL_RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(FULL_TESTS)) || true
	@$(PYTHON) dv/scripts/summarize.py $(FULL_RESULTS) dv/known_issues.txt $(FULL_TESTS) \
	    > $(FULL_DIR)/summary.txt; rc=$$?; cat $(FULL_DIR)/summary.txt; exit $$rc

define FULL_TEST_RULE
.PHONY: test-$(1)
test-$(1): $(TOP_DIR)/$(2)/Vtb_top $(TOP_MODEL)
	@$(RUN_TEST) $(1) $(FULL_RESULTS) $(FULL_TIMEOUT) dv/scripts/full_case.sh $(1) \
	    $(TOP_DIR)/$(2)/Vtb_top $(FULL_DIR)/$(1) $(PYTHON) $(VL_RUN)
	@grep -h "^PASS\|^FAIL" $(FULL_RESULTS)/$(1).log | tail -1
endef
$(foreach t,$(filter-out %_minimum,$(FULL_TESTS)),$(eval $(call FULL_TEST_RULE,$(t),default)))
$(foreach t,$(filter %_minimum,$(FULL_TESTS)),$(eval $(call FULL_TEST_RULE,$(t),minimum)))
