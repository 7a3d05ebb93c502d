# SLEW AND LOAD REPAIR AFTER TIMING REPAIR
# Timing repair after global routing rebuffers and rebuilds logic without regard to the slew
# limit, and the worst of the pins it left over the limit stayed over after extraction. Slew is
# repaired once more with SLEW_MARGIN on the global-route parasitics, and the cells that moved
# are legalized and their nets routed again.
estimate_parasitics -global_routing
global_route -start_incremental
repair_design -slew_margin $::env(SLEW_MARGIN) -verbose
detailed_placement
check_placement -verbose
global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_slew_repair.rpt
estimate_parasitics -global_routing
