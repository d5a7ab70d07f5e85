# worst paths per corner and of the reset, as JSON for the report check
set reports $::env(REPORTS_DIR)
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    report_checks -path_delay $side -corner $corner -format json > $reports/6_paths_${corner}_${side}.json
    report_checks -from [get_ports rst_n] -path_delay $side -corner $corner -format json \
      > $reports/6_reset_${corner}_${side}.json
  }
}

# port paths, whose far end is the clock at the reference pin, and the insertion delay of the clock tree
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    report_checks -from $data_inputs -path_delay $side -corner $corner -group_path_count 10 -format json \
      > $reports/6_inputs_${corner}_${side}.json
    report_checks -to [all_outputs] -path_delay $side -corner $corner -group_path_count 10 -format json \
      > $reports/6_outputs_${corner}_${side}.json
  }
  report_clock_latency -clocks clk -corner $corner -digits 3 > $reports/6_clock_latency_${corner}.rpt
}

# reference pins of the port delays as this stage read them, whether each is a flip-flop clock pin, and
# the clock arrival at each per corner
set constraints [open $::env(RESULTS_DIR)/6_1_fill.sdc]
set reference_names {}
foreach {match name} [regexp -all -inline -- {-reference_pin \[get_pins \{([^\}]+)\}\]} [read $constraints]] {
  lappend reference_names $name
}
close $constraints

source $::env(PNR_FLIP_FLOPS)
set flip_flop_pins {}
foreach pin [flip_flop_clock_pins] {
  lappend flip_flop_pins [get_full_name $pin]
}

set report [open $reports/6_reference_pin.rpt w]
foreach name [lsort -unique $reference_names] {
  set pin [get_pins -quiet $name]
  if {$pin eq ""} {
    puts $report "pin $name"
    puts $report "flip_flop_clock_pin missing"
    continue
  }
  set full_name [get_full_name $pin]
  puts $report "pin $full_name"
  puts $report "flip_flop_clock_pin [expr {$full_name in $flip_flop_pins ? {yes} : {no}}]"
  foreach corner $::env(CORNERS) {
    report_arrival -scene $corner -digits 3 $pin > $reports/6_reference_arrival_${corner}.rpt
  }
}
close $report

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
