#!/bin/bash
# Proves the routed netlist of one unit equal to its RTL.
set -euo pipefail

if [ $# -lt 9 ]; then
  echo "usage: pnr_eqcheck.sh TOP FILE_LIST NETLIST STAGES WORK CFG WALL_S THREADS LIBS.." >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
cfg=$6
wall=$7
threads=$8
shift 8
libs=("$@")

# The checker refuses inputs in its own folder and paths through links, so
# the inputs go one folder below a real work folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# REFERENCE
gatesyn ref --top "$top" -G "Cfg=$cfg" "${lib_flags[@]}" --threads "$threads" \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1

# An x in the reference (a read past the end of a table, say) may take any
# value in the netlist. The result line says so when it applies.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.found"; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
report_json: 'eqcheck.json'
JOB

status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.log" 2>&1 || status=$?
case $status in
  0) echo "proved (golden_x $golden_x)" ;;
  1) echo "not equivalent" ;;
  2) echo "no answer" ;;
  *) echo "not run (exit $status)" ;;
esac
exit $status
