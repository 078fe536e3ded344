# ASAP7 libraries of the slow corner for gatesyn
# Sourced by synth.sh and synth_paths.sh, which hand the lists on to their Tcl scripts

synth_lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
synth_cell_kinds="AO INVBUF OA SIMPLE SEQ"
synth_macros="fakeram_256x128 fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64"

# Resolve the Liberty files into synth_liberty, standard cells first, since the
# first library sets the time unit. The RAM macros come last.
synth_find_libs() {
  local tool=$1 kind lib macro
  synth_liberty=()
  for kind in $synth_cell_kinds; do
    lib=$(ls "$synth_lib_dir"/asap7sc7p5t_${kind}_RVT_SS_nldm_2*.lib* 2>/dev/null | head -n 1)
    if [ -z "$lib" ]; then
      echo "$tool: missing ASAP7 library $kind in $synth_lib_dir" >&2
      return 1
    fi
    synth_liberty+=("$lib")
  done
  for macro in $synth_macros; do
    if [ ! -f "$synth_lib_dir/$macro.lib" ]; then
      echo "$tool: missing macro library $macro.lib in $synth_lib_dir" >&2
      return 1
    fi
    synth_liberty+=("$synth_lib_dir/$macro.lib")
  done
}

# Hand the files and the macro names to a gatesyn script
synth_export_libs() {
  export SYNTH_LIBERTY="${synth_liberty[*]}"
  export SYNTH_MACROS="$synth_macros"
}
