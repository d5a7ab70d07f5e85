# port budgets against the clock at the unit's first flip-flop by name, macros left out
set reference_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
  if {[get_property $cell is_sequential] && ![get_property $cell is_memory]} {
    dict set reference_pins [get_full_name $pin] $pin
  }
}
if {[dict size $reference_pins] == 0} {
  error "port constraints: no flip-flop clock pin in [current_design]"
}
set port_reference [list -reference_pin [dict get $reference_pins [lindex [lsort [dict keys $reference_pins]] 0]]]

source $::env(PNR_PORT_CONSTRAINTS)
