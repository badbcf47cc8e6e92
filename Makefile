# Qomolangma-TMR build and test targets

include tools/tools.mk

PYTHON ?= python3
TOP := qtm_top
DESIGN_F := rtl/qtm.f
SVA_F := rtl/qtm_sva.f
MODELS_F := rtl/common/macro_models.f
BUILD := build

.PHONY: all lint test verilator elab model mutants synth regs clean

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

# Every test in the simulator, then every test in the Verilator coverage build
test:
	QTM_SIM=$(SIM_HOOK) $(PYTHON) dv/run_tests.py
	$(PYTHON) dv/run_tests.py --coverage

# Every test in Verilator without coverage
verilator:
	$(PYTHON) dv/run_tests.py --verilator

# Line, branch and functional coverage of the test run above, run again if stale
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage_report.py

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

# Register header from the register package
regs:
	$(PYTHON) scripts/gen_regs.py

clean:
	rm -rf $(BUILD) obj_dir
