# =============================================================================
# Makefile : lint, test, elab and model targets
# =============================================================================

BUILD      ?= build
PYTHON     ?= python3
JOBS       ?= auto
TOP        := pdm_top
RTL_F      := rtl/pdm_top.f
MACRO_F    := rtl/sim/macros.f
CHECK_F    := dv/checkers/checkers.f
FLOW_HOME  ?= /opt/orfs/flow
MACRO_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib \
              $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib

export TMPDIR ?= /tmp

.PHONY: all lint test elab model clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on the shipped RTL, Verilator on the checkers
# -----------------------------------------------------------------------------
lint:
	mkdir -p $(BUILD)
	verilator --lint-only -Wall -Wno-MULTITOP --top-module $(TOP) \
	  -f $(RTL_F) -f $(MACRO_F)
	slang --top $(TOP) -Wextra -f $(RTL_F) -f $(MACRO_F)
	verilator --lint-only --assert -Wno-fatal --top-module $(TOP) \
	  -f $(RTL_F) -f $(MACRO_F) -f $(CHECK_F) 2>&1 | tee $(BUILD)/lint-checkers.log \
	  | ( ! grep -E '^%(Error|Warning)' )

# -----------------------------------------------------------------------------
# Test: unit, model and top-level tests
# -----------------------------------------------------------------------------
# Unit benches keep one worker each, because each builds its own model in
# place; the top-level cases share one build behind a lock and spread out.
test:
	mkdir -p $(BUILD)
	PDM_BUILD_DIR=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -ra -n $(JOBS) \
	  --dist loadfile dv/tb/model_tests dv/unit
	PDM_BUILD_DIR=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -ra -n $(JOBS) \
	  --dist load dv/tb/test_top.py

# -----------------------------------------------------------------------------
# Elab: Yosys reads the design and checks its structure
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl -- $(TOP) $(RTL_F) $(MACRO_LIBS)

# -----------------------------------------------------------------------------
# Model: Murphi models of the channel ordering protocol (outside CI)
# -----------------------------------------------------------------------------
model:
	bash dv/murphi/run.sh $(abspath $(BUILD))/murphi

clean:
	rm -rf $(BUILD)
