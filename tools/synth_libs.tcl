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

# Collect the registers that fit each pattern and fail on a pattern that fits none
proc synth_registers {tool patterns} {
  set found {}
  foreach pattern $patterns {
    set cells [get_cells -quiet $pattern]
    if {[llength $cells] == 0} {
      puts stderr "$tool: no register fits $pattern"
      exit 1
    }
    puts "$tool: [llength $cells] registers fit $pattern"
    lappend found {*}$cells
  }
  return [lsort -unique $found]
}

# Find the registers that the outputs of starts reach in one cycle, inside the given patterns
proc synth_reached {starts inside} {
  set outputs [get_pins -quiet -of_objects $starts -filter "direction == output"]
  if {[llength $outputs] == 0} {
    return {}
  }
  set reached {}
  foreach cell [get_fanout -from $outputs -endpoints_only -only_cells] {
    set name [get_full_name $cell]
    foreach pattern $inside {
      if {[string match $pattern $name]} {
        lappend reached $cell
        break
      }
    }
  }
  return [lsort -unique $reached]
}

# Strip the cell tag and the bit indexes from a register name
proc synth_register_name {cell} {
  set name [get_full_name $cell]
  regsub {\$[^.]*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Write a group as bit counts by register, the largest module paths last
proc synth_write_group {file cells} {
  array set bits {}
  foreach cell $cells {
    set name [synth_register_name $cell]
    if {![info exists bits($name)]} {
      set bits($name) 0
    }
    incr bits($name)
  }
  set handle [open $file w]
  puts $handle "[llength $cells] register bits in [array size bits] registers"
  foreach name [lsort [array names bits]] {
    puts $handle [format "%6d %s" $bits($name) $name]
  }
  close $handle
}

# Write the worst paths from starts in full to raw, and one line each (start, end
# and slack) to file
proc synth_write_starts {tool raw file starts count} {
  report_checks -from $starts -path_count $count -digits 1 > $raw
  report_checks -from $starts -path_count $count -format end -digits 1 > $file.ends
  set handle [open $file.ends r]
  set text [read $handle]
  close $handle
  file delete $file.ends
  set lines {}
  foreach line [split $text "\n"] {
    if {[string trim $line] eq ""} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
      puts stderr "$tool: unparsed report line: $line"
      exit 1
    }
    lappend lines "path from the decoder: [synth_pin_register $start] to [synth_pin_register $end], slack $slack"
  }
  if {[llength $lines] == 0} {
    puts stderr "$tool: no timed path starts at the decoder's registers"
    exit 1
  }
  set handle [open $file w]
  puts $handle [join $lines "\n"]
  close $handle
}

# Name the register of a pin without its cell tag
proc synth_pin_register {pin} {
  regsub {/[A-Za-z0-9_]+$} $pin {} name
  regsub {\$[^.]*$} $name {} name
  return $name
}
