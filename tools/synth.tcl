proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top $::env(PD_TOP)
set out $::env(PD_OUT)
file mkdir $out

# LIBRARIES
set_thread_count [env_or PD_THREADS 8]
read_liberty -dont_use [env_or PD_DONT_USE ""] {*}$::env(PD_LIBS)

# SOURCES
set rtl_options [list -top $top -include $::env(PD_INCLUDE)]
foreach param [env_or PD_PARAMS ""] {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options -ignore_assertions {*}$::env(PD_SOURCES)

# HIERARCHY
# The modules of PD_KEEP stay whole, with the ports and nets of the text between them, so that a
# testbench monitor can bind to those nets in the netlist.
set keep [env_or PD_KEEP ""]
if {$keep ne ""} {
  set_keep_hierarchy -ports {*}$keep
}

# SETTINGS
# Every register holds the value of the source, so that the equivalence check can pair them.
set_design_rules -same_polarity
set_reset_inputs rst_n
# Gates before the synchronous resets where the cells would keep an unknown value, so that a
# four-state simulation of the netlist leaves reset with known state.
set_reset_gates -where_needed
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
# A memory of flops is allowed here so that the run finishes, and synth_memories.txt lists it.
set_memory_limit [env_or PD_MEMORY_LIMIT 1048576]

read_sdc $::env(PD_SDC)

# BUILD
file delete -force $out/stages
synthesize -stages $out/stages

# NETLIST AND REFERENCE
write_netlist $out/netlist.v
write_reference -findings $out/ref.findings $out/ref.v

# REPORTS
report_results > $out/synth_results.txt
report_cell_usage > $out/synth_cells.txt
report_design_area > $out/synth_area.txt
report_memories > $out/synth_memories.txt
report_worst_slack -max -digits 1 > $out/synth_setup_slack.txt
report_worst_slack -min -digits 1 > $out/synth_hold_slack.txt
report_tns -max -digits 1 > $out/synth_tns.txt
report_checks -path_count 20 -format end > $out/synth_endpoints.txt
report_checks -path_count 5 > $out/synth_paths.txt
report_estimate -path_count 4 > $out/synth_estimate.txt
