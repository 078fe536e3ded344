# Worst paths of a synthesized netlist from a set of registers
# usage: gatesyn tools/synth_starts.tcl TOP NETLIST SDC OUTDIR 'PATTERN..'

source [file join [file dirname [info script]] synth_libs.tcl]

if {[llength $argv] != 5} {
  puts stderr "synth_starts: usage: TOP NETLIST SDC OUTDIR 'PATTERN..'"
  exit 1
}
lassign $argv top netlist sdc out from

synth_read_libs synth_starts
set threads 2
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}
set_thread_count $threads

# Time the netlist as it stands
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc -read_dir [file dirname $sdc] $sdc

# List the three worst paths from the registers
set starts [synth_registers synth_starts $from]
puts "synth_starts: $top, [llength $starts] start registers"
synth_write_starts synth_starts $out/decoder_paths.txt $out/decoder.txt $starts 3
puts "synth_starts: worst paths from the start registers in $out/decoder.txt"
