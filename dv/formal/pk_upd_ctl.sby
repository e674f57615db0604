# ============================================================================
# pk_upd_ctl.sby : proofs of the update handshake
# ============================================================================

[tasks]
prove any
prove_zero zero
progress prompt
cover any
progress_cover prompt

[options]
prove: mode prove
prove_zero: mode prove
progress: mode prove
cover: mode cover
cover: depth 30
progress_cover: mode cover
progress_cover: depth 16

[engines]
prove: abc pdr
prove_zero: abc pdr
progress: abc pdr
cover: smtbmc yices
progress_cover: smtbmc yices

[script]
any: read_slang --top pk_upd_ctl_prop pk_upd_ctl.v pk_upd_ctl_prop.sv
zero: read_slang --top pk_upd_ctl_prop -G RESP_TIMEOUT=0 -G WIN_DEADLINE=0 -G ACK_LATENCY=0 pk_upd_ctl.v pk_upd_ctl_prop.sv
prompt: read_slang --top pk_upd_ctl_prop -G PROMPT=1 pk_upd_ctl.v pk_upd_ctl_prop.sv
prep -top pk_upd_ctl_prop

[files]
rtl/include/pk_defs.vh
rtl/pk_upd_ctl.v
dv/formal/pk_upd_ctl_prop.sv
