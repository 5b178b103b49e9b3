# Post-synthesis timing at the slow corner, summarized for scripts/synth.sh
source $::env(SCRIPTS_DIR)/load.tcl

# A unit timed by parts reads its own netlist with the timing model and a pin-only LEF
# of each part in its place. KUL_MODEL_STAGE picks the models of the parts before
# buffering (raw) or after it (buffered).
set part_models {}
if { [string trim $::env(KUL_MODELS)] != "" } {
  foreach model $::env(KUL_MODELS) {
    set lib $model/model_$::env(KUL_MODEL_STAGE).lib
    append ::env(WC_LIB_FILES) " $lib"
    append ::env(BC_LIB_FILES) " $lib"
    set part [file tail [file dirname $model]]
    append ::env(ADDITIONAL_LEFS) " $model/$part.lef"
    set counts [open $model/counts]
    dict set part_models $part [read $counts]
    close $counts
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

# Cells and area, with the cells, macros and area of each part that a model stands in for
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if { [dict exists $part_models $name] } {
    set counts [dict get $part_models $name]
    incr cells [dict get $counts cells]
    incr macros [dict get $counts macros]
    set area [expr { $area + [dict get $counts area] }]
    continue
  }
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
set reports $::env(REPORTS_DIR)
set pass $::env(KUL_PASS)
set top [$block getName]
set model_dir $::env(KUL_MODEL_DIR)

# Timing model of the unit at WC, with a LEF that holds only its pins so that OpenROAD
# can link it. The LEF size gives the model the unit's cell area. The fast corner reads
# the same model, so a unit timed by parts has no meaningful BC figure.
proc write_model { stage } {
  global block area cells macros top model_dir
  write_timing_model -scene WC -library_name ${top}_$stage -cell_name $top \
    $model_dir/model_$stage.lib
  set counts [open $model_dir/counts w]
  puts $counts "cells $cells macros $macros area $area"
  close $counts
  set side [format %.3f [expr { sqrt($area) }]]
  # OpenROAD names a LEF library after its file, so each part's LEF needs its own name
  set lef [open $model_dir/$top.lef w]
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

# Before buffering. A unit timed by parts takes these figures from a run of its own with
# the parts' models before buffering (pass raw), and the rest from a second run with
# the models after buffering (pass buffered).
if { $pass != "buffered" } {
  summarize $summary "" [find_timing_paths -path_delay max -group_path_count 1 -scenes WC]
  summarize $summary "internal_" [find_timing_paths -path_delay max -group_path_count 1 \
    -scenes WC -path_group clk]

  # The buffering below can take longer than the rest on a large netlist, so the
  # figures before it are written out first
  flush $summary

  report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
    -fields {fanout net} > $reports/synth_setup_wc.rpt
  report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
    -fields {fanout net} -path_group clk > $reports/synth_setup_internal_wc.rpt
  report_checks -path_delay max -scenes BC -format full -fields {fanout net} \
    > $reports/synth_setup_bc.rpt
  report_checks -path_delay min -scenes BC -format full -fields {fanout net} \
    > $reports/synth_hold_bc.rpt
  report_tns -max > $reports/synth_tns.rpt
  if { $model_dir != "" } {
    write_model raw
  }
}
if { $pass == "raw" } {
  close $summary
  exit
}

# The netlist comes out of Yosys with nets of a few hundred loads, such as a RAM address
# bit that reaches every macro of a line buffer, and an unbuffered net like that alone
# costs several nanoseconds. Placement buffers them, so we also time the design after the
# resizer's pre-placement buffering, in memory only.
repair_design -pre_placement
summarize $summary "buffered_" [find_timing_paths -path_delay max -group_path_count 1 -scenes WC]
summarize $summary "buffered_internal_" [find_timing_paths -path_delay max -group_path_count 1 \
  -scenes WC -path_group clk]
flush $summary
report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
  -fields {fanout net} > $reports/synth_setup_buffered_wc.rpt
report_checks -path_delay max -scenes WC -group_path_count 5 -format full \
  -fields {fanout net} -path_group clk > $reports/synth_setup_buffered_internal_wc.rpt
if { $model_dir != "" } {
  write_model buffered
}
close $summary
