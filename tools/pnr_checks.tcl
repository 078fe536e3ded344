# Wiring and design-rule checks of a final layout, sourced by syn/signoff.tcl

# Count opens, dead ends, rings and joints by metal alone
puts "signoff: wiring faults [check_wiring]"

# Check the design rules as the router does
set report $::env(REPORTS_DIR)/signoff_drc.rpt
drt::check_drc -output_file $report -fixed_pairs off
set handle [open $report r]
puts "signoff: drc [regexp -all -line {^violation type:} [read $handle]]"
close $handle
