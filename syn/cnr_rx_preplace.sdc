source [file join [file dirname [info script]] cnr_rx.sdc]

# read by a unit synthesized alone and by the decoder bank. There rst_n reaches every register without
# buffers until placement, so its fan-out would set the worst path. The unit layouts time a unit's rst_n
# port, which faces that unit's reset register in the top, from clock tree synthesis on. The whole block
# registers its reset at the top and is synthesized with cnr_rx.sdc and no exception.
set_false_path -from [get_ports rst_n]
