# ============================================================================
# budgets.tcl : arrival budgets of the nets between units
# ============================================================================
# Sourced by constraints.sdc. Times are fractions of the clock period.

# ----------------------------------------------------------------------------
# Allowances
# ----------------------------------------------------------------------------
# Top-level route and buffering of one net between two units
set budget_wire 0.05

# Extra time of a net that also passes the top-level gates. No unit layout
# holds these gates, so each value is set above a synthesis estimate of their
# logic alone at the slow corner, with the port loads of a unit.
set budget_gate_own  0.06
set budget_gate_edge 0.15

# ----------------------------------------------------------------------------
# Arrival at unit outputs
# ----------------------------------------------------------------------------
# Time after the clock edge at the driving unit's clock pin by which the
# output is valid. An output that is not listed comes from a flop. The
# listed ones pass through logic, and where that logic starts at an input of
# the unit, the budget covers the input's own budget, the wire and the path.
set budget_flop 0.25

set budget_arrival {
  dfi_*_q           0.12
  cfg_trefi         0.19
  cfg_trfc          0.19
  seq_owner         0.20
  seq_train_active  0.20
  seq_iss_*         0.52
  *_cmd_ready       0.52
  aln_busy          0.36
  aln_pin_busy      0.36
  aln_rx_valid      0.25
  mon_retrain_req   0.45
  mon_all_clear     0.25
  eye_busy          0.25
  eye_accept        0.50
  eye_status        0.50
  eye_cmd_valid     0.37
  eye_pat_valid     0.37
  eye_prb_*         0.40
  upd_bus_own       0.55
  upd_swap_evt      0.71
  upd_trk_hold      0.25
  upd_window_active 0.25
  dft_cmd_valid     0.25
  dft_prb_*         0.30
  dft_*_evt         0.32
  tim_prb_thu       0.40
  tim_prb_thl       0.40
  reg_ov_*          0.60
  reg_eye_rd        0.55
  reg_eye_addr      0.50
}

# ----------------------------------------------------------------------------
# Ports of the slice
# ----------------------------------------------------------------------------
# These keep the slice's own budgets. The shared outputs also feed other
# units, so they take the unit budget for setup and the slice budget for
# hold, the tighter of each.
set budget_slice_ports {
  pk_glue {pk_rst_n dfi_cmd_valid dfi_cmd_op dfi_cmd_addr dfi_rddata_en
           dfi_wrdata_en afe_term_en}
  pk_cod  {dfi_wrdata_en dfi_wrdata dfi_rddata_valid dfi_rddata dfi_rddata_err}
  pk_aln  {afe_rx_sym afe_tx_sym afe_tx_en}
  pk_upd  {dfi_phyupd_req dfi_phyupd_type dfi_phyupd_ack afe_rx_pi afe_tx_pi
           afe_thr_upper afe_thr_lower}
  pk_reg  {psel penable pwrite paddr pwdata prdata pready pslverr irq}
  pk_seq  {dram_cmd_addr}
}

set budget_shared_outputs {
  pk_seq  {dram_cmd_valid dram_cmd_op seq_init_complete}
}

# ----------------------------------------------------------------------------
# Drivers of unit inputs
# ----------------------------------------------------------------------------
# A unit input is driven by the output of the same name, except for the
# inputs renamed below.
set budget_drivers {
  pk_glue {afe_term_en_cfg cfg_term_en}
  pk_seq  {dfi_cmd_valid dfi_cmd_valid_q dfi_cmd_op    dfi_cmd_op_q
           dfi_cmd_addr  dfi_cmd_addr_q  dfi_rddata_en dfi_rddata_en_q
           dfi_wrdata_en dfi_wrdata_en_q}
  pk_thr  {own seq_owner seq_start seq_thr_start}
  pk_tim  {own seq_owner seq_start seq_tim_start}
  pk_eye  {own seq_owner seq_start seq_eye_start}
  pk_dft  {own seq_owner}
  pk_reg  {eye_done eye_irq}
  pk_upd  {seq_restore reg_restore_start reg_eye_start eye_accept}
}

# Inputs that also pass the top-level gates, each with its allowance: the
# owner compares on own and the edge select on the trained edges
set budget_gated [dict create \
  pk_thr [list own        $budget_gate_own] \
  pk_tim [list own        $budget_gate_own] \
  pk_eye [list own        $budget_gate_own] \
  pk_dft [list own        $budget_gate_own \
               thr_edge_* $budget_gate_edge \
               tim_edge_* $budget_gate_edge] \
  pk_reg [list thr_edge_* $budget_gate_edge \
               tim_edge_* $budget_gate_edge] \
]
