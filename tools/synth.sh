#!/usr/bin/env bash
# Synthesis of one top at the ASAP7 slow corner
# usage: tools/synth.sh [--from 'PATTERN..'] TOP FILELIST SDC OUTDIR [extra synthesis flags]
# --from lists the decoder's registers, whose three worst paths go into the summary
set -euo pipefail
from=
if [ "${1:-}" = "--from" ]; then
  from=$2
  shift 2
fi
top=$1
filelist=$2
sdc=$3
out=$4
shift 4

tools=$(dirname "$0")
source "$tools/synth_libs.sh"
synth_find_libs synth

# Keep the RAM macros as black boxes with their own timing
libs=()
for lib in "${synth_liberty[@]}"; do
  libs+=(--lib "$lib")
done
for macro in $synth_macros; do
  libs+=(--blackbox "$macro")
done

mkdir -p "$out"
rm -rf "$out/stages"
rm -f "$out/summary.txt" "$out/decoder.txt" "$out/decoder_paths.txt"
echo "synth: $top from $filelist"
gatesyn --top "$top" "${libs[@]}" --sdc "$sdc" --sdc-dir "$(dirname "$sdc")" --same-polarity \
  --threads "${SYNTH_THREADS:-$(nproc)}" --stat "$out/stat.txt" --stages "$out/stages" \
  -o "$out/$top.v" "$@" -f "$filelist" >"$out/synth.log" 2>&1 || {
  grep -E '^ERROR' "$out/synth.log" | head -n 20 >&2 || tail -n 20 "$out/synth.log" >&2
  echo "synth: $top failed" >&2
  exit 1
}

# Fail on a constraint that synthesis could not apply
if grep -q 'SDC-002' "$out/synth.log"; then
  grep 'SDC-002' "$out/synth.log" | head -n 5 >&2
  echo "synth: $top has constraints that were not applied" >&2
  exit 1
fi

# Time the netlist again for the worst paths from the decoder's registers
if [ -n "$from" ]; then
  echo "synth: paths from $from"
  synth_export_libs
  SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)} gatesyn "$tools/synth_starts.tcl" \
    "$top" "$out/$top.v" "$sdc" "$out" "$from" >"$out/starts.log" 2>&1 || {
    grep -E '^ERROR|^synth_starts' "$out/starts.log" | head -n 20 >&2 || tail -n 20 "$out/starts.log" >&2
    echo "synth: no paths from the decoder's registers for $top" >&2
    exit 1
  }
  if grep -q 'SDC-002' "$out/starts.log"; then
    grep 'SDC-002' "$out/starts.log" | head -n 5 >&2
    echo "synth: $top has constraints that were not applied when timed again" >&2
    exit 1
  fi
  if [ ! -s "$out/decoder.txt" ]; then
    echo "synth: no decoder.txt in $out" >&2
    exit 1
  fi
fi

# Keep the summary, the area and the latest paths
summary=$(grep -E 'FLOW-04[0-5]\]' "$out/synth.log" || true)
if [ -z "$summary" ]; then
  echo "synth: no timing summary in $out/synth.log" >&2
  exit 1
fi
{
  echo "$summary"
  grep -E 'FLOW-046\]' "$out/synth.log" | head -n 1 || true
  grep -iE '^ *(cells|area|chip area|total)' "$out/stat.txt" | head -n 4 || true
  if [ -n "$from" ]; then
    cat "$out/decoder.txt"
  fi
} >"$out/summary.txt"
cat "$out/summary.txt"
if grep -qE 'FLOW-04[24]\]|is missed by' "$out/summary.txt"; then
  echo "synth: $top misses the clock" >&2
  exit 2
fi
