# ============================================================================
# tests.mk : modulation unit tests
# ============================================================================

MOD_BUILD := $(BUILD)/mod
MOD_RTL   := rtl/common/mbt_fifo.v $(shell cat rtl/mod/files.f)
MOD_SVA   := dv/checkers/mbt_mod_sva.sv

TESTS += mod_exp2 mod_unit mod_nowin mod_ecg mod_ecg_nowin

$(MOD_BUILD)/exp2/Vtb_mod_exp2: $(MOD_RTL) dv/unit/mod/tb_mod_exp2.sv
	mkdir -p $(MOD_BUILD)/exp2
	$(VERILATOR) $(VL_UNIT) --Mdir $(MOD_BUILD)/exp2 --top-module tb_mod_exp2 \
	  $(MOD_RTL) dv/unit/mod/tb_mod_exp2.sv -o Vtb_mod_exp2 >$(MOD_BUILD)/exp2/build.log 2>&1

$(MOD_BUILD)/on/Vtb_mod: $(MOD_RTL) $(MOD_SVA) dv/unit/mod/tb_mod.sv dv/unit/common/rec_check.svh
	mkdir -p $(MOD_BUILD)/on
	$(VERILATOR) $(VL_UNIT) -Idv/unit/common --Mdir $(MOD_BUILD)/on --top-module tb_mod -GORGAN_WINDOW_ON=1 \
	  $(MOD_RTL) $(MOD_SVA) dv/unit/mod/tb_mod.sv -o Vtb_mod >$(MOD_BUILD)/on/build.log 2>&1

$(MOD_BUILD)/off/Vtb_mod: $(MOD_RTL) $(MOD_SVA) dv/unit/mod/tb_mod.sv dv/unit/common/rec_check.svh
	mkdir -p $(MOD_BUILD)/off
	$(VERILATOR) $(VL_UNIT) -Idv/unit/common --Mdir $(MOD_BUILD)/off --top-module tb_mod -GORGAN_WINDOW_ON=0 \
	  $(MOD_RTL) $(MOD_SVA) dv/unit/mod/tb_mod.sv -o Vtb_mod >$(MOD_BUILD)/off/build.log 2>&1

test-mod_exp2: $(MOD_BUILD)/exp2/Vtb_mod_exp2
	$(PYTHON) dv/unit/mod/gen_mod.py $(MOD_BUILD)/exp2 exp2
	$(RUN_TEST) mod_exp2 $(RESULTS) $(TEST_TIMEOUT) \
	  $(MOD_BUILD)/exp2/Vtb_mod_exp2 $(VL_RUN) +grid=$(MOD_BUILD)/exp2/grid.hex \
	  +counts=$(MOD_BUILD)/exp2/counts.txt

test-mod_unit: $(MOD_BUILD)/on/Vtb_mod
	$(PYTHON) dv/unit/mod/gen_mod.py $(MOD_BUILD)/on unit
	$(RUN_TEST) mod_unit $(RESULTS) $(TEST_TIMEOUT) \
	  $(MOD_BUILD)/on/Vtb_mod $(VL_RUN) +stim=$(MOD_BUILD)/on/stim.hex \
	  +exp=$(MOD_BUILD)/on/exp.hex +counts=$(MOD_BUILD)/on/counts.txt

test-mod_nowin: $(MOD_BUILD)/off/Vtb_mod
	$(PYTHON) dv/unit/mod/gen_mod.py $(MOD_BUILD)/off off
	$(RUN_TEST) mod_nowin $(RESULTS) $(TEST_TIMEOUT) \
	  $(MOD_BUILD)/off/Vtb_mod $(VL_RUN) +stim=$(MOD_BUILD)/off/stim.hex \
	  +exp=$(MOD_BUILD)/off/exp.hex +counts=$(MOD_BUILD)/off/counts.txt

test-mod_ecg: $(MOD_BUILD)/on/Vtb_mod
	mkdir -p $(MOD_BUILD)/ecg
	$(PYTHON) dv/unit/mod/gen_mod.py $(MOD_BUILD)/ecg ecg
	$(RUN_TEST) mod_ecg $(RESULTS) $(TEST_TIMEOUT) \
	  $(MOD_BUILD)/on/Vtb_mod $(VL_RUN) +stim=$(MOD_BUILD)/ecg/stim.hex \
	  +exp=$(MOD_BUILD)/ecg/exp.hex +counts=$(MOD_BUILD)/ecg/counts.txt

test-mod_ecg_nowin: $(MOD_BUILD)/off/Vtb_mod
	mkdir -p $(MOD_BUILD)/ecg_off
	$(PYTHON) dv/unit/mod/gen_mod.py $(MOD_BUILD)/ecg_off ecg_off
	$(RUN_TEST) mod_ecg_nowin $(RESULTS) $(TEST_TIMEOUT) \
	  $(MOD_BUILD)/off/Vtb_mod $(VL_RUN) +stim=$(MOD_BUILD)/ecg_off/stim.hex \
	  +exp=$(MOD_BUILD)/ecg_off/exp.hex +counts=$(MOD_BUILD)/ecg_off/counts.txt
