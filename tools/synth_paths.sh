#!/usr/bin/env bash
# Synthesis with a margin on the paths into a register group
# usage: tools/synth_paths.sh TOP FILELIST SDC OUTDIR MARGIN PATTERN..
set -euo pipefail
top=$1
filelist=$2
sdc=$3
out=$4
margin=$5
shift 5
if [ $# -eq 0 ]; then
  echo "synth_paths: no register pattern given" >&2
  exit 1
fi

source "$(dirname "$0")/synth_libs.sh"
synth_find_libs synth_paths
synth_export_libs

mkdir -p "$out"
rm -f "$out/summary.txt" "$out/estimate.txt" "$out/ends.txt" "$out/paths.txt"
echo "synth_paths: $top from $filelist, margin $margin ps on $*"
SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)} gatesyn "$(dirname "$0")/synth_paths.tcl" \
  "$top" "$filelist" "$sdc" "$out" "$margin" "$@" >"$out/synth.log" 2>&1 || {
  grep -E '^ERROR|^synth_paths' "$out/synth.log" | head -n 20 >&2 || tail -n 20 "$out/synth.log" >&2
  echo "synth_paths: $top failed" >&2
  exit 1
}

# Every report must be there
for report in estimate.txt ends.txt paths.txt; do
  if [ ! -s "$out/$report" ]; then
    echo "synth_paths: no $report in $out" >&2
    exit 1
  fi
done
summary=$(grep -E 'FLOW-04[0-5]\]' "$out/synth.log" || true)
if [ -z "$summary" ]; then
  echo "synth_paths: no timing summary in $out/synth.log" >&2
  exit 1
fi

# Keep the slack, the latest path and the estimated paths that end in the group
{
  echo "margin $margin ps on $*"
  echo "$summary"
  grep -E 'FLOW-046\]' "$out/synth.log" | head -n 1 || true
  grep -E '^Path from .* to .*/D:' "$out/estimate.txt" || true
} >"$out/summary.txt"
cat "$out/summary.txt"
if grep -qE 'FLOW-04[24]\]|is missed by' "$out/summary.txt"; then
  echo "synth_paths: $top misses the clock with the margin" >&2
  exit 2
fi
