# Per-corner timing and wiring of a routed layout unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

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
