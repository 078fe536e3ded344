#!/usr/bin/env bash
# Synthesis of one top at the ASAP7 slow corner
# usage: tools/synth.sh TOP FILELIST SDC OUTDIR [extra synthesis flags]
set -euo pipefail
top=$1
filelist=$2
sdc=$3
out=$4
shift 4

source "$(dirname "$0")/synth_libs.sh"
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
} >"$out/summary.txt"
cat "$out/summary.txt"
if grep -qE 'FLOW-04[24]\]|is missed by' "$out/summary.txt"; then
  echo "synth: $top misses the clock" >&2
  exit 2
fi
