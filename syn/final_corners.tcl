set corner_file $::env(REPORTS_DIR)/6_corners.rpt
set stream [open $corner_file w]

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $stream [format "corner %s setup_slack %.2f hold_slack %.2f" $corner $setup $hold]
}

# DESIGN RULES
set slew_count [sta::max_slew_violation_count]
set cap_count [sta::max_capacitance_violation_count]
puts $stream "slew_violations $slew_count"
puts $stream "capacitance_violations $cap_count"

# WORST SLEW
# The slack is in the library's time unit (ps), and the pins over a limit go to their own file.
puts $stream [format "slew_worst_slack %.2f" [sta::max_slew_check_slack]]
report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/6_slew.rpt

# RAM MACRO INPUTS
# Every input pin of a RAM macro is held to the edge of the macro tables, apart from the limits
# that the libraries carry, so a library without them still shows here. Slews are in the
# measure of the macro libraries, as in the slew check.
set macro_edge $::env(MACRO_SLEW_EDGE)
set rams [get_cells -hierarchical -filter "is_memory == 1"]
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}
set macro_pins 0
set macro_over 0
set macro_worst 0.0
set over_stream [open $::env(REPORTS_DIR)/6_macro_slew.rpt w]
set ram_pins {}
if { [llength $rams] > 0 } {
  set ram_pins [get_pins -of_objects $rams -filter "direction == input"]
}
foreach pin $ram_pins {
  incr macro_pins
  set slew [get_property $pin slew_max]
  if { $slew > $macro_worst } {
    set macro_worst $slew
  }
  if { $slew > $macro_edge } {
    incr macro_over
    puts $over_stream [format "%s %.1f" [get_full_name $pin] $slew]
  }
}
close $over_stream
puts $stream "macro_instances $macros"
puts $stream "ram_instances [llength $rams]"
puts $stream "macro_input_pins $macro_pins"
puts $stream [format "macro_input_edge %.1f" $macro_edge]
puts $stream "macro_input_slew_over $macro_over"
puts $stream [format "macro_input_slew_worst %.1f" $macro_worst]

# ROUTING
# A signal net with two pins or more and no wire counts as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $stream "unrouted_nets $unrouted"

# CELLS AND AREA
# Fillers, decaps and taps carry no logic, so they are left out of the count.
set physical_cells [find_physical_only_masters]
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_cells [$master getName]] >= 0 } {
    continue
  }
  incr cells
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] *
    [ord::dbu_to_microns [$master getHeight]] }]
}
puts $stream "cells $cells"
puts $stream [format "area %.1f" $area]
close $stream

set stream [open $corner_file r]
foreach line [split [string trim [read $stream]] "\n"] {
  puts "corners: $line"
}
close $stream
