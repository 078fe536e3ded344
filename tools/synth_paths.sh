#!/usr/bin/env bash
# Synthesis with margins on the paths into two register groups
# usage: tools/synth_paths.sh TOP FILELIST SDC OUTDIR MARGIN 'GROUP..' FROM_MARGIN 'FROM..' 'INSIDE..'
# GROUP names the first group. The second is every register of INSIDE that the FROM
# registers reach in one cycle, with its margin on the paths from them.
set -euo pipefail
if [ $# -ne 9 ]; then
  echo "synth_paths: usage: TOP FILELIST SDC OUTDIR MARGIN 'GROUP..' FROM_MARGIN 'FROM..' 'INSIDE..'" >&2
  exit 1
fi
top=$1
filelist=$2
sdc=$3
out=$4
margin=$5
group=$6
from_margin=$7
from=$8
inside=$9

tools=$(dirname "$0")
source "$tools/synth_libs.sh"
synth_find_libs synth_paths
synth_export_libs

mkdir -p "$out"
reports="estimate.txt ends.txt paths.txt decided_text.txt decided.txt decided_ends.txt decided_paths.txt decoder.txt decoder_paths.txt"
for report in summary.txt $reports; do
  rm -f "$out/$report"
done
echo "synth_paths: $top from $filelist"
echo "synth_paths: margin $margin ps into $group"
echo "synth_paths: margin $from_margin ps from $from into the registers of $inside"
SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)} gatesyn "$tools/synth_paths.tcl" \
  "$top" "$filelist" "$sdc" "$out" "$margin" "$group" "$from_margin" "$from" "$inside" \
  >"$out/synth.log" 2>&1 || {
  grep -E '^ERROR|^synth_paths' "$out/synth.log" | head -n 20 >&2 || tail -n 20 "$out/synth.log" >&2
  echo "synth_paths: $top failed" >&2
  exit 1
}

# Fail on a constraint that synthesis could not apply. The search of the group in the
# text warns under the same code, and that warning alone is expected.
unapplied=$(grep 'SDC-002' "$out/synth.log" | grep -v 'get_fanout follows the text' || true)
if [ -n "$unapplied" ]; then
  echo "$unapplied" | head -n 5 >&2
  echo "synth_paths: $top has constraints that were not applied" >&2
  exit 1
fi

# Every report must be there
for report in $reports; do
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
first=$(grep -E '^synth_paths: .* registers in the first group' "$out/synth.log" || true)
second=$(grep -E '^synth_paths: .* decoder registers, margin' "$out/synth.log" || true)
if [ -z "$first" ] || [ -z "$second" ]; then
  echo "synth_paths: no group count in $out/synth.log" >&2
  exit 1
fi

# Keep the groups, the slack, the latest path, the estimated paths that end in a
# register and the worst paths from the decoder
{
  echo "$first"
  echo "$second"
  echo "synth_paths: in the netlist, $(head -n 1 "$out/decided.txt") reached from the decoder"
  echo "$summary"
  grep -E 'FLOW-046\]' "$out/synth.log" | head -n 1 || true
  grep -E '^Path from .* to .*/D:' "$out/estimate.txt" || true
  cat "$out/decoder.txt"
} >"$out/summary.txt"
cat "$out/summary.txt"
if grep -qE 'FLOW-04[24]\]|is missed by' "$out/summary.txt"; then
  echo "synth_paths: $top misses the clock with the margins" >&2
  exit 2
fi
