# times in ps, the unit of the ASAP7 libraries

set clk_period 1666.6
set port_max [expr {0.2 * $clk_period}]
set port_min 0.0

create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# the far side of every port is taken to be a register next to the block, which leaves it a fifth
# of the period
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $port_max -clock clk $data_inputs
set_input_delay -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]
