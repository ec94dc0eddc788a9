# ============================================================================
# tests.mk : angle unit tests
# ============================================================================

ANG_BUILD := $(BUILD)/ang
ANG_RTL   := rtl/common/mbt_step_mul.v $(shell cat rtl/ang/files.f)
ANG_SVA   := dv/checkers/mbt_ang_sva.sv

TESTS += ang_sincos ang_unit

$(ANG_BUILD)/sincos/Vtb_sincos: $(ANG_RTL) dv/unit/ang/tb_sincos.sv
	mkdir -p $(ANG_BUILD)/sincos
	$(VERILATOR) $(VL_UNIT) --Mdir $(ANG_BUILD)/sincos --top-module tb_sincos \
	  $(ANG_RTL) dv/unit/ang/tb_sincos.sv -o Vtb_sincos >$(ANG_BUILD)/sincos/build.log 2>&1

test-ang_sincos: $(ANG_BUILD)/sincos/Vtb_sincos
	$(PYTHON) dv/unit/ang/gen_sincos.py $(ANG_BUILD)/sincos
	$(RUN_TEST) ang_sincos $(RESULTS) $(TEST_TIMEOUT) \
	  $(ANG_BUILD)/sincos/Vtb_sincos $(VL_RUN) +model=$(ANG_BUILD)/sincos/sincos.hex

$(ANG_BUILD)/unit/Vtb_ang: $(ANG_RTL) $(ANG_SVA) dv/unit/ang/tb_ang.sv dv/unit/common/rec_check.svh
	mkdir -p $(ANG_BUILD)/unit
	$(VERILATOR) $(VL_UNIT) -Idv/unit/common --Mdir $(ANG_BUILD)/unit --top-module tb_ang \
	  $(ANG_RTL) $(ANG_SVA) dv/unit/ang/tb_ang.sv -o Vtb_ang >$(ANG_BUILD)/unit/build.log 2>&1

test-ang_unit: $(ANG_BUILD)/unit/Vtb_ang
	$(PYTHON) dv/unit/ang/gen_ang.py $(ANG_BUILD)/unit 1
	$(RUN_TEST) ang_unit $(RESULTS) $(TEST_TIMEOUT) \
	  $(ANG_BUILD)/unit/Vtb_ang $(VL_RUN) +stim=$(ANG_BUILD)/unit/stim.hex \
	  +exp=$(ANG_BUILD)/unit/exp.hex +counts=$(ANG_BUILD)/unit/counts.txt
