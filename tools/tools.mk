# Team tools: the simulator, synthesis, the router and equivalence

# Simulator hook called by the test runner
SIM_HOOK := $(CURDIR)/tools/sim.sh

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top qtm_top --rules chip --no-latches --ours rtl/common/macros/qtm_macro_models.sv -f rtl/qtm.f

# Synthesis of the full design at the slow corner
SYNTH_CMD = gatesyn tools/synth.tcl

# Build check of a mutated copy without running it
SIM_BUILD_CHECK := $(CURDIR)/tools/sim_build.sh
