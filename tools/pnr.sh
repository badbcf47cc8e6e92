#!/bin/bash
# Synthesize one design unit and take it through the stock flow
# usage: pnr.sh LAYOUT WORK_DIR CORES [FLOW_TARGET]
set -u
top=$1
work=$(realpath -m "$2")
cores=$3
target=${4:-finish}
root=$(pwd)
config=$root/syn/pnr/config.mk
sdc=$root/syn/pnr/constraints.sdc
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
results=$work/results/asap7/$top/base
netlist=$work/netlist/$top.v

# Check the tools
for tool in gatesyn laypnr; do
  command -v "$tool" >/dev/null || { echo "pnr: $tool is missing"; exit 1; }
done

# Take the module and the parameter values of its instance in the top
unit=$(python3 syn/pnr/pnr_units.py --layout "$top") || { echo "pnr: no unit for layout $top"; exit 1; }
module=$(sed -n 's/^module //p' <<< "$unit")
[ -n "$module" ] || { echo "pnr: no module for layout $top"; exit 1; }
parameters=()
while read -r name value; do
  parameters+=(-G "$name=$value")
done < <(sed -n 's/^parameter //p' <<< "$unit")
echo "pnr: layout $top is module $module${parameters[*]:+ with ${parameters[*]}}"

# Clear the last run, because -o below keeps make from redoing any stage after a new netlist
rm -rf "$work/netlist" "$work/results" "$work/logs" "$work/reports" "$work/objects"
mkdir -p "$work/netlist" "$results" "$work/logs"
echo "$unit" > "$work/netlist/unit.txt"

# Read the standard cells first, since the first library sets the time unit
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
for macro in $(sed -n 's/^\([a-z][a-z0-9_]*\).*/\1/p' syn/macros.txt); do
  libs+=(--lib "$lib_dir/$macro.lib")
done

# Synthesize the unit at the slow corner
echo "pnr: synthesizing $module"
start=$(date +%s)
gatesyn --top "$module" "${parameters[@]}" "${libs[@]}" --sdc "$sdc" --same-polarity --threads "$cores" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
  --stages "$work/netlist/stages" --stat "$work/netlist/$top.stat" \
  -o "$netlist" -f rtl/qtm.f > "$work/logs/synth.log" 2>&1
status=$?
tail -n 5 "$work/logs/synth.log"
[ $status -eq 0 ] || { echo "pnr: synthesis failed ($status)"; exit 1; }
echo "pnr: synthesis took $(( $(date +%s) - start )) s"

# Hand the netlist to the flow in place of its own synthesis
cp -p "$netlist" "$results/1_2_yosys.v"
cp -p "$sdc" "$results/1_2_yosys.sdc"

# Run the flow with the router, keeping make off the synthesis stage
echo "pnr: flow target $target on $cores cores"
start=$(date +%s)
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$module" DESIGN_NICKNAME="$top" WORK_HOME="$work" \
  OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$netlist" NUM_CORES="$cores" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$target"
status=$?
echo "pnr: flow took $(( $(date +%s) - start )) s, exit $status"
exit $status
