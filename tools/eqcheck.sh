#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: eqcheck.sh --top MODULE --netlist FILE --out DIR --files LIST --macros LIST" >&2
  echo "  [--parameter NAME=VALUE] [--netlist-top MODULE] [--stages DIR] [--threads N]" >&2
  echo "  [--budget SECONDS] [--ignore-cell PATTERN ..] [--box MODULE ..]" >&2
  exit 2
}

top=""
netlist=""
out=""
files=""
macros=""
parameter=""
netlist_top=""
stages=""
threads=2
budget=3600
ignored=()
boxes=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --files) files=$2; shift 2 ;;
    --macros) macros=$2; shift 2 ;;
    --parameter) parameter=$2; shift 2 ;;
    --netlist-top) netlist_top=$2; shift 2 ;;
    --stages) stages=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --budget) budget=$2; shift 2 ;;
    --ignore-cell) ignored+=("$2"); shift 2 ;;
    --box) boxes+=("$2"); shift 2 ;;
    *) usage ;;
  esac
done
[ -n "$top" ] && [ -n "$netlist" ] && [ -n "$out" ] && [ -n "$files" ] && [ -n "$macros" ] || usage
netlist_top=${netlist_top:-$top}

# RESULT
# Every way out, a crash or a missing file included, leaves one line that
# says FAIL unless the proof was reached.
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
start=$(date +%s)
status=5
verdict="no verdict"
finish() {
  local seconds=$(($(date +%s) - start))
  local word=FAIL
  [ "$status" -eq 0 ] && word=PASS
  echo "$verdict" > "$out/verdict.txt"
  echo "$top $word exit=$status seconds=$seconds" | tee "$out/result.txt"
  exit "$status"
}
trap finish EXIT
fail() {
  verdict="eqcheck.sh: $*"
  echo "$verdict" >&2
  status=5
  exit
}
rm -f "$out/result.txt" "$out/verdict.txt"

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME names no flow installation"
[ -f "$netlist" ] || fail "no netlist $netlist"
[ -z "$stages" ] || [ -f "$stages/ladder.txt" ] || fail "no ladder.txt in stages folder $stages"

# LIBRARIES
# The cells that tools/synth.tcl maps to, and every memory macro, whose
# Liberty cells stand for the boxes in both designs.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for lib in "$lib_dir"/fakeram*.lib; do
  libs+=("$lib")
done
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || fail "missing Liberty file $lib"
done

# INPUTS
# The checker runs in the output folder and wants its inputs one folder
# below it, as plain files.
mkdir -p "$out/net" "$out/ref"
if [ "$(cd "$(dirname "$netlist")" && pwd -P)" != "$out/net" ]; then
  cp -f "$netlist" "$out/net/netlist.v"
  netlist_name=netlist.v
else
  netlist_name=$(basename "$netlist")
fi
hints=""
if [ -n "$stages" ]; then
  stages_real=$(cd "$stages" && pwd -P)
  if [ "$stages_real" != "$out/net/stages" ]; then
    rm -rf "$out/net/stages"
    cp -r "$stages_real" "$out/net/stages"
  fi
  hints="hints: ['net/stages']"
fi

# REFERENCE
blackboxes=()
for file in $(cat "$macros"); do
  name=$(basename "$file" .sv)
  case "$name" in
    fakeram*) blackboxes+=(--blackbox "$name") ;;
  esac
done
# Modules given by --box stay black boxes in both designs, one for each set
# of parameters, and the ports of each are read from the boxes file.
boxes_file=""
for box in "${boxes[@]}"; do
  blackboxes+=(--blackbox "$box")
done
[ ${#boxes[@]} -eq 0 ] || blackboxes+=(--boxes-by-parameters)
parameters=()
[ -z "$parameter" ] || parameters=(-G "$parameter")
rm -f "$out/ref/ref.v.boxes"
gatesyn ref --top "$top" "${parameters[@]}" "${blackboxes[@]}" --threads "$threads" \
  -o "$out/ref/ref.v" --findings "$out/ref/findings.txt" -f "$files" -f "$macros" \
  > "$out/ref.log" 2>&1 || fail "the reference of $top was not written (ref.log)"
[ -f "$out/ref/ref.v" ] || fail "no reference written for $top"
if [ ${#boxes[@]} -gt 0 ]; then
  [ -f "$out/ref/ref.v.boxes" ] || fail "no boxes file written for $top"
  boxes_file=", 'ref/ref.v.boxes'"
fi
if grep -q '^stop' "$out/ref/findings.txt"; then
  fail "the reference of $top stopped (ref/findings.txt)"
fi

# An x, an undriven net or a case that the text leaves open lets the netlist
# take any value there, as simulation of the source shows x.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$out/ref/findings.txt"; then
  golden_x=dont_care
fi
if grep -Eq '^z ' "$out/ref/findings.txt"; then
  fail "the reference of $top holds z (ref/findings.txt)"
fi

# JOB
quote_list() {
  local first=1
  printf '['
  for item in "$@"; do
    [ $first -eq 1 ] || printf ', '
    printf "'%s'" "$item"
    first=0
  done
  printf ']'
}
{
  echo "input_paths:"
  echo "  - ['ref/ref.v'$boxes_file]"
  echo "  - ['net/$netlist_name'$boxes_file]"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$netlist_top'"
  echo "liberty_files: $(quote_list "${libs[@]}")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  [ -z "$hints" ] || echo "$hints"
  [ ${#ignored[@]} -eq 0 ] || echo "ignored_cells: $(quote_list "${ignored[@]}")"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
} > "$out/job.yaml"

# PROOF
# Only exit 0 is a proof. The wall-clock guard sits above the checker's own
# budget, so that a hang still ends as a failure.
rm -f "$out/report.json" "$out/eqcheck.log"
set +e
(cd "$out" && timeout $((budget + 300)) eqcheck --config job.yaml) > "$out/eqcheck.out" 2>&1
status=$?
set -e
line=$(grep -h 'Verdict:' "$out/eqcheck.out" | tail -n 1 || true)
verdict=${line#*\[eqcheck\] }
[ -n "$line" ] || verdict="eqcheck gave no verdict (exit $status)"
if [ "$status" -eq 0 ] && ! grep -q 'Verdict: EQUIVALENT' "$out/eqcheck.out"; then
  verdict="eqcheck exited 0 without an EQUIVALENT verdict"
  status=5
fi
