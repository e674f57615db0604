# ============================================================================
# pk_aln_gate.sby : proofs of the gate delay line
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
read_slang --top pk_aln_gate_prop pk_aln_gate.v pk_aln_gate_prop.sv
prep -top pk_aln_gate_prop

[files]
rtl/include/pk_defs.vh
rtl/pk_aln_gate.v
dv/formal/pk_aln_gate_prop.sv
