# ============================================================================
# tests.mk : z reference unit tests
# ============================================================================

ZRF_BUILD := $(BUILD)/zrf
ZRF_RTL   := rtl/common/mbt_fifo.v rtl/common/mbt_ram_sp.v rtl/common/mbt_step_mul.v $(shell cat rtl/zrf/files.f)
ZRF_SVA   := dv/checkers/mbt_zrf_sva.sv

TESTS += zrf_unit zrf_off

$(ZRF_BUILD)/on/Vtb_zrf: $(ZRF_RTL) $(ZRF_SVA) dv/unit/zrf/tb_zrf.sv dv/unit/common/rec_check.svh
	mkdir -p $(ZRF_BUILD)/on
	$(VERILATOR) $(VL_UNIT) -Idv/unit/common --Mdir $(ZRF_BUILD)/on --top-module tb_zrf -GZREF_ON=1 \
	  $(ZRF_RTL) $(ZRF_SVA) dv/unit/zrf/tb_zrf.sv -o Vtb_zrf >$(ZRF_BUILD)/on/build.log 2>&1

$(ZRF_BUILD)/off/Vtb_zrf: $(ZRF_RTL) $(ZRF_SVA) dv/unit/zrf/tb_zrf.sv dv/unit/common/rec_check.svh
	mkdir -p $(ZRF_BUILD)/off
	$(VERILATOR) $(VL_UNIT) -Idv/unit/common --Mdir $(ZRF_BUILD)/off --top-module tb_zrf -GZREF_ON=0 \
	  $(ZRF_RTL) $(ZRF_SVA) dv/unit/zrf/tb_zrf.sv -o Vtb_zrf >$(ZRF_BUILD)/off/build.log 2>&1

test-zrf_unit: $(ZRF_BUILD)/on/Vtb_zrf
	$(PYTHON) dv/unit/zrf/gen_zrf.py $(ZRF_BUILD)/on 1
	$(RUN_TEST) zrf_unit $(RESULTS) $(TEST_TIMEOUT) \
	  $(ZRF_BUILD)/on/Vtb_zrf $(VL_RUN) +stim=$(ZRF_BUILD)/on/stim.hex \
	  +exp=$(ZRF_BUILD)/on/exp.hex +rd=$(ZRF_BUILD)/on/rd.hex +counts=$(ZRF_BUILD)/on/counts.txt

test-zrf_off: $(ZRF_BUILD)/off/Vtb_zrf
	$(PYTHON) dv/unit/zrf/gen_zrf.py $(ZRF_BUILD)/off 0
	$(RUN_TEST) zrf_off $(RESULTS) $(TEST_TIMEOUT) \
	  $(ZRF_BUILD)/off/Vtb_zrf $(VL_RUN) +stim=$(ZRF_BUILD)/off/stim.hex \
	  +exp=$(ZRF_BUILD)/off/exp.hex +rd=$(ZRF_BUILD)/off/rd.hex +counts=$(ZRF_BUILD)/off/counts.txt

# Table read data cleared by reset, without a reference model
TESTS += zrf_clear

$(ZRF_BUILD)/clear/Vtb_zrf_clear: $(ZRF_RTL) $(ZRF_SVA) dv/unit/zrf/tb_zrf_clear.sv
	mkdir -p $(ZRF_BUILD)/clear
	$(VERILATOR) $(VL_UNIT) --Mdir $(ZRF_BUILD)/clear --top-module tb_zrf_clear \
	  $(ZRF_RTL) $(ZRF_SVA) dv/unit/zrf/tb_zrf_clear.sv -o Vtb_zrf_clear >$(ZRF_BUILD)/clear/build.log 2>&1

test-zrf_clear: $(ZRF_BUILD)/clear/Vtb_zrf_clear
	$(RUN_TEST) zrf_clear $(RESULTS) $(TEST_TIMEOUT) $(ZRF_BUILD)/clear/Vtb_zrf_clear $(VL_RUN)
