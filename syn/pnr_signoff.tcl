# Sign-off figures of the routed slice, one line each in SIGNOFF_REPORT

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(SIGNOFF_REPORT) w]
set paths $::env(REPORTS_DIR)/7_signoff_paths.rpt
file delete $paths

# Setup and hold at each corner, in the library's unit (ps)
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 3]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 3]
    puts $report [format "%s_%s_wns %.1f" $corner $check [expr {min($worst, 0.0)}]]
    puts $report [format "%s_%s_tns %.1f" $corner $check $total]
    puts $report [format "%s_%s_slack %.1f" $corner $check $worst]
    report_checks -path_delay $min_max -scenes $corner -group_path_count 20 \
      -format end >> $paths
    report_checks -path_delay $min_max -scenes $corner -group_path_count 5 \
      -fields {fanout capacitance slew} >> $paths
  }
}

# Clock tree insertion delay at the registers
foreach corner $::env(CORNERS) {
  with_output_to_variable latency_report \
    {report_clock_latency -clocks [get_clocks clk] -scenes $corner}
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $latency_report -> low high]} {
    error "no clock latency in the report of corner $corner"
  }
  puts $report [format "%s_clock_latency_min %.1f" $corner $low]
  puts $report [format "%s_clock_latency_max %.1f" $corner $high]
}

# Hold buffers that repair inserted, by their instance names
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[string match hold* [$inst getName]]} {
    incr hold_buffers
  }
}
puts $report "hold_buffers $hold_buffers"

# Nets with two or more pins and no wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# Design rules on the final wiring
set drc_file $::env(REPORTS_DIR)/7_signoff_drc.rpt
drt::check_drc -output_file $drc_file
set drc_count 0
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  foreach line [split [read $handle] "\n"] {
    if {[string match -nocase "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $handle
}
puts $report "drc_violations $drc_count"

# Size
set instances [[ord::get_db_block] getInsts]
set macros 0
set cells 0
foreach inst $instances {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area_um2 %.0f" [expr {[rsz::design_area] * 1e12}]]
close $report
