#!/usr/bin/env bash
# Synthesis of one top at the ASAP7 slow corner
# usage: tools/synth.sh [--from 'PATTERN..'] [--clock PS] TOP FILELIST SDC OUTDIR [extra synthesis flags]
# --from lists the decoder's registers, whose three worst paths go into the summary
# --clock gives the rated period, which the constraints must set
set -euo pipefail
from=
clock=
while [ "${1:-}" = "--from" ] || [ "${1:-}" = "--clock" ]; do
  case $1 in
    --from) from=$2 ;;
    --clock)
      clock=$2
      if ! [[ $clock =~ ^[0-9]+$ ]]; then
        echo "synth: --clock needs the rated period in ps, not '$clock'" >&2
        exit 1
      fi
      ;;
  esac
  shift 2
done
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
rm -f "$out/summary.txt" "$out/decoder.txt" "$out/decoder_paths.txt" "$out/$top.v" "$out/stat.txt" \
  "$out/synth.log" "$out/starts.log"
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

# Fail on registers that no clock reaches and on ports without delays, which are not timed
if grep -qE 'SDC-00[36]' "$out/synth.log"; then
  grep -E 'SDC-00[36]' "$out/synth.log" | head -n 5 >&2
  echo "synth: $top has registers or ports that are not timed" >&2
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

# Read the result line in full: one clock, met or missed by so many ps
result=$(grep -E 'FLOW-040\]' "$out/synth.log" || true)
pattern='^Note: \[FLOW-040\] [0-9]+ cells, [0-9]+ of them registers, area [0-9.]+; the clock of ([0-9]+) ps is (met with [0-9]+ ps to spare|missed by [0-9]+ ps), by an estimate of the layout'
if [ "$(printf '%s\n' "$result" | grep -c .)" != 1 ] || ! [[ $result =~ $pattern ]]; then
  echo "synth: unparsed result in $out/synth.log: $result" >&2
  exit 1
fi
period=${BASH_REMATCH[1]}
unknown=$(grep -oE 'FLOW-04[0-9]' "$out/synth.log" | grep -vE 'FLOW-04[0-8]' | sort -u || true)
if [ -n "$unknown" ]; then
  echo "synth: result codes that this script does not read: $unknown" >&2
  exit 1
fi
if [ -n "$clock" ] && [ "$period" != "$clock" ]; then
  echo "synth: $top is timed at $period ps, not at the rated $clock ps" >&2
  exit 1
fi
if grep -qE 'FLOW-04[24]\]|is missed by' "$out/summary.txt"; then
  echo "synth: $top misses the clock" >&2
  exit 2
fi
