# rst_n reaches every register unbuffered until repair after global placement, so its fan-out would
# steer placement. The constraint is lifted again before clock tree synthesis.
set_false_path -from [get_ports rst_n]
