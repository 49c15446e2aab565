#!/usr/bin/env bash
# ============================================================================
# equiv_units.sh : equivalence of a hierarchical netlist, unit by unit
# ============================================================================
# Words: top, file list, netlist, stages folder of its synthesis, work folder,
# then the Liberty files. EQUIV_UNITS names the modules that the netlist keeps
# with the ports of the RTL; EQUIV_BOXES the black boxes of the whole.
#
# Each unit is proved alone against its RTL at the parameters of its place
# in the top, with the units below it as black boxes, and the top is proved
# with every unit under it as a black box. Other modules of the netlist stay
# with the job that holds them. The netlist must keep the RTL's ports on
# every unit (set_keep_hierarchy -ports), so that the boxes meet at the same
# pins on both sides. Every job runs equiv.sh in WORK/NAME/job; the work
# folder gets summary.txt with one line per job. A job that has not ended
# stands there as not_run, so a run that stops early leaves a failing
# summary.
set -euo pipefail

script_dir=$(dirname "$(realpath "${BASH_SOURCE[0]}")")
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
shift 5
libs=("$@")

units=${EQUIV_UNITS:-}
boxes=${EQUIV_BOXES:-}

rm -rf "$work"
mkdir -p "$work"
summary=$work/summary.txt

# Summary from the lines of the jobs that have ended
write_summary() {
  local part
  for part in $units $top; do
    cat "$work/$part/line.txt" 2> /dev/null || echo "unit=$part verdict=not_run rc=none"
  done > "$summary"
}

fail_whole() {
  mkdir -p "$work/$top"
  echo "unit=$top verdict=$1 rc=1" > "$work/$top/line.txt"
  write_summary
  exit 1
}

write_summary

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
box_args=()
for box in $boxes; do
  box_args+=(--blackbox "$box")
done

# Units at the parameters of their places, one module each
gatesyn elab --top "$top" --keep-hier --no-params "${lib_args[@]}" "${box_args[@]}" -D BXB_ASAP7_MACROS \
  -o "$work/elab.v" -f "$file_list" > "$work/elab.log" 2>&1 \
  || { cat "$work/elab.log"; fail_whole no_elaboration; }

# The boxes of the whole, as ports alone, stand beside the elaborated text
gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" -D BXB_ASAP7_MACROS \
  -o "$work/whole.v" -f "$file_list" > "$work/whole.log" 2>&1 \
  || { cat "$work/whole.log"; fail_whole no_reference; }
rm -f "$work/whole.v"
realpath "$work/elab.v" "$work/whole.v.boxes" > "$work/elab.f"

rc=0
for part in $units $top; do
  # The part with the modules below it that are no unit, and what it holds
  mkdir -p "$work/$part"
  if ! inner=$(python3 "$script_dir/netlist_part.py" "$netlist" "$part" "$work/$part/net.v" $units $boxes); then
    echo "unit=$part verdict=missing_in_netlist rc=1" > "$work/$part/line.txt"
    write_summary
    rc=1
    continue
  fi
  inner=$(echo $inner)

  # The elaborated text serves the top too, since boxes take no type parameters
  part_rc=0
  EQUIV_BOXES="$inner" "$script_dir/equiv.sh" "$part" "$work/elab.f" "$work/$part/net.v" \
    "$stages" "$work/$part/job" "${libs[@]}" || part_rc=$?
  echo "unit=$part boxes=${inner// /,} $(cat "$work/$part/job/summary.txt" 2> /dev/null || echo "verdict=no_summary rc=$part_rc")" \
    > "$work/$part/line.txt"
  write_summary
  [[ $part_rc -eq 0 ]] || rc=1
done

cat "$summary"
exit $rc
