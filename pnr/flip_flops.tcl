# clock pins of the design's flip-flops, macros left out
proc flip_flop_clock_pins {} {
  set pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
    if {[get_property $cell is_sequential] && ![get_property $cell is_memory]} {
      lappend pins $pin
    }
  }
  return $pins
}
