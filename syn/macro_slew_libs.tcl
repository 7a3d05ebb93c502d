# ARGUMENTS
lassign $argv out_dir edge_ps
set libraries [lrange $argv 2 end]
if { $out_dir == "" || ![string is double -strict $edge_ps] || $libraries == {} } {
  puts stderr "usage: tclsh macro_slew_libs.tcl OUT_DIR EDGE_PS LIB..."
  exit 2
}
file mkdir $out_dir

set copies {}
foreach library $libraries {
  set stream [open $library r]
  set text [read $stream]
  close $stream

  # TIME UNIT
  if { ![regexp {time_unit\s*:\s*"1(ns|ps)"} $text -> unit] } {
    puts stderr "$library: no time unit of 1ns or 1ps"
    exit 1
  }
  set scale [expr { $unit == "ns" ? 1000.0 : 1.0 }]

  # TABLE EDGE
  # The copy takes the library's own edge, which must be the one that the report checks.
  if { ![regexp {default_max_transition\s*:\s*([0-9.eE+-]+)\s*;} $text -> edge] } {
    puts stderr "$library: no default_max_transition"
    exit 1
  }
  if { abs($edge * $scale - $edge_ps) > 0.01 } {
    puts stderr "$library: table edge [expr { $edge * $scale }] ps, not $edge_ps ps"
    exit 1
  }
  if { [regexp {max_transition\s*:} [regsub -all {default_max_transition} $text {}]] } {
    puts stderr "$library: already holds a pin limit"
    exit 1
  }

  # INPUT LIMITS
  # The libraries state their table edge only as default_max_transition, which the timer applies
  # to none of their input pins, so the copy sets it on every input pin and bus.
  set count [regsub -all {(\n(\s*)direction\s*:\s*input\s*;)} $text "\\1\n\\2max_transition : $edge;" text]
  if { $count == 0 } {
    puts stderr "$library: no input pin"
    exit 1
  }

  # The copy is written only when it changes, because every call of the flow's make reads this
  # file again and a new time stamp would start the stages anew.
  set copy [file join $out_dir [file tail $library]]
  set old ""
  if { [file exists $copy] } {
    set stream [open $copy r]
    set old [read $stream]
    close $stream
  }
  if { $old != $text } {
    set stream [open $copy.tmp w]
    puts -nonewline $stream $text
    close $stream
    file rename -force $copy.tmp $copy
  }
  lappend copies [file normalize $copy]
}

# PATHS OF THE COPIES
puts [join $copies " "]
