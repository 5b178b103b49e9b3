# Routed timing at both corners from the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set summary [open $::env(KUL_SUMMARY) a]
foreach scene {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -group_path_count 1 -scenes $scene]
    if { [llength $ends] == 0 } {
      puts $summary "routed_${check}_slack_[string tolower $scene] none"
    } else {
      # One path per group comes back, so take the smallest slack
      set slack [lindex [lsort -real [lmap end $ends { $end slack }]] 0]
      set slack [expr { $slack * 1e12 }]
      puts $summary [format "routed_%s_slack_%s %.1f" $check [string tolower $scene] $slack]
    }
    report_checks -path_delay $delay -scenes $scene -format full -fields {fanout net} \
      > $::env(REPORTS_DIR)/route_${check}_[string tolower $scene].rpt
  }
}

# Instances and cell area without the filler cells
set block [ord::get_db_block]
set fillers [split $::env(FILL_CELLS)]
set dbu [$block getDbUnitsPerMicron]
set instances 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $fillers [$master getName]] >= 0 } {
    continue
  }
  incr instances
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] }]
}
puts $summary "routed_instances $instances"
puts $summary [format "routed_area %.1f" [expr { $area / $dbu / $dbu }]]
puts $summary "routed_all_nets [expr { [design_is_routed] ? {yes} : {no} }]"
close $summary
