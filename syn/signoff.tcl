# Per-corner timing and wiring of a routed layout unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Report the period of every clock
foreach clock [all_clocks] {
  puts [format "signoff: clock %s period %.1f" [get_full_name $clock] [get_property $clock period]]
}

# Look for ports without min and max delays, endpoints that are not timed and
# registers without a clock
if { [check_setup -verbose] } {
  puts "signoff: constraints complete"
} else {
  puts "signoff: constraints incomplete"
}

# List the timing exceptions as the timer holds them
set written $::env(REPORTS_DIR)/signoff.sdc
write_sdc $written
set handle [open $written r]
set exceptions 0
foreach line [split [read $handle] "\n"] {
  if { [regexp {^(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis|set_clock_groups)\M} $line] } {
    incr exceptions
    puts "signoff: exception $line"
  }
}
close $handle
puts "signoff: exceptions $exceptions"

# Report worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "signoff: corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Count signal nets that join two or more pins and carry no wire
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in { POWER GROUND } } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts "signoff: unrouted net [$net getName]"
  }
}
puts "signoff: nets $nets unrouted $unrouted"

# Check the final layout's wiring for opens and its design rules as the router
# reads them, since fill and the last steps come after the router's own count.
# The checks use commands of the layout tool, so they are sourced from the file
# that NEL_LAYOUT_CHECKS names, and the summary fails without their figures.
if { [info exists ::env(NEL_LAYOUT_CHECKS)] } {
  source $::env(NEL_LAYOUT_CHECKS)
}

# Report the three worst setup paths from the arithmetic decoder at the slow corner
set decoder [get_cells -quiet {*u_ade.range_reg* *u_ade.offset_reg* *u_ade.mult* *u_feed.off_reg*}]
if { [llength $decoder] > 0 } {
  set paths [find_timing_paths -from $decoder -path_delay max -corner WC \
    -group_path_count 3 -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach path $paths {
    puts [format "signoff: decoder path %s to %s slack %.1f" \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [get_property $path slack]]
  }
}
