# times in ps, the unit of the ASAP7 libraries

set clk_period 1666.6
set port_max [expr {0.2 * $clk_period}]
set port_min 0.0

# clock insertion delay at the registers and macros of each unit, earliest at the fast corner and latest
# at the slow corner, rounded outward; the layout check compares them with the routed clock tree
array set clk_insertion {
  cnr_rx         {0.0 0.0}
  cnr_regs       {85.0 210.0}
  cnr_ingest     {40.0 240.0}
  cnr_mf         {55.0 265.0}
  cnr_acq        {95.0 445.0}
  cnr_burst_ctrl {85.0 420.0}
  cnr_replay     {60.0 520.0}
  cnr_timing     {70.0 450.0}
  cnr_eq         {60.0 345.0}
  cnr_carrier    {60.0 230.0}
  cnr_output     {50.0 330.0}
}

# current_design gives a name in some readers and an object in others
set design [current_design]
if {![info exists clk_insertion($design)]} {
  catch {set design [get_name $design]}
}
if {![info exists clk_insertion($design)]} {
  error "no clock insertion delay for $design"
}
lassign $clk_insertion($design) insertion_early insertion_late

create_clock -name clk -period $clk_period [get_ports clk]

# Until the clock tree is built, clk carries the slow corner's insertion delay as ideal latency, so that
# the port paths keep the budgets that they have after it.
set_clock_latency $insertion_late [get_clocks clk]

# port budgets
# Every port of a unit faces a register of a neighbouring unit on the same clock tree. Its budgets are
# taken against a virtual clock that reaches that register with the insertion delay of the tree, early
# at the fast corner's and late at the slow corner's, so that neither corner is timed optimistically.
# The latency is a source latency, because an ideal one is dropped when the clock is propagated. The
# far register leaves the port a fifth of the period.
create_clock -name clk_port -period $clk_period
set_clock_latency -source -early $insertion_early [get_clocks clk_port]
set_clock_latency -source -late $insertion_late [get_clocks clk_port]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $port_max -clock clk_port $data_inputs
set_input_delay -min $port_min -clock clk_port $data_inputs
set_output_delay -max $port_max -clock clk_port [all_outputs]
set_output_delay -min $port_min -clock clk_port [all_outputs]
