# Layout hook: synthesis of one design unit, then the stock flow with the router

FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

PNR_CMD = bash tools/pnr.sh $(PNR_TOP) $(PNR_WORK) $(PNR_CORES) $(PNR_TARGET)

PNR_EQ_CMD = bash tools/pnr_eq.sh $(PNR_TOP) $(PNR_WORK) $(BUILD)/eq/$(PNR_TOP) $(PNR_CORES)
