# port budgets against the clock at the unit's first flip-flop by name, macros left out
source $::env(PNR_FLIP_FLOPS)

set reference_pins {}
foreach pin [flip_flop_clock_pins] {
  dict set reference_pins [get_full_name $pin] $pin
}
if {[dict size $reference_pins] == 0} {
  error "port constraints: no flip-flop clock pin in [current_design]"
}
set port_reference [list -reference_pin [dict get $reference_pins [lindex [lsort [dict keys $reference_pins]] 0]]]

source $::env(PNR_PORT_CONSTRAINTS)
