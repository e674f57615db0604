// ============================================================================
// pk_slice.f : slice sources, paths relative to this file
// ============================================================================

+incdir+include

// Wrappers
wrap/pk_rst_sync.v
wrap/pk_ram_sp.v

// Lane codec
pk_cod.v
pk_cod_crc.v
pk_cod_dec.v
pk_cod_enc.v
pk_cod_wq.v

// Alignment
pk_aln.v
pk_aln_busy.v
pk_aln_gate.v
pk_aln_rx.v
pk_aln_tx.v

// Training sequencer
pk_seq.v
pk_seq_cmd.v
pk_seq_hand.v

// Pattern engine
pk_pat.v
pk_pat_cnt.v
pk_pat_gen.v
pk_pat_mrw.v

// Threshold calibration
pk_thr.v
pk_thr_cnt.v
pk_thr_edge.v
pk_thr_run.v
pk_thr_sweep.v

// Timing training
pk_tim.v
pk_tim_frame.v
pk_tim_lane.v

// Eye scanner
pk_eye.v

// Error monitor
pk_mon.v
pk_mon_cnt.v
pk_mon_quiet.v
pk_mon_win.v

// Drift tracker
pk_dft.v
pk_dft_edge.v
pk_dft_ctl.v
pk_dft_gap.v
pk_dft_tag.v
pk_dft_point.v
pk_dft_lane.v

// Update controller
pk_upd.v
pk_upd_ctl.v
pk_upd_set.v
pk_upd_store.v

// Registers
pk_reg.v
pk_reg_irq.v
pk_reg_read.v
pk_reg_write.v

// Top
pk_glue.v
pk_slice.v
