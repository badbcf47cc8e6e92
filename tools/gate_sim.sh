#!/bin/bash
# Run a testbench on a gate-level netlist in Poppy, from unknown values
# usage: gate_sim.sh TOP SEED DPI_LIB FILELIST [+PLUSARG...]
set -u
top=$1
seed=$2
dpi=$3
files=$4
shift 4

command -v poppy >/dev/null || { echo "gate: poppy is missing"; exit 1; }

# Four states and no random start; the cells' timing checks are off, since no delays are annotated
exec poppy sim -f "$files" -nospecify --threads 2 -sv_lib "$dpi" --top "$top" --seed "$seed" +seed="$seed" "$@"
