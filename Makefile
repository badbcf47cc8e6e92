# Qomolangma-TMR build and test targets

include tools/tools.mk
include tools/pnr.mk

PYTHON ?= python3
TOP := qtm_top
DESIGN_F := rtl/qtm.f
SVA_F := rtl/qtm_sva.f
MODELS_F := rtl/common/macro_models.f
BUILD := build

.PHONY: all lint test test-sim-long verilator soak elab model formal mutants synth synth-unit faultsim faultsim-check macros pnr pnr-report pnr-eq pnr-all gate-unit gate gate-reset gate-check regs clean

all: lint test elab

# Verilator -Wall and slang on each shipped file list
lint:
	@echo "lint: verilator on $(DESIGN_F)"
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(MODELS_F) -f $(DESIGN_F)
	@echo "lint: verilator on $(DESIGN_F) with assertions"
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(MODELS_F) -f $(DESIGN_F) -f $(SVA_F)
	@echo "lint: slang on $(DESIGN_F) with assertions"
	slang --top $(TOP) -Werror -f $(MODELS_F) -f $(DESIGN_F) -f $(SVA_F)
	@echo "lint: register header"
	$(PYTHON) scripts/gen_regs.py --check

# Every test but the soak tests in the Verilator coverage build, and all but the long ones in the simulator
test:
	QTM_SIM=$(SIM_HOOK) $(PYTHON) dv/run_tests.py
	$(PYTHON) dv/run_tests.py --coverage

# The simulator's run of the long top-level tests of dv/sim_long.list, outside CI
test-sim-long:
	QTM_SIM=$(SIM_HOOK) $(PYTHON) dv/run_tests.py --list dv/sim_long.list

# Every test in Verilator without coverage, the soak tests included
verilator:
	$(PYTHON) dv/run_tests.py --verilator --all

# The long random seeds of dv/soak.list in both simulators, outside CI. A 20,000-op seed took
# 880 s of wall time in Verilator on a loaded machine, close to the runner's default limit of
# 900 s, so the soak run gets a longer limit.
SOAK_TIMEOUT ?= 3600

soak:
	QTM_TEST_TIMEOUT=$(SOAK_TIMEOUT) QTM_SIM=$(SIM_HOOK) $(PYTHON) dv/run_tests.py --list dv/soak.list
	QTM_TEST_TIMEOUT=$(SOAK_TIMEOUT) $(PYTHON) dv/run_tests.py --verilator --list dv/soak.list

# Line, branch and functional coverage of the last make test, or of a new coverage run
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage_report.py

# Elaboration by synthesis
elab:
	@echo "elab: $(TOP)"
	$(ELAB_CMD)

# Protocol models
model:
	bash model/run_models.sh

# Formal proofs and their planted faults
formal:
	$(PYTHON) formal/run_formal.py

# One-line RTL faults against their tests
mutants:
	QTM_SIM=$(SIM_HOOK) QTM_SIM_BUILD=$(SIM_BUILD_CHECK) $(PYTHON) dv/mutants/run_mutants.py

# Full-size synthesis at the slow corner
synth:
	$(SYNTH_CMD)

# Synthesis of one unit alone, the transmitter unless UNIT names another
UNIT ?= qtm_fabric_tx
synth-unit:
	$(SYNTH_UNIT_CMD)

# Stuck-at fault simulation of the voter and its checkers, outside CI
FAULTSIM_VENV := $(BUILD)/faultsim-venv
FAULTSIM_JOBS ?= 3

faultsim: $(FAULTSIM_VENV)/installed
	$(SYNTH_VOTER_CMD)
	QTM_SIM=$(SIM_HOOK) QTM_JOBS=2 $(PYTHON) faultsim/record.py $(BUILD)/faultsim/rec
	export NUMBA_CACHE_DIR=$(CURDIR)/$(BUILD)/faultsim/numba; \
	$(FAULTSIM_VENV)/bin/python faultsim/run_faultsim.py $(BUILD)/faultsim/syn/qtm_voter_fs.v \
	  $(BUILD)/faultsim/escaped.txt --list $(BUILD)/faultsim/rec/records.txt --jobs $(FAULTSIM_JOBS) \
	  $(FAULTSIM_ARGS); status=$$?; \
	$(FAULTSIM_VENV)/bin/python faultsim/classes.py $(BUILD)/faultsim/syn/qtm_voter_fs.v \
	  $(BUILD)/faultsim/escaped.txt || status=1; exit $$status

# The fault simulation flow against planted faults and a planted netlist bug
faultsim-check: $(FAULTSIM_VENV)/installed
	$(SYNTH_VOTER_CMD)
	QTM_SIM=$(SIM_HOOK) QTM_JOBS=2 $(PYTHON) faultsim/record.py $(BUILD)/faultsim/rec
	NUMBA_CACHE_DIR=$(CURDIR)/$(BUILD)/faultsim/numba $(FAULTSIM_VENV)/bin/python faultsim/check_flow.py \
	  $(BUILD)/faultsim/syn/qtm_voter_fs.v $(BUILD)/faultsim/rec/unit_replayed.txt $(BUILD)/faultsim/check

$(FAULTSIM_VENV)/installed: faultsim/requirements.txt
	$(PYTHON) -m venv $(FAULTSIM_VENV)
	$(FAULTSIM_VENV)/bin/pip install -q -r faultsim/requirements.txt
	touch $@

# Macro models and RAM tiles against the macros' LEF and Liberty
macros:
	$(PYTHON) syn/pnr/check_macros.py

# Layout in ASAP7 by the stock flow, one design unit at a time (PNR_TOP=qtm_top for the hub)
PNR_TOP ?= qtm_read_cmp_desc
PNR_CORES ?= 4
PNR_TARGET ?= finish
PNR_WORK = $(BUILD)/pnr/$(PNR_TOP)

pnr: macros
	$(PNR_CMD)
	$(PYTHON) syn/pnr/pnr_summary.py $(PNR_WORK) $(PNR_TOP)

# Layout figures of the last run, without running the flow
pnr-report:
	$(PYTHON) syn/pnr/pnr_summary.py $(PNR_WORK) $(PNR_TOP)

# Equivalence of the last routed netlist against the RTL
pnr-eq:
	$(PNR_EQ_CMD)

# Layout and equivalence of every unit of the hub in turn, or of PNR_UNITS, each unit
# with the parameter values of its instance in the top
PNR_UNITS ?= $(shell $(PYTHON) syn/pnr/pnr_units.py)
PNR_ALL_DIR = $(BUILD)/pnr-all

pnr-all: macros
	@test -n "$(strip $(PNR_UNITS))" || { echo "pnr-all: FAIL: no unit to lay out"; exit 1; }
	@mkdir -p $(PNR_ALL_DIR)
	@for unit in $(PNR_UNITS); do \
	  rm -f $(PNR_ALL_DIR)/$$unit.status $(BUILD)/eq/$$unit/report.json; \
	  echo "pnr-all: $$unit: layout, log in $(PNR_ALL_DIR)/$$unit.log"; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory pnr PNR_TOP=$$unit > $(PNR_ALL_DIR)/$$unit.log 2>&1; \
	  echo "layout $$?" > $(PNR_ALL_DIR)/$$unit.status; \
	  echo "layout_seconds $$(( $$(date +%s) - start ))" >> $(PNR_ALL_DIR)/$$unit.status; \
	  grep '^pnr:' $(PNR_ALL_DIR)/$$unit.log | tail -n 4; \
	  echo "pnr-all: $$unit: equivalence of the routed netlist"; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory pnr-eq PNR_TOP=$$unit >> $(PNR_ALL_DIR)/$$unit.log 2>&1; \
	  echo "equivalence $$?" >> $(PNR_ALL_DIR)/$$unit.status; \
	  echo "equivalence_seconds $$(( $$(date +%s) - start ))" >> $(PNR_ALL_DIR)/$$unit.status; \
	  grep '^pnr-eq: exit' $(PNR_ALL_DIR)/$$unit.log | tail -n 1; \
	done
	$(PYTHON) syn/pnr/pnr_table.py $(BUILD) $(PNR_UNITS)

# A unit test on the routed netlist of PNR_TOP, from unknown values
GATE_UNIT_TEST ?= access_table

gate-unit:
	QTM_GATE_SIM=$(GATE_SIM_HOOK) $(PYTHON) dv/gate/run_gate_unit.py \
	  $(PNR_WORK)/results/asap7/$(PNR_TOP)/base/6_final.v $(PNR_TOP) $(GATE_UNIT_TEST)

# A top-level test and the reset check on the synthesized hub netlist, from unknown values
GATE_NETLIST ?= $(BUILD)/syn/qtm_top.v
GATE_TEST ?= top_pio_out

$(BUILD)/syn/qtm_top.v: rtl/qtm.f $(wildcard rtl/*/*.sv rtl/*/*.f) syn/constraints.sdc syn/macros.txt
	$(GATE_SYNTH_CMD)

gate: $(GATE_NETLIST)
	QTM_GATE_SIM=$(GATE_SIM_HOOK) $(PYTHON) dv/gate/run_gate.py $(GATE_NETLIST) $(GATE_TEST)

gate-reset: $(GATE_NETLIST)
	QTM_GATE_SIM=$(GATE_SIM_HOOK) $(PYTHON) dv/gate/run_gate.py $(GATE_NETLIST) gate_reset_x

# The reset check against its deliberate test bugs, each planted in a copy of the netlist
gate-check: $(GATE_NETLIST)
	QTM_GATE_SIM=$(GATE_SIM_HOOK) $(PYTHON) dv/gate/check_planted.py $(GATE_NETLIST)

# Register header from the register package
regs:
	$(PYTHON) scripts/gen_regs.py

clean:
	rm -rf $(BUILD) obj_dir
