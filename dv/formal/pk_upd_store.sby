# ============================================================================
# pk_upd_store.sby : proofs of the settings store
# ============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 4
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top pk_upd_store_prop pk_upd_set.v pk_upd_store.v pk_upd_store_prop.sv
prep -top pk_upd_store_prop

[files]
rtl/include/pk_defs.vh
rtl/pk_upd_set.v
rtl/pk_upd_store.v
dv/formal/pk_upd_store_prop.sv
