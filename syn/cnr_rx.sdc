# times in ps, the unit of the ASAP7 libraries

set clk_period 1666.6
set port_max [expr {0.2 * $clk_period}]
set port_min 0.0

create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# Every port of a unit faces a register of a neighbouring unit on the same clock tree, and that register
# leaves the port a fifth of the period. Layout takes the budgets against the clock at one register of the
# unit itself (port_reference, set by pnr/cnr_rx_layout.sdc), so that each corner gives the far register the
# insertion delay of its own routed tree. A virtual clock could carry only one latency for both corners. With
# an ideal clock, as before clock tree synthesis and in synthesis, every register sees the clock at zero
# latency, so the plain form below is the same constraint.
if {![info exists port_reference]} {
  set port_reference {}
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $port_max -clock clk {*}$port_reference $data_inputs
set_input_delay -min $port_min -clock clk {*}$port_reference $data_inputs
set_output_delay -max $port_max -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $port_min -clock clk {*}$port_reference [all_outputs]
