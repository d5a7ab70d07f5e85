source [file join [file dirname [info script]] cnr_rx.sdc]

# rst_n reaches every register without buffers until placement, so its fan-out would set the worst
# path of the block. It is timed after placement, where the full constraints apply.
set_false_path -from [get_ports rst_n]
