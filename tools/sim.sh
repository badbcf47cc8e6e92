#!/bin/bash
# Run one testbench in Poppy
# usage: sim.sh TOP SEED DUT DPI_LIB FILELIST [FILELIST...] [+PLUSARG...]
# DUT names the module whose state starts random, "-" for none.
set -u
top=$1
seed=$2
dut=$3
dpi=$4
shift 4
args=()
for word in "$@"; do
  case $word in
    +*) args+=("$word") ;;
    *) args+=(-f "$word") ;;
  esac
done
if [ "$dut" != "-" ]; then
  args+=(--two-state=random:"$seed" --two-state-module "$dut")
fi
exec poppy sim "${args[@]}" -sv_lib "$dpi" --top "$top" --seed "$seed" +seed="$seed"
