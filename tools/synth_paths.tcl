# Synthesis at the ASAP7 slow corner with margins on two register groups
# usage: gatesyn tools/synth_paths.tcl TOP FILELIST SDC OUTDIR MARGIN 'GROUP..' FROM_MARGIN 'FROM..' 'INSIDE..'
#
# The first group is named by patterns, and the margin holds on every path into it.
# The second group is every register inside the INSIDE patterns that the FROM registers
# reach in one cycle, and its margin holds on the paths from the FROM registers. The
# margin names every register of INSIDE, since the search of the text misses registers
# that an array write port loads, and the group is listed from the netlist.

source [file join [file dirname [info script]] synth_libs.tcl]

if {[llength $argv] != 9} {
  puts stderr "synth_paths: usage: TOP FILELIST SDC OUTDIR MARGIN 'GROUP..' FROM_MARGIN 'FROM..' 'INSIDE..'"
  exit 1
}
lassign $argv top filelist sdc out margin group from_margin from inside
if {[llength $group] == 0 || [llength $from] == 0 || [llength $inside] == 0} {
  puts stderr "synth_paths: a register pattern list is empty"
  exit 1
}

set macros [synth_read_libs synth_paths]

# Take the sources and include folders from the file list
set sources {}
set includes {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*?)\+?$} $word -> dir]} {
    lappend includes -include $dir
  } else {
    lappend sources $word
  }
}
close $handle

set boxes {}
foreach macro $macros {
  lappend boxes -blackbox $macro
}
read_rtl -top $top {*}$includes {*}$boxes {*}$sources

# Build as tools/synth.sh does
set threads 2
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}
set_thread_count $threads
set_design_rules -same_polarity
read_sdc $sdc

# Ask for the margin on every path into the first group
set ends [synth_registers synth_paths $group]
puts "synth_paths: $top from $filelist, [llength $ends] registers in the first group, margin $margin ps"
set_path_margin $margin -to $ends

# Ask for the second margin on every path from the decoder into the owners' registers,
# which covers the group whatever the search below finds in the text
set starts [synth_registers synth_paths $from]
set owners {}
foreach cell [synth_registers synth_paths $inside] {
  if {![get_property $cell is_hierarchical] && ![get_property $cell is_macro]} {
    lappend owners $cell
  }
}
if {[llength $owners] == 0} {
  puts stderr "synth_paths: no register fits $inside"
  exit 1
}
set_path_margin $from_margin -from $starts -to $owners

# Find the second group in the text
set reached [synth_reached $starts $inside]
if {[llength $reached] == 0} {
  puts stderr "synth_paths: the decoder's registers reach no register of $inside"
  exit 1
}
file mkdir $out
synth_write_group $out/decided_text.txt $reached
puts "synth_paths: [llength $starts] decoder registers, margin $from_margin ps on their paths into the [llength $owners] registers of $inside, of which the text shows [llength $reached] reached"
synthesize

# Keep the paths behind the estimate
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt

# Time the first group as it was found before synthesis
set ends {}
foreach pattern $group {
  lappend ends {*}[get_cells -quiet $pattern]
}
if {[llength $ends] == 0} {
  puts stderr "synth_paths: no register of the first group is left after synthesis"
  exit 1
}
report_checks -to $ends -path_count 20 -format end -digits 1 > $out/ends.txt
report_checks -to $ends -path_count 3 -digits 1 > $out/paths.txt

# Find the second group again in the netlist and time its paths from the decoder
set starts {}
foreach pattern $from {
  lappend starts {*}[get_cells -quiet $pattern]
}
if {[llength $starts] == 0} {
  puts stderr "synth_paths: no decoder register is left after synthesis"
  exit 1
}
set reached [synth_reached $starts $inside]
if {[llength $reached] == 0} {
  puts stderr "synth_paths: the decoder's registers reach no register of $inside after synthesis"
  exit 1
}
synth_write_group $out/decided.txt $reached
report_checks -from $starts -to $reached -path_count 20 -format end -digits 1 > $out/decided_ends.txt
report_checks -from $starts -to $reached -path_count 3 -digits 1 > $out/decided_paths.txt

# List the three worst paths from the decoder's registers to any end
synth_write_starts synth_paths $out/decoder_paths.txt $out/decoder.txt $starts 3
puts "synth_paths: estimate in $out/estimate.txt, group ends in $out/ends.txt and $out/decided_ends.txt"
