# Synthesis at the ASAP7 slow corner with a margin on the paths into a register group
# usage: gatesyn tools/synth_paths.tcl TOP FILELIST SDC OUTDIR MARGIN PATTERN..

if {[llength $argv] < 6} {
  puts stderr "synth_paths: usage: TOP FILELIST SDC OUTDIR MARGIN PATTERN.."
  exit 1
}
lassign $argv top filelist sdc out margin
set patterns [lrange $argv 5 end]

source [file join [file dirname [info script]] synth_libs.tcl]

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

# Ask for the margin on every path into the group
set ends {}
foreach pattern $patterns {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    puts stderr "synth_paths: no register fits $pattern"
    exit 1
  }
  lappend ends {*}$cells
}
puts "synth_paths: $top from $filelist, [llength $ends] registers in the group, margin $margin ps"
set_path_margin $margin -to $ends
synthesize

# Keep the paths behind the estimate and the ideal timing of the group
file mkdir $out
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
set ends {}
foreach pattern $patterns {
  lappend ends {*}[get_cells -quiet $pattern]
}
if {[llength $ends] == 0} {
  puts stderr "synth_paths: no register of the group is left after synthesis"
  exit 1
}
report_checks -to $ends -path_count 20 -format end -digits 1 > $out/ends.txt
report_checks -to $ends -path_count 3 -digits 1 > $out/paths.txt
puts "synth_paths: estimate in $out/estimate.txt, group ends in $out/ends.txt"
