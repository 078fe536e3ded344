#!/usr/bin/env bash
# Synthesis of one top at the ASAP7 slow corner
# usage: tools/synth.sh TOP FILELIST SDC OUTDIR [extra synthesis flags]
set -euo pipefail
top=$1
filelist=$2
sdc=$3
out=$4
shift 4

lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
macros="fakeram_256x128 fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64"

# Read the standard cells first, since the first library sets the time unit
libs=()
for kind in AO INVBUF OA SIMPLE SEQ; do
  lib=$(ls "$lib_dir"/asap7sc7p5t_${kind}_RVT_SS_nldm_2*.lib* 2>/dev/null | head -n 1)
  if [ -z "$lib" ]; then
    echo "synth: missing ASAP7 library $kind in $lib_dir" >&2
    exit 1
  fi
  libs+=(--lib "$lib")
done

# Keep the RAM macros as black boxes with their own timing
for macro in $macros; do
  if [ ! -f "$lib_dir/$macro.lib" ]; then
    echo "synth: missing macro library $macro.lib in $lib_dir" >&2
    exit 1
  fi
  libs+=(--lib "$lib_dir/$macro.lib" --blackbox "$macro")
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
