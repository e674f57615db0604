# ============================================================================
# pk_seq_gap.sby : proofs of the sequencer's refresh gap rules
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top pk_seq_gap_prop pk_seq.v pk_seq_cmd.v pk_seq_hand.v pk_seq_gap_rules.sv pk_seq_gap_prop.sv
prep -top pk_seq_gap_prop

[files]
rtl/include/pk_defs.vh
rtl/pk_seq.v
rtl/pk_seq_cmd.v
rtl/pk_seq_hand.v
dv/formal/pk_seq_gap_rules.sv
dv/formal/pk_seq_gap_prop.sv
dv/formal/pk_seq_unit.svh
