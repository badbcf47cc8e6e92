# Layout hook: synthesis of one design unit, then the stock flow with the router

FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

PNR_CMD = bash tools/pnr.sh $(PNR_TOP) $(PNR_WORK) $(PNR_CORES) $(PNR_TARGET)

PNR_EQ_CMD = bash tools/pnr_eq.sh $(PNR_TOP) $(PNR_WORK) $(BUILD)/eq/$(PNR_TOP) $(PNR_CORES)

# Gate-level simulation hook, and the flat synthesis that gives its netlist
GATE_SIM_HOOK := $(CURDIR)/tools/gate_sim.sh
GATE_SYNTH_CMD = mkdir -p build/syn && $(call SYNTH_RUN,flat,build/syn)
