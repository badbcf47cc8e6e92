# Team tools: the simulator, synthesis, the router and equivalence

# Simulator hook called by the test runner
SIM_HOOK := $(CURDIR)/tools/sim.sh

# Elaboration check: latches, loops, undriven and multiply driven nets
MACRO_MODELS = $(shell grep -v '^\s*\(#\|$$\)' rtl/common/macro_models.f)
ELAB_CMD = gatesyn lint --top qtm_top --rules chip --no-latches $(foreach model,$(MACRO_MODELS),--ours $(model)) -f rtl/qtm.f

# Synthesis of the full design at the slow corner, flat for the area figure, then with the
# hierarchy kept for the table by unit
SYNTH_RUN = { gatesyn tools/synth.tcl $(1) > $(2)/synth.log 2>&1; status=$$?; tail -n 20 $(2)/synth.log; test $$status -eq 0; }
SYNTH_CMD = mkdir -p build/syn/hier && $(call SYNTH_RUN,flat,build/syn) && $(call SYNTH_RUN,hier,build/syn/hier) && python3 tools/synth_summary.py

# Build check of a mutated copy without running it
SIM_BUILD_CHECK := $(CURDIR)/tools/sim_build.sh

# Synthesis of the voter and its checkers for fault simulation
SYNTH_VOTER_CMD = mkdir -p build/faultsim/syn && { gatesyn tools/synth_voter.tcl > build/faultsim/syn/synth.log 2>&1; status=$$?; grep -E 'FLOW-040|ERROR' build/faultsim/syn/synth.log; test $$status -eq 0; }

# Synthesis of one unit alone with its modules kept, and the area of its parts
SYNTH_UNIT_CMD = mkdir -p build/syn/unit/$(UNIT) && { gatesyn tools/synth_unit.tcl $(UNIT) build/syn/unit/$(UNIT) > build/syn/unit/$(UNIT)/synth.log 2>&1; status=$$?; tail -n 5 build/syn/unit/$(UNIT)/synth.log; test $$status -eq 0; } && python3 tools/synth_unit_summary.py $(UNIT) build/syn/unit/$(UNIT)
