// ============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// Every unit includes all of pk_defs.vh and pk_code.vh, whose names begin
// with PK_, and uses only part. The waiver goes by name because a waiver by
// file holds only where the file is first included.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PK_*'"

// The synchronizer flops are clocked and asynchronously cleared by design,
// and their output is the asynchronous reset of every other flop.
lint_off -rule SYNCASYNCNET -file "*rtl/wrap/pk_rst_sync.v"
