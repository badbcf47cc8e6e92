# Qomolangma-TMR build and test targets

include tools/tools.mk
include tools/pnr.mk

PYTHON ?= python3
TOP := qtm_top
DESIGN_F := rtl/qtm.f
SVA_F := rtl/qtm_sva.f
MODELS_F := rtl/common/macro_models.f
BUILD := build

.PHONY: all lint test verilator elab model mutants synth macros pnr pnr-report pnr-eq regs clean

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

# Unit and top-level tests in the simulator, then the Verilator subset
test:
	QTM_SIM=$(SIM_HOOK) $(PYTHON) dv/run_tests.py
	$(PYTHON) dv/run_tests.py --verilator --quick-build --list dv/verilator.list

# Every test in Verilator, outside CI
verilator:
	$(PYTHON) dv/run_tests.py --verilator

# Elaboration by synthesis
elab:
	@echo "elab: $(TOP)"
	$(ELAB_CMD)

# Protocol models, outside CI
model:
	bash model/run_models.sh

# One-line RTL faults against their tests
mutants:
	QTM_SIM=$(SIM_HOOK) QTM_SIM_BUILD=$(SIM_BUILD_CHECK) $(PYTHON) dv/mutants/run_mutants.py

# Full-size synthesis at the slow corner
synth:
	$(SYNTH_CMD)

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

# Register header from the register package
regs:
	$(PYTHON) scripts/gen_regs.py

clean:
	rm -rf $(BUILD) obj_dir
