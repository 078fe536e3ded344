#!/usr/bin/env bash
# Layout of one unit under the stock flow, with sign-off checks
# usage: tools/pnr.sh UNIT FILELIST OUTDIR CLOCK_PS
set -uo pipefail
unit=$1
filelist=$(realpath "$2")
out=$3
clock=${4:-}
root=$(realpath "$(dirname "$0")/..")
tools=$root/tools
flow_home=${FLOW_HOME:-/opt/orfs/flow}
pnr_exe=${PNR_EXE:-/usr/local/bin/laypnr}
cores=${PNR_CORES:-$(nproc)}

# PNR_CHECKS_ONLY=1 keeps an earlier layout and redoes the corner timing and the equivalence
# check, against a reference written anew from the RTL
checks_only=${PNR_CHECKS_ONLY:-0}
mkdir -p "$out"
out=$(realpath "$out")
failed=$out/failed_steps.txt
rm -f "$failed"
if [ "$checks_only" = 1 ] && [ -f "$out/results/asap7/$unit/base/6_final.odb" ]; then
  rm -rf "$out"/eq/{eqcheck.work.*,rc,run.log,report.json,eq.log,job.yaml,ref.log,in} "$out"/{signoff,signoff_make,ref_make}.log \
    "$out/summary.txt"
else
  checks_only=0
  rm -rf "$out"/{netlist,eq,logs,objects,reports,results} "$out"/*.log "$out/summary.txt"
fi

# The stock flow's steps share outputs, so run it alone and serially
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$out" -f "$flow_home/Makefile" -f "$tools/pnr.mk"
  DESIGN_CONFIG="$root/syn/config.mk" NEL_UNIT="$unit" NEL_FILELIST="$filelist"
  NEL_TOOLS="$tools" NEL_ROOT="$root" WORK_HOME="$out" NUM_CORES="$cores")

step() {
  echo "pnr: $unit: $1"
}

# Note a failed step, which fails the summary
fail_step() {
  echo "pnr: $unit: $1" >&2
  echo "$1" >>"$failed"
}

# Synthesize for the flow and write the reference for the equivalence check
if [ "$checks_only" = 0 ]; then
  step "synthesis"
  "${flow[@]}" nel_netlist >"$out/synth_make.log" 2>&1 || fail_step "synthesis failed (netlist/synth.log)"
fi
if [ -f "$out/netlist/$unit.v" ]; then
  step "reference for the equivalence check"
  "${flow[@]}" nel_reference >"$out/ref_make.log" 2>&1 || fail_step "reference failed (eq/ref.log)"
  if [ "$checks_only" = 0 ]; then
    # Place and route from the synthesized netlist
    step "place and route"
    "${flow[@]}" OPENROAD_EXE="$pnr_exe" SYNTH_NETLIST_FILES="$out/netlist/$unit.v" \
      finish >"$out/flow.log" 2>&1 || fail_step "layout flow failed (flow.log)"
  fi

  # Time both corners on the extracted layout and look for open nets
  if [ -f "$out/results/asap7/$unit/base/6_final.odb" ]; then
    step "corners and wiring"
    "${flow[@]}" OPENROAD_EXE="$pnr_exe" nel_signoff >"$out/signoff_make.log" 2>&1 ||
      fail_step "corner timing failed (signoff.log)"
  fi

  # Prove the routed netlist equal to the RTL
  if [ -f "$out/results/asap7/$unit/base/6_final.v" ] && [ -f "$out/eq/in/ref.v" ]; then
    step "equivalence of the routed netlist"
    cp "$out/results/asap7/$unit/base/6_final.v" "$out/eq/in/net.v"
    cp -r "$out/netlist/stages" "$out/eq/in/stages"
    libs=$("${flow[@]}" -s nel_print_libs)

    # Values that the RTL leaves unknown (reads past an array's end) may take any value in the
    # netlist, as the reference writer advises, and the summary lists them
    golden_x=free
    if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/eq/in/ref.v.found"; then
      golden_x=dont_care
      step "unknown values of the RTL taken as don't-care: $(grep -cE '^(x|undriven|full_case|parallel_case) ' "$out/eq/in/ref.v.found")"
    fi
    {
      echo "input_paths:"
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/net.v', 'in/ref.v.boxes']"
      echo "verilog_design1_top: '$unit'"
      echo "verilog_design2_top: '$unit'"
      echo "liberty_files: ['$(echo $libs | sed "s/ /', '/g")']"
      echo "mode: replace"
      echo "golden_x: $golden_x"
      echo "coarse_cells: true"
      echo "clock: ['clk']"
      echo "hints: ['in/stages']"
      echo "report_json: 'report.json'"
      echo "log_file: 'eq.log'"
      echo "threads: $cores"
      echo "budget_wall_s: ${EQ_WALL_S:-3600}"
    } >"$out/eq/job.yaml"
    (cd "$out/eq" && eqcheck --config job.yaml >run.log 2>&1
      echo $? >rc)
  fi
fi

# Summarize, failing on any missing or failing figure
python3 "$tools/pnr_report.py" "$unit" "$out" "$clock"
