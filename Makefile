# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL        := /bin/bash
BUILD        ?= build
PYTHON       ?= /usr/bin/python3
VERILATOR    ?= verilator
YOSYS        ?= yosys
SLANG        ?= slang
TEST_TIMEOUT ?= 900
JOBS         ?= $(shell nproc)

export TMPDIR := /tmp

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
RTL_F       := rtl/mbt_default.f
TOP         := mbt_top
MIN_PARAMS  := ORGAN_WINDOW_ON=0 ZREF_ON=0 OPPOSITE_ON=0 BEAM_HARDENING_ON=0 READBACK_ON=0
VL_MIN      := $(addprefix -G,$(MIN_PARAMS))

# Simulation flags shared by every Verilator testbench. Testbench code is not
# linted here; make lint covers the RTL.
VL_SIM      := --binary --timing --assert --x-assign unique --x-initial unique \
               -Wno-fatal -Wno-lint -Wno-style -Irtl/include -j 2
VL_RUN      := +verilator+rand+reset+2

RUN_TEST    := dv/scripts/run_test.sh
RESULTS     := $(BUILD)/results

TESTS :=
include $(sort $(wildcard dv/unit/*/tests.mk))
include $(wildcard dv/top/tests.mk)

.PHONY: all lint test elab formal coverage mutants model synth pnr clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module $(TOP) rtl/lint_waivers.vlt
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module $(TOP) rtl/lint_waivers.vlt $(VL_MIN)
	$(SLANG) --std 1364-2005 -Irtl/include -f $(RTL_F) --top $(TOP) -Weverything --error-limit 0
	$(SLANG) --std 1364-2005 -Irtl/include -f $(RTL_F) --top $(TOP) -Weverything --error-limit 0 $(addprefix -G,$(MIN_PARAMS))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(TESTS)) || true
	@$(PYTHON) dv/scripts/summarize.py $(RESULTS) dv/known_issues.txt $(TESTS)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	$(PYTHON) syn/elab_check.py --build $(BUILD)/elab --filelist $(RTL_F) --top $(TOP)
	$(PYTHON) syn/elab_check.py --build $(BUILD)/elab --filelist $(RTL_F) --top $(TOP) --params $(MIN_PARAMS)

clean:
	rm -rf $(BUILD)
