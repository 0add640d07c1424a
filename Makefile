# =============================================================================
# Makefile : lint, test, coverage, mutants, elab, formal, model, synth, pnr and netsim targets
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

.PHONY: all lint test coverage mutants elab formal model synth clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on the shipped RTL, Verilator on the checkers
# -----------------------------------------------------------------------------
lint:
	mkdir -p $(BUILD)
	verilator --lint-only -Wall --top-module $(TOP) \
	  -f $(RTL_F) -f $(MACRO_F)
	slang --top $(TOP) -Wextra -f $(RTL_F) -f $(MACRO_F)
	verilator --lint-only --assert -Wno-fatal --top-module $(TOP) \
	  -f $(RTL_F) -f $(MACRO_F) -f $(CHECK_F) 2>&1 | tee $(BUILD)/lint-checkers.log \
	  | ( ! grep -E '^%(Error|Warning)' )

# -----------------------------------------------------------------------------
# Test: unit, model and top-level tests
# -----------------------------------------------------------------------------
# One run spreads the unit, model and top-level cases over every worker.
# Each model is built once by the first worker that needs it, and idle
# workers take cases from busy ones. Every model counts coverage, and the
# data of earlier runs is removed first.
test:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/figures.txt
	find $(BUILD) -name coverage.dat -delete
	PDM_BUILD_DIR=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -ra -n $(JOBS) \
	  --dist worksteal --durations=25 dv/tb/model_tests dv/unit dv/tb/test_top.py \
	  dv/tb/test_hunt.py dv/tb/test_hunt_release.py
	sort $(BUILD)/figures.txt

# -----------------------------------------------------------------------------
# Mutants: the release's deliberate test bugs, each on its own copy of the tree
# -----------------------------------------------------------------------------
MUTANT_JOBS  = $(if $(filter auto,$(JOBS)),$(shell nproc),$(JOBS))
MUTANT_FLAGS ?=

# MUTANT_FLAGS=--record writes each result into the table's result column.
mutants:
	mkdir -p $(BUILD)
	$(PYTHON) dv/mutants/release.py --jobs $(MUTANT_JOBS) --out $(abspath $(BUILD))/mutants \
	  $(MUTANT_FLAGS)

# -----------------------------------------------------------------------------
# Elab: Yosys reads the design and checks its structure
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl -- $(TOP) $(RTL_F) $(MACRO_LIBS)

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs of the harnesses in dv/formal
# -----------------------------------------------------------------------------
FORMAL_JOBS    ?= 4
FORMAL_TIMEOUT ?= 1200

formal:
	mkdir -p $(BUILD)/formal
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT)

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover-point figures of the make test data
# -----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage/report.py --build $(abspath $(BUILD)) \
	  --files $(RTL_F) --exclusions dv/coverage/exclusions.txt

# -----------------------------------------------------------------------------
# Model: Murphi models of the channel ordering protocol (outside CI)
# -----------------------------------------------------------------------------
model:
	bash dv/murphi/run.sh $(abspath $(BUILD))/murphi

# -----------------------------------------------------------------------------
# Synth: flow synthesis for ASAP7 and slow-corner timing (outside CI)
# -----------------------------------------------------------------------------
SYN_WORK    = $(abspath $(BUILD))/synth
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(TOP)/base
SYN_FLOW    = $(MAKE) --no-print-directory -C $(FLOW_HOME) FLOW_HOME=$(FLOW_HOME) \
              DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK)

# Yosys abc can stall under a dumb or missing TERM and a long TMPDIR.
synth:
	mkdir -p $(SYN_WORK)
	TMPDIR=/tmp TERM=xterm $(SYN_FLOW) synth
	$(SYN_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p' > $(SYN_WORK)/lib_files.txt
	test -s $(SYN_WORK)/lib_files.txt
	$(PYTHON) $(FLOW_HOME)/scripts/mem_dump.py --max-bits 4096 \
	  $(SYN_RESULTS)/mem.json > $(SYN_WORK)/memories.txt
	PDM_STA_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	PDM_STA_SDC=$(abspath syn/constraints.sdc) \
	PDM_STA_LIBS="$$(cat $(SYN_WORK)/lib_files.txt)" \
	PDM_STA_TOP=$(TOP) \
	  sta -no_splash -exit syn/sta.tcl > $(SYN_WORK)/sta.rpt 2>&1
	$(PYTHON) syn/sta_summary.py $(SYN_WORK)/sta.rpt $(SYN_WORK)/memories.txt \
	  $(SYN_RESULTS)/1_2_yosys.v > $(SYN_WORK)/summary.md
	cat $(SYN_WORK)/summary.md

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Stress: 200 random frequency switches under traffic (outside CI)
# -----------------------------------------------------------------------------
.PHONY: stress

stress:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/figures.txt
	PDM_BUILD_DIR=$(abspath $(BUILD)) PYTHONPATH=$(abspath dv/tb) \
	  $(PYTHON) -m pytest -q -ra -p no:cacheprovider dv/tb/tests/test_stress.py; \
	  status=$$?; sort $(BUILD)/figures.txt; exit $$status

# -----------------------------------------------------------------------------
# Pnr: flow layout of each unit and its timing at both corners (outside CI)
# -----------------------------------------------------------------------------
PNR_UNITS ?= pdm_port pdm_arb pdm_sched pdm_timing pdm_refresh pdm_dfi \
             pdm_ecc pdm_scrub pdm_fsw pdm_catrain pdm_regs pdm_dqtrain pdm_dqdrift
UNIT      ?= $(PNR_UNITS)
PNR_WORK  ?= $(abspath $(BUILD))/pnr
PNR_RTL   ?= $(CURDIR)
PNR_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) FLOW_HOME=$(FLOW_HOME) \
             DESIGN_CONFIG=$(abspath syn/pnr.mk) PDM_RTL_ROOT=$(abspath $(PNR_RTL))

# A unit that fails goes on to the next, and the table then fails on its
# missing reports.
.PHONY: pnr pnr-summary

pnr:
	status=0; \
	for unit in $(UNIT); do \
	  mkdir -p $(PNR_WORK)/$$unit; \
	  echo "pnr: $$unit, log $(PNR_WORK)/$$unit/flow.log"; \
	  ( TMPDIR=/tmp TERM=xterm $(PNR_FLOW) PDM_UNIT=$$unit \
	      WORK_HOME=$(PNR_WORK)/$$unit finish && \
	    $(PNR_FLOW) PDM_UNIT=$$unit WORK_HOME=$(PNR_WORK)/$$unit run \
	      RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=7_corners \
	  ) > $(PNR_WORK)/$$unit/flow.log 2>&1 || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-summary UNIT="$(UNIT)" || status=1; \
	exit $$status

pnr-summary:
	$(PYTHON) syn/pnr_summary.py $(foreach u,$(UNIT),$(PNR_WORK)/$(u))

# -----------------------------------------------------------------------------
# Netsim: the synthesized netlist of pdm_top in Icarus (outside CI)
# -----------------------------------------------------------------------------
NETLIST      ?= $(SYN_RESULTS)/1_2_yosys.v
NETSIM_WORK   = $(abspath $(BUILD))/netsim
STDCELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
STDCELL_MODELS = $(sort $(wildcard $(STDCELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
                 $(STDCELL_DIR)/empty.v
MACRO_MODELS  = $(sort $(wildcard rtl/sim/fakeregfile_*.v))

.PHONY: netsim

# The reset check runs first, with every flop and macro word at X, and the
# smoke case follows through cocotb.
netsim:
	@test -s $(NETLIST) || { echo "netsim: netlist $(NETLIST) is missing, run make synth or set NETLIST"; exit 1; }
	@test -n "$(MACRO_MODELS)" || { echo "netsim: no macro model in rtl/sim"; exit 1; }
	@test -n "$(wildcard $(STDCELL_DIR)/asap7sc7p5t_*_RVT_*.v)" || { echo "netsim: no cell model in $(STDCELL_DIR)"; exit 1; }
	@for model in $(STDCELL_MODELS); do \
	  test -s $$model || { echo "netsim: cell model $$model is missing"; exit 1; }; \
	done
	mkdir -p $(NETSIM_WORK)
	iverilog -g2005 -Wno-timescale -s pdm_netsim_tb -o $(NETSIM_WORK)/reset.vvp \
	  dv/netsim/pdm_netsim_tb.v $(NETLIST) $(STDCELL_MODELS) $(MACRO_MODELS) \
	  > $(NETSIM_WORK)/reset_build.log 2>&1 || { tail -n 20 $(NETSIM_WORK)/reset_build.log; exit 1; }
	vvp -n $(NETSIM_WORK)/reset.vvp > $(NETSIM_WORK)/reset.log 2>&1; \
	  status=$$?; cat $(NETSIM_WORK)/reset.log; \
	  test $$status -eq 0 && grep -q '^netsim: PASS' $(NETSIM_WORK)/reset.log
	PDM_BUILD_DIR=$(abspath $(BUILD)) PDM_NETSIM_NETLIST=$(abspath $(NETLIST)) \
	PDM_NETSIM_CELLS="$(STDCELL_MODELS)" \
	  $(PYTHON) -m pytest -q -ra -s -p no:cacheprovider dv/netsim/test_netsim.py
