#!/usr/bin/env bash
# ============================================================================
# synth_slack.sh : worst setup slack from a synthesis run
# ============================================================================
set -euo pipefail

out_dir=$1
report=$out_dir/results.rpt
slack=$(sed -n 's/^worst slack \(-\{0,1\}[0-9][0-9.]*\)$/\1/p' "$report" 2>/dev/null | head -n 1)

if [[ -z "$slack" ]]; then
  echo "synthesis: no slack line in $report" >&2
  exit 1
fi

echo "worst setup slack ${slack} ps, ideal clock ($report)"

# The run's own estimate with wires, clock tree and port buffers
estimate=$(grep -m 1 -o 'FLOW-040.*' "$out_dir/synth.log" 2>/dev/null | sed 's/^FLOW-040\] //' || true)
if [[ -n "$estimate" ]]; then
  echo "layout estimate: $estimate"
fi

if [[ "$slack" == -* ]]; then
  echo "synthesis: negative slack" >&2
  exit 1
fi
