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

// ----------------------------------------------------------------------------
// Checkers
// ----------------------------------------------------------------------------
// A checker file holds the checkers of one unit and of its submodules.
lint_off -rule DECLFILENAME -file "*dv/sva/*.sv"
lint_off -rule DECLFILENAME -file "*dv/formal/*_prop_sva.sv"

// The checkers compare narrow fields with the integer limits of the include
// files. The field is widened with zeros, so the comparison is exact.
lint_off -rule WIDTHEXPAND -file "*dv/sva/*.sv"

// The WRTR data request is compared with the issue up to 19 clocks back.
lint_off -rule TICKCOUNT -file "*dv/sva/pk_seq_chk.sv"

// The sequencer's checker has no rule for the write-data flag (PROTO bit 2),
// so it reads neither that bit nor dfi_wrdata_en.
lint_off -rule UNUSEDSIGNAL -file "*dv/sva/pk_seq_chk.sv" -match "*'dfi_wrdata_en'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/sva/pk_seq_chk.sv" -match "*'seq_proto_evt'*"

// These checkers take a whole event or data word and read only the bits
// of the rules they prove.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/pk_upd_ctl_prop_sva.sv" -match "*'upd_evt'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/pk_upd_store_prop_sva.sv" -match "*'reg_ov_data'*"
