# Post-synthesis timing at the slow corner, summarized for scripts/synth.sh
source $::env(SCRIPTS_DIR)/load.tcl

# A unit timed by parts reads its own netlist with the timing model and a pin-only LEF
# of each part in its place
if { [string trim $::env(KUL_MODELS)] != "" } {
  foreach model $::env(KUL_MODELS) {
    append ::env(WC_LIB_FILES) " $model/model_wc.lib"
    append ::env(BC_LIB_FILES) " $model/model_wc.lib"
    append ::env(ADDITIONAL_LEFS) " $model/model.lef"
  }
  load_design 1_2_yosys.v 1_synth.sdc
} else {
  load_design 1_synth.odb 1_synth.sdc
}

# Resets are still one unbuffered net, so recovery and removal wait for placement
set sta_recovery_removal_checks_enabled 0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set summary [open $::env(KUL_SUMMARY) w]

# Cells and area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $area]

# A part without a clock port has only the SDC's virtual clock, against which its port
# delays are set, so its paths from inputs to outputs are still timed.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
if { [llength $clock_ports] > 0 } {
  puts $summary "clock [join $clock_ports { }]"
} else {
  puts $summary "clock virtual"
}

# Worst setup path at WC, over all paths and over the internal ones (group clk)
proc summarize { summary prefix ends } {
  if { [llength $ends] == 0 } {
    puts $summary "${prefix}slack none"
    return
  }
  # One path comes back per group, in group order, so take the smallest slack
  set worst [lindex $ends 0]
  foreach end $ends {
    if { [$end slack] < [$worst slack] } {
      set worst $end
    }
  }
  set pins [lreverse [[$worst path] pins]]

  # A path from a register starts at the clock port, so begin at the register pin
  if { [get_full_name [lindex $pins 0]] in $::clock_ports } {
    set pins [lrange $pins 1 end]
  }
  set start [lindex $pins 0]
  puts $summary [format "${prefix}slack %.1f" [expr { [$worst slack] * 1e12 }]]
  puts $summary "${prefix}startpoint [get_full_name $start]"
  puts $summary "${prefix}endpoint [get_full_name [$worst pin]]"

  set stages {}
  foreach pin [lrange $pins 1 end] {
    if { [$pin is_top_level_port] || [sta::pin_direction $pin] != "output" } {
      continue
    }
    if { [$start is_top_level_port] || [$pin instance] != [$start instance] } {
      lappend stages [regsub {_ASAP7_75t_[A-Z]+$} [get_property [$pin instance] ref_name] {}]
    }
  }
  puts $summary "${prefix}logic_levels [llength $stages]"
  puts $summary "${prefix}logic [join $stages { }]"
}

group_path -name ports -from [all_inputs]
group_path -name ports -to [all_outputs]
summarize $summary "" [find_timing_paths -path_delay max -group_path_count 1 -scenes WC]
summarize $summary "internal_" [find_timing_paths -path_delay max -group_path_count 1 -scenes WC \
  -path_group clk]

# The buffering below can take longer than the rest on a large netlist, so the figures
# before it are written out first
flush $summary

# Full reports
set reports $::env(REPORTS_DIR)
report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
  -fields {fanout net} > $reports/synth_setup_wc.rpt
report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
  -fields {fanout net} -path_group clk > $reports/synth_setup_internal_wc.rpt
report_checks -path_delay max -scenes BC -format full -fields {fanout net} \
  > $reports/synth_setup_bc.rpt
report_checks -path_delay min -scenes BC -format full -fields {fanout net} \
  > $reports/synth_hold_bc.rpt
report_tns -max > $reports/synth_tns.rpt

# The netlist comes out of Yosys with nets of a few hundred loads, such as a RAM address
# bit that reaches every macro of a line buffer, and an unbuffered net like that alone
# costs several nanoseconds. Placement buffers them, so we also time the design after the
# resizer's pre-placement buffering, in memory only.
repair_design -pre_placement
summarize $summary "buffered_" [find_timing_paths -path_delay max -group_path_count 1 -scenes WC]
close $summary
report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
  -fields {fanout net} > $reports/synth_setup_buffered_wc.rpt

# Timing model of the buffered unit at WC, with a LEF that holds only its pins so that
# OpenROAD can link it. The LEF size gives the model the unit's cell area. The fast
# corner reads the same model, so a unit timed by parts has no meaningful BC figure.
if { $::env(KUL_MODEL_DIR) != "" } {
  set top [$block getName]
  set models $::env(KUL_MODEL_DIR)
  write_timing_model -scene WC -library_name ${top}_wc -cell_name $top $models/model_wc.lib
  set side [format %.3f [expr { sqrt($area) }]]
  set lef [open $models/model.lef w]
  puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
  puts $lef "MACRO $top\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE $side BY $side ;"
  foreach bterm [$block getBTerms] {
    set name [$bterm getName]
    puts $lef "  PIN $name\n    DIRECTION [$bterm getIoType] ;\n    USE SIGNAL ;"
    puts $lef "    PORT\n      LAYER M4 ;\n        RECT 0 0 0.024 0.024 ;\n    END\n  END $name"
  }
  puts $lef "END $top\n\nEND LIBRARY"
  close $lef
}
