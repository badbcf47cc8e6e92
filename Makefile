# Qomolangma-TMR build and test targets

include tools/tools.mk
include tools/pnr.mk

PYTHON ?= python3
TOP := qtm_top
DESIGN_F := rtl/qtm.f
SVA_F := rtl/qtm_sva.f
MODELS_F := rtl/common/macro_models.f
BUILD := build

.PHONY: all lint test test-sim-long verilator soak elab model formal mutants synth synth-unit faultsim faultsim-check macros pnr pnr-locked pnr-unit pnr-unit-flow pnr-gate-checks pnr-report pnr-eq gate-unit gate gate-reset gate-check regs clean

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

# Layout in ASAP7 by the stock flow: every unit of the hub (or PNR_UNITS), each with the
# parameter values of its instance in the top and proved equal to its RTL, PNR_JOBS units
# at once on PNR_CORES threads each; then the gate-level test and reset check of the
# synthesized hub netlist, and one table of every figure
PNR_UNITS ?= $(shell $(PYTHON) syn/pnr/pnr_units.py)
PNR_CORES ?= 2
PNR_JOBS ?= $(shell $(PYTHON) syn/pnr/pnr_jobs.py $(PNR_CORES))
PNR_STATUS = $(BUILD)/pnr-status
GATE_NETLIST ?= $(BUILD)/syn/qtm_top.v
GATE_TEST ?= top_pio_out

pnr: macros
	@test -n "$(strip $(PNR_UNITS))" || { echo "pnr: FAIL: no unit to lay out"; exit 1; }
	@for setting in "PNR_CORES $(strip $(PNR_CORES))" "PNR_JOBS $(strip $(PNR_JOBS))"; do \
	  case "$${setting#* }" in ''|*[!0-9]*|0*) echo "pnr: FAIL: $${setting%% *} is '$${setting#* }', not a whole number from 1"; exit 1;; esac; \
	done
	@$(PYTHON) syn/pnr/pnr_units.py --check $(PNR_UNITS)
	@mkdir -p $(PNR_STATUS)
	@flock -n -E 75 $(PNR_STATUS)/lock $(MAKE) --no-print-directory pnr-locked PNR_UNITS="$(strip $(PNR_UNITS))" \
	  PNR_JOBS=$(strip $(PNR_JOBS)); status=$$?; \
	test $$status -ne 75 || echo "pnr: FAIL: $(PNR_STATUS)/lock is held by another make pnr in this tree, or by a layout left running by one"; \
	exit $$status

# The runs and the table of make pnr, one make pnr at a time in a tree. The lock
# is inherited by every job, so a layout left running by an interrupted run keeps it.
pnr-locked:
	@rm -f $(PNR_STATUS)/*.status
	@echo "pnr: $(words $(PNR_UNITS)) layouts, $(PNR_JOBS) at once on $(PNR_CORES) threads each, then the gate-level checks"
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-layout-,$(PNR_UNITS)) pnr-gate-checks
	$(PYTHON) syn/pnr/pnr_table.py $(BUILD) $(PNR_UNITS)

# Layout and equivalence of one unit inside make pnr; the exit codes go to its status
# file, so that the other units go on, and the table at the end fails on them. Clear
# the unit's last run first, because a layout that stops early leaves it in place.
pnr-layout-%:
	@rm -rf $(BUILD)/pnr/$* $(BUILD)/eq/$*
	@echo "pnr: $*: layout, log in $(PNR_STATUS)/$*.log"
	@start=$$(date +%s); \
	$(MAKE) -S -j1 --no-print-directory pnr-unit-flow PNR_TOP=$* PNR_TARGET=finish > $(PNR_STATUS)/$*.log 2>&1; \
	echo "layout $$?" > $(PNR_STATUS)/$*.part; \
	echo "layout_seconds $$(( $$(date +%s) - start ))" >> $(PNR_STATUS)/$*.part; \
	grep '^pnr: FAIL' $(PNR_STATUS)/$*.log | tail -n 1; \
	start=$$(date +%s); \
	$(MAKE) -S -j1 --no-print-directory pnr-eq PNR_TOP=$* >> $(PNR_STATUS)/$*.log 2>&1; \
	echo "equivalence $$?" >> $(PNR_STATUS)/$*.part; \
	echo "equivalence_seconds $$(( $$(date +%s) - start ))" >> $(PNR_STATUS)/$*.part; \
	mv $(PNR_STATUS)/$*.part $(PNR_STATUS)/$*.status; \
	echo "pnr: $*: done, $$(tr '\n' ' ' < $(PNR_STATUS)/$*.status)"

# The gate-level test and reset check of the synthesized hub netlist, one after the other
pnr-gate-checks: $(GATE_NETLIST)
	@echo "pnr: gate-level test and reset check, log in $(PNR_STATUS)/gate.log"
	@$(MAKE) -S -j1 --no-print-directory gate > $(PNR_STATUS)/gate.log 2>&1; \
	echo "gate $$?" > $(PNR_STATUS)/gate.part; \
	$(MAKE) -S -j1 --no-print-directory gate-reset >> $(PNR_STATUS)/gate.log 2>&1; \
	echo "gate_reset $$?" >> $(PNR_STATUS)/gate.part; \
	mv $(PNR_STATUS)/gate.part $(PNR_STATUS)/gate.status; \
	echo "pnr: gate-level checks: done, $$(tr '\n' ' ' < $(PNR_STATUS)/gate.status)"

# Layout of one unit named by PNR_TOP, or of the hub with PNR_TOP=qtm_top, and its summary
PNR_TOP ?=
PNR_TARGET ?= finish
PNR_WORK = $(BUILD)/pnr/$(PNR_TOP)

pnr-unit: macros pnr-unit-flow

pnr-unit-flow:
	@test -n "$(strip $(PNR_TOP))" || { echo "pnr: FAIL: name the layout with PNR_TOP (python3 syn/pnr/pnr_units.py lists them)"; exit 1; }
	$(PNR_CMD)
	$(PYTHON) syn/pnr/pnr_summary.py $(PNR_WORK) $(PNR_TOP)

# Layout figures of the last run of PNR_TOP, without running the flow
pnr-report:
	$(PYTHON) syn/pnr/pnr_summary.py $(PNR_WORK) $(PNR_TOP)

# Equivalence of the last routed netlist of PNR_TOP against the RTL
pnr-eq:
	$(PNR_EQ_CMD)

# A unit test on the routed netlist of PNR_TOP, from unknown values
GATE_UNIT_TEST ?= access_table

gate-unit:
	QTM_GATE_SIM=$(GATE_SIM_HOOK) $(PYTHON) dv/gate/run_gate_unit.py \
	  $(PNR_WORK)/results/asap7/$(PNR_TOP)/base/6_final.v $(PNR_TOP) $(GATE_UNIT_TEST)

# A top-level test and the reset check on the synthesized hub netlist, from unknown values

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
