#!/usr/bin/env bash
# ============================================================================
# equiv.sh : equivalence of a netlist against its RTL
# ============================================================================
# Words: top, file list, netlist, stages folder of its synthesis, work folder,
# then the Liberty files (cells first, macros last).
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
shift 5
libs=("$@")

# Inputs sit one folder below the real work folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

lib_args=()
lib_items=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_items+=("'$lib'")
done

gatesyn ref --top "$top" "${lib_args[@]}" -D BXB_ASAP7_MACROS \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" -f "$file_list" > "$work/ref.log" 2>&1 \
  || { cat "$work/ref.log"; exit 1; }
cp "$netlist" "$work/in/net.v"

# An x of the reference (a read past the end of an array, a case arm that
# no value reaches) holds any value the netlist takes under EQUIV_X=any,
# and the findings behind it are printed. The default keeps x free, so the
# netlist has to agree whatever an x holds.
x_found=$(grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found" | tr '\n' ',' | sed 's/,$//; s/,/, /g' || true)
case "${EQUIV_X:-free}" in
  free)
    golden_x=free
    if [[ -n "$x_found" ]]; then
      echo "equivalence: x kept free; the reference findings name $x_found"
    fi
    ;;
  any)
    golden_x=dont_care
    echo "equivalence: x taken as any value for ${x_found:-no findings}"
    ;;
  *)
    echo "equivalence: EQUIV_X is free or any, not ${EQUIV_X}"
    exit 1
    ;;
esac

cp -r "$stages" "$work/in/stages"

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
reset: {rst_n: 0}
reset_cycles: 2
threads: ${EQUIV_THREADS:-4}
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-1200}
report_json: 'report.json'
JOB

cd "$work"
rc=0
eqcheck --config job.yaml > equiv.log 2>&1 || rc=$?
grep -m 1 'Verdict:' equiv.log | sed 's/^.*Verdict: /equivalence: /' || echo "equivalence: no verdict ($work/equiv.log)"
exit $rc
