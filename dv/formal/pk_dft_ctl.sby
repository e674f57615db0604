# ============================================================================
# pk_dft_ctl.sby : proofs of the tracker's gap release
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top pk_dft_ctl_prop pk_dft_ctl.v pk_dft_gap.v pk_dft_tag.v pk_seq_gap_rules.sv pk_dft_ctl_prop.sv
prep -top pk_dft_ctl_prop

[files]
rtl/include/pk_defs.vh
rtl/include/pk_pat.vh
rtl/include/pk_dft.vh
rtl/pk_dft_ctl.v
rtl/pk_dft_gap.v
rtl/pk_dft_tag.v
dv/formal/pk_seq_gap_rules.sv
dv/formal/pk_dft_ctl_prop.sv
