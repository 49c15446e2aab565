#!/usr/bin/env bash
# ============================================================================
# equiv.sh : equivalence of a netlist against its RTL
# ============================================================================
# Words: top, file list, netlist, stages folder of its synthesis, work folder,
# then the Liberty files (cells first, macros last). EQUIV_BOXES names the
# modules that both sides leave as black boxes, EQUIV_GATE_CELL the clock
# gate cell, EQUIV_THREADS the threads, EQUIV_WALL_S and EQUIV_RSS_GB the
# budgets of the proof.
#
# The work folder gets summary.txt, one line of key=value: verdict, exit
# code, wall time, peak memory, unpaired registers (see equiv_unpaired.py),
# the x rule and the number of clock gates boxed. Only exit 0 is a proof; 2
# (no answer) and every other code fail.
set -euo pipefail

script_dir=$(dirname "$(realpath "${BASH_SOURCE[0]}")")
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
shift 5
libs=("$@")

boxes=${EQUIV_BOXES:-}
gate_cell=${EQUIV_GATE_CELL:-}
threads=${EQUIV_THREADS:-4}
wall_s=${EQUIV_WALL_S:-1200}
rss_gb=${EQUIV_RSS_GB:-10}

# Inputs sit one folder below the real work folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
summary=$work/summary.txt

fail_early() {
  echo "verdict=${1// /_} rc=$2 wall_s=0 peak_mb=0 unpaired=unknown ladder_alone=unknown golden_x=unknown gate_boxes=unknown" > "$summary"
  echo "equivalence of $top: $1"
  exit "$2"
}

for input in "$file_list" "$netlist" "$stages/hints.lec"; do
  [[ -e $input ]] || fail_early "missing $input" 1
done

lib_args=()
lib_items=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_items+=("'$lib'")
done
box_args=()
for box in $boxes; do
  box_args+=(--blackbox "$box")
done

gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" -D BXB_ASAP7_MACROS \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" -f "$file_list" > "$work/ref.log" 2>&1 \
  || { cat "$work/ref.log"; fail_early "no reference" 1; }

# Every box named must be a box of the reference, or the proof would cover
# less than the caller thinks
for box in $boxes; do
  grep -qx "box $box" "$work/in/ref.found" || fail_early "$box is no black box of $top" 1
done

# The netlist writes the same parameters on every copy of a box, which the
# box file of the reference lacks; more than one set is refused
cp "$netlist" "$work/in/net.v"
for box in $boxes; do
  sets=$( (grep -oE "^ *$box #\(.*\) " "$work/in/net.v" || true) | sed -E 's/\) [^)]*$/)/' | sort -u | wc -l)
  [[ $sets -le 1 ]] || fail_early "$box has $sets parameter sets in the netlist" 1
  sed -i -E "s/^( *$box) #\(.*\) (\\\\?[^ ]+ +\()$/\1 \2/" "$work/in/net.v"
done
cp -r "$stages" "$work/in/stages"

# Clock gates
# The gate cell is a black box on both sides: in the reference it stands
# where bxb_clk_gate places it, in the netlist where the router left it.
# The checker reads a copy of its library in which the cell has its pins
# alone, so its enable and clock pins are compared like those of a macro and
# its gated clock is paired between the two. Only the cell is boxed, and the
# logic in front of its pins stays in the proof. The checker counts every
# gated clock as a clock of its own, and with free registers its rule
# against pulses on clocks and resets refuses several clocks, so that rule
# is off under the box.
gate_boxes=0
if [[ -n $gate_cell ]]; then
  ref_gates=$(grep -cE "^ *$gate_cell " "$work/in/ref.v" || true)
  net_gates=$(grep -cE "^ *$gate_cell " "$work/in/net.v" || true)
  if [[ $ref_gates -ne $net_gates ]]; then
    fail_early "$ref_gates clock gates in the reference, $net_gates in the netlist" 1
  fi
  gate_boxes=$net_gates
fi
if [[ $gate_boxes -gt 0 ]]; then
  read -r gated_pin gate_lib gate_lib_box < <(python3 "$script_dir/gate_box.py" "$gate_cell" "$work/in" "${libs[@]}") \
    || fail_early "no box view of $gate_cell" 1
  for index in "${!libs[@]}"; do
    [[ ${libs[$index]} != "$gate_lib" ]] || lib_items[$index]="'in/$(basename "$gate_lib_box")'"
  done
fi

# An x of the RTL (a read past an end, say) lets the netlist take any value
# there, so the job must say so, or the proof would ask for every value
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

gate_job=
if [[ $gate_boxes -gt 0 ]]; then
  gate_job="box_controls: ['$gate_cell/$gated_pin']
control_rule: off"
fi

# A top without rst_n holds no state to reset (a data register behind a
# clock gate, say), so its job names no reset
reset_job="reset: {rst_n: 0}
reset_cycles: 2"
if ! grep -qE '^ *input +rst_n;' "$work/in/ref.v"; then
  reset_job=
fi

joined=$(IFS=,; echo "${lib_items[*]}")
cat > "$work/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${joined}]
mode: replace
golden_x: ${golden_x}
coarse_cells: true
clock: ['clk']
${reset_job}
threads: ${threads}
hints: ['in/stages']
budget_wall_s: ${wall_s}
budget_rss_gb: ${rss_gb}
report_json: 'report.json'
${gate_job}
JOB

cd "$work"
rc=0
# The verbose log counts the registers that the ladder leaves without partner
EQCHECK_VERBOSE=1 /usr/bin/time -f 'wall_s=%e peak_kb=%M' -o time.txt \
  eqcheck --config job.yaml > equiv.log 2>&1 || rc=$?

wall=$(sed -n 's/^wall_s=\([0-9.]*\).*/\1/p' time.txt)
peak_kb=$(sed -n 's/.*peak_kb=\([0-9]*\).*/\1/p' time.txt)
verdict=$(grep -m 1 'Verdict:' equiv.log | sed -E 's/^.*Verdict: ([A-Z_ -]*[A-Z]) \(exit.*/\1/' | tr ' ' '_' || true)
[[ -n $verdict ]] || verdict=no_verdict
registers=$(python3 "$script_dir/equiv_unpaired.py" report.json equiv.log 2> /dev/null \
  || echo "unpaired=unknown ladder_alone=unknown checker_peak_mb=unknown")
echo "verdict=$verdict rc=$rc wall_s=${wall:-0} peak_mb=$(( ${peak_kb:-0} / 1024 )) $registers golden_x=$golden_x gate_boxes=$gate_boxes" > "$summary"
echo "equivalence of $top: $(cat "$summary")"
exit $rc
