# ============================================================================
# pk_seq_ref.sby : proofs of the sequencer's REF spacing and hand-back
# ============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top pk_seq_ref_prop pk_seq.v pk_seq_cmd.v pk_seq_hand.v pk_seq_ref_prop.sv
prep -top pk_seq_ref_prop

[files]
rtl/include/pk_defs.vh
rtl/pk_seq.v
rtl/pk_seq_cmd.v
rtl/pk_seq_hand.v
dv/formal/pk_seq_ref_prop.sv
dv/formal/pk_seq_unit.svh
