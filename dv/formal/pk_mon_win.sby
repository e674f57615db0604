# ============================================================================
# pk_mon_win.sby : proofs of the monitor's sliding window
# ============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top pk_mon_win_prop pk_mon_win.v pk_mon_win_prop.sv
prep -top pk_mon_win_prop

[files]
rtl/pk_mon_win.v
dv/formal/pk_mon_win_prop.sv
