# ============================================================================
# pk_seq_cmd.sby : proofs of the command path
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top pk_seq_cmd_prop pk_seq_cmd.v pk_seq_hand.v pk_seq_cmd_prop.sv
prep -top pk_seq_cmd_prop

[files]
rtl/include/pk_defs.vh
rtl/pk_seq_cmd.v
rtl/pk_seq_hand.v
dv/formal/pk_seq_cmd_prop.sv
