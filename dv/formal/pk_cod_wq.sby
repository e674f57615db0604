# ============================================================================
# pk_cod_wq.sby : proofs of the write-CRC queue
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top pk_cod_wq_prop pk_cod_wq.v pk_cod_wq_prop.sv
prep -top pk_cod_wq_prop

[files]
rtl/pk_cod_wq.v
dv/formal/pk_cod_wq_prop.sv
