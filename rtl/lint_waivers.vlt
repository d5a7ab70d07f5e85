`verilator_config

// The code table's functions are included by the engine and by its code ROM, each inside its own module.
// With two or more engines the inlined copies are reported as hiding each other, which they do not.
lint_off -rule VARHIDDEN -file "*/cnr_ldpc_codes.vh"
