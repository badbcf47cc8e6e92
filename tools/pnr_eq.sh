#!/bin/bash
# Prove the routed netlist of one unit equal to its RTL
# usage: pnr_eq.sh LAYOUT WORK_DIR EQ_DIR THREADS
set -u
top=$1
work=$(realpath -m "$2")
eq=$(realpath -m "$3")
threads=$4
root=$(pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
routed=$work/results/asap7/$top/base/6_final.v

command -v eqcheck >/dev/null || { echo "pnr-eq: eqcheck is missing"; exit 1; }
[ -f "$routed" ] || { echo "pnr-eq: $routed is missing"; exit 1; }
# Take the module and the parameter values of its instance in the top
unit=$(python3 syn/pnr/pnr_units.py --layout "$top") || { echo "pnr-eq: no unit for layout $top"; exit 1; }
module=$(sed -n 's/^module //p' <<< "$unit")
[ -n "$module" ] || { echo "pnr-eq: no module for layout $top"; exit 1; }
parameters=()
while read -r name value; do
  parameters+=(-G "$name=$value")
done < <(sed -n 's/^parameter //p' <<< "$unit")

rm -rf "$eq"
mkdir -p "$eq/in"

# Collect the cell and macro libraries
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for macro in $(sed -n 's/^\([a-z][a-z0-9_]*\).*/\1/p' syn/macros.txt); do
  libs+=("$lib_dir/$macro.lib")
done

# Write the reference from the RTL
echo "pnr-eq: writing the reference of $module${parameters[*]:+ with ${parameters[*]}}"
gatesyn ref --top "$module" "${parameters[@]}" $(printf -- '--lib %s ' "${libs[@]}") --findings "$eq/in/findings.txt" \
  -o "$eq/in/ref.v" -f rtl/qtm.f > "$eq/ref.log" 2>&1 || { tail -n 5 "$eq/ref.log"; exit 1; }
cp "$routed" "$eq/in/routed.v"

# Write the job: registers paired, the hints of the synthesis run
lib_list=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$module'"
  echo "verilog_design2_top: '$module'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "ignored_cells: ['TAPCELL_ASAP7_75t_R']"
  echo "hints: ['$work/netlist/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "threads: $threads"
  echo "budget_wall_s: 1800"
} > "$eq/job.yaml"

# Run in the real folder, with the inputs one folder below
echo "pnr-eq: proving the routed netlist of $top"
cd "$eq" && eqcheck --config job.yaml
status=$?
echo "pnr-eq: exit $status (only 0 is a pass)"
exit $status
