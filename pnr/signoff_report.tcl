# worst paths per corner and of the reset, as JSON for the report check
set reports $::env(REPORTS_DIR)
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    report_checks -path_delay $side -corner $corner -format json > $reports/6_paths_${corner}_${side}.json
    report_checks -from [get_ports rst_n] -path_delay $side -corner $corner -format json \
      > $reports/6_reset_${corner}_${side}.json
  }
}

# port paths, which carry the latency of the port clock, and the insertion delay of the clock tree
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    report_checks -from $data_inputs -path_delay $side -corner $corner -group_path_count 10 -format json \
      > $reports/6_inputs_${corner}_${side}.json
    report_checks -to [all_outputs] -path_delay $side -corner $corner -group_path_count 10 -format json \
      > $reports/6_outputs_${corner}_${side}.json
  }
  report_clock_latency -clocks clk -corner $corner > $reports/6_clock_latency_${corner}.rpt
}

# signal nets with more than one pin and no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}

set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

set report [open $reports/6_signoff.rpt w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "corners $::env(CORNERS)"
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"
close $report
