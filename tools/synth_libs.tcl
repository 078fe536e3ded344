# ASAP7 libraries for gatesyn scripts, as tools/synth_libs.sh resolved them

# Read the Liberty files in the order given
proc synth_read_libs {tool} {
  global env
  foreach name {SYNTH_LIBERTY SYNTH_MACROS} {
    if {![info exists env($name)] || [string trim $env($name)] eq ""} {
      puts stderr "$tool: no $name in the environment; run the script through its shell wrapper"
      exit 1
    }
  }
  foreach lib $env(SYNTH_LIBERTY) {
    if {![file exists $lib]} {
      puts stderr "$tool: missing library $lib"
      exit 1
    }
    read_liberty $lib
  }
  return $env(SYNTH_MACROS)
}
