# a miter of the issue stage, proved by induction with every register equal and the iteration limit equal
# while the generator runs; both copies start in the same state, and no input is constrained

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -Igold --libmap M76_rtl.map M76_miter.sv --top issue_miter_config
prep -top issue_miter

[files]
M76_miter.sv
M76_rtl.map
gold/cnr_ldpc_defs.vh gold/cnr_ldpc_defs.vh
gold/cnr_ldpc_engine_issue.v gold/cnr_ldpc_engine_issue.v
gate/cnr_ldpc_defs.vh gate/cnr_ldpc_defs.vh
gate/cnr_ldpc_engine_issue.v gate/cnr_ldpc_engine_issue.v
