// ============================================================================
// pk_upd.v : update controller and settings store
// ============================================================================

module pk_upd (
    input wire clk,
    input wire rst_n,

    // PHY-update handshake
    output wire       dfi_phyupd_req,
    output wire [1:0] dfi_phyupd_type,
    input  wire       dfi_phyupd_ack,

    // AFE control and alignment settings
    output wire [107:0] afe_rx_pi,
    output wire [ 95:0] afe_tx_pi,
    output wire [125:0] afe_thr_upper,
    output wire [125:0] afe_thr_lower,
    output wire [125:0] upd_rx_pos,
    output wire [ 63:0] upd_tx_dly,
    output wire [  5:0] upd_gate,

    // Configuration
    input wire [ 3:0] cfg_settle,
    input wire [ 3:0] cfg_cmd_delay,
    input wire [ 4:0] cfg_rl,
    input wire [ 3:0] cfg_wl,
    input wire [15:0] cfg_resp_timeout,
    input wire [ 7:0] cfg_win_deadline,
    input wire [ 3:0] cfg_ack_latency,
    input wire [15:0] cfg_backoff,
    input wire [15:0] cfg_min_interval,
    input wire [ 3:0] cfg_retrain_limit,
    input wire        cfg_trk_en,

    // Sequencer, alignment and monitor
    input wire [ 2:0] seq_owner,
    input wire        seq_init_complete,
    input wire        seq_train_active,
    input wire        seq_retrain_done,
    input wire        seq_gap_start,
    input wire        seq_gap_active,
    input wire [17:0] seq_lane_dead,
    input wire        seq_restore,
    input wire [17:0] aln_pin_busy,
    input wire        seq_iss_valid,
    input wire [ 2:0] seq_iss_op,
    input wire        mon_retrain_req,
    input wire        mon_all_clear,

    // Registers
    input wire         reg_update_req,
    input wire         reg_train_start,
    input wire         reg_eye_start,
    input wire [  4:0] reg_ov_lane,
    input wire         reg_ov_we_rx,
    input wire         reg_ov_we_tx,
    input wire [ 31:0] reg_ov_data,
    input wire [233:0] reg_rs_rxph,
    input wire [125:0] reg_rs_thu,
    input wire [125:0] reg_rs_thl,
    input wire [159:0] reg_rs_txph,
    input wire [  5:0] reg_rs_gate,

    // Threshold calibration
    input wire [233:0] thr_prb_rxph,
    input wire [ 17:0] thr_prb_rxph_en,
    input wire [125:0] thr_prb_thu,
    input wire [ 17:0] thr_prb_thu_en,
    input wire [125:0] thr_prb_thl,
    input wire [ 17:0] thr_prb_thl_en,
    input wire [159:0] thr_prb_txph,
    input wire [ 15:0] thr_prb_txph_en,
    input wire         thr_ld,

    // Timing training
    input wire [233:0] tim_prb_rxph,
    input wire [ 17:0] tim_prb_rxph_en,
    input wire [125:0] tim_prb_thu,
    input wire [ 17:0] tim_prb_thu_en,
    input wire [125:0] tim_prb_thl,
    input wire [ 17:0] tim_prb_thl_en,
    input wire [159:0] tim_prb_txph,
    input wire [ 15:0] tim_prb_txph_en,
    input wire [  5:0] tim_prb_gate,
    input wire         tim_prb_gate_en,
    input wire         tim_ld,

    // Eye scanner
    input wire [233:0] eye_prb_rxph,
    input wire [ 17:0] eye_prb_rxph_en,
    input wire [125:0] eye_prb_thu,
    input wire [ 17:0] eye_prb_thu_en,
    input wire [125:0] eye_prb_thl,
    input wire [ 17:0] eye_prb_thl_en,

    // Drift tracker
    input wire [233:0] dft_prb_rxph,
    input wire [ 17:0] dft_prb_rxph_en,
    input wire [125:0] dft_prb_thu,
    input wire [ 17:0] dft_prb_thu_en,
    input wire [125:0] dft_prb_thl,
    input wire [ 17:0] dft_prb_thl_en,
    input wire [159:0] dft_prb_txph,
    input wire [ 15:0] dft_prb_txph_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // The verify gap is taken from seq_gap_start and seq_gap_active, which
    // also end a verify in a gap that the tracker abandoned.
    input wire         dft_gap_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 17:0] dft_sh_we_rxph,
    input wire [ 17:0] dft_sh_we_thu,
    input wire [ 17:0] dft_sh_we_thl,
    input wire [ 15:0] dft_sh_we_txph,
    input wire [233:0] dft_sh_rxph,
    input wire [125:0] dft_sh_thu,
    input wire [125:0] dft_sh_thl,
    input wire [159:0] dft_sh_txph,
    input wire [ 17:0] dft_rollback,

    // Copies
    output wire [233:0] upd_live_rxph,
    output wire [125:0] upd_live_thu,
    output wire [125:0] upd_live_thl,
    output wire [159:0] upd_live_txph,
    output wire [233:0] upd_shadow_rxph,
    output wire [125:0] upd_shadow_thu,
    output wire [125:0] upd_shadow_thl,
    output wire [159:0] upd_shadow_txph,
    output wire [233:0] upd_prev_rxph,
    output wire [125:0] upd_prev_thu,
    output wire [125:0] upd_prev_thl,
    output wire [159:0] upd_prev_txph,

    // Window and status
    output wire       upd_bus_own,
    output wire       upd_retrain_go,
    output wire       upd_scan_go,
    output wire       upd_trk_hold,
    output wire       upd_swap_evt,
    output wire       upd_window_active,
    output wire [1:0] upd_retrain_state,
    output wire [7:0] upd_evt
);

  wire swap;
  wire train_load;
  wire track_diff;

  // Restore only before init and with no training job
  wire restore = seq_restore && !seq_init_complete && !seq_train_active && !reg_train_start;

  assign upd_swap_evt = swap;

  // ==========================================================================
  // Settings store
  // ==========================================================================
  pk_upd_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_owner      (seq_owner),
      .seq_lane_dead  (seq_lane_dead),
      .aln_pin_busy   (aln_pin_busy),
      .restore        (restore),
      .swap           (swap),
      .reg_rs_rxph    (reg_rs_rxph),
      .reg_rs_thu     (reg_rs_thu),
      .reg_rs_thl     (reg_rs_thl),
      .reg_rs_txph    (reg_rs_txph),
      .reg_rs_gate    (reg_rs_gate),
      .reg_ov_lane    (reg_ov_lane),
      .reg_ov_we_rx   (reg_ov_we_rx),
      .reg_ov_we_tx   (reg_ov_we_tx),
      .reg_ov_data    (reg_ov_data),
      .thr_prb_rxph   (thr_prb_rxph),
      .thr_prb_rxph_en(thr_prb_rxph_en),
      .thr_prb_thu    (thr_prb_thu),
      .thr_prb_thu_en (thr_prb_thu_en),
      .thr_prb_thl    (thr_prb_thl),
      .thr_prb_thl_en (thr_prb_thl_en),
      .thr_prb_txph   (thr_prb_txph),
      .thr_prb_txph_en(thr_prb_txph_en),
      .thr_ld         (thr_ld),
      .tim_prb_rxph   (tim_prb_rxph),
      .tim_prb_rxph_en(tim_prb_rxph_en),
      .tim_prb_thu    (tim_prb_thu),
      .tim_prb_thu_en (tim_prb_thu_en),
      .tim_prb_thl    (tim_prb_thl),
      .tim_prb_thl_en (tim_prb_thl_en),
      .tim_prb_txph   (tim_prb_txph),
      .tim_prb_txph_en(tim_prb_txph_en),
      .tim_prb_gate   (tim_prb_gate),
      .tim_prb_gate_en(tim_prb_gate_en),
      .tim_ld         (tim_ld),
      .eye_prb_rxph   (eye_prb_rxph),
      .eye_prb_rxph_en(eye_prb_rxph_en),
      .eye_prb_thu    (eye_prb_thu),
      .eye_prb_thu_en (eye_prb_thu_en),
      .eye_prb_thl    (eye_prb_thl),
      .eye_prb_thl_en (eye_prb_thl_en),
      .dft_prb_rxph   (dft_prb_rxph),
      .dft_prb_rxph_en(dft_prb_rxph_en),
      .dft_prb_thu    (dft_prb_thu),
      .dft_prb_thu_en (dft_prb_thu_en),
      .dft_prb_thl    (dft_prb_thl),
      .dft_prb_thl_en (dft_prb_thl_en),
      .dft_prb_txph   (dft_prb_txph),
      .dft_prb_txph_en(dft_prb_txph_en),
      .dft_sh_we_rxph (dft_sh_we_rxph),
      .dft_sh_we_thu  (dft_sh_we_thu),
      .dft_sh_we_thl  (dft_sh_we_thl),
      .dft_sh_we_txph (dft_sh_we_txph),
      .dft_sh_rxph    (dft_sh_rxph),
      .dft_sh_thu     (dft_sh_thu),
      .dft_sh_thl     (dft_sh_thl),
      .dft_sh_txph    (dft_sh_txph),
      .dft_rollback   (dft_rollback),
      .afe_rx_pi      (afe_rx_pi),
      .afe_tx_pi      (afe_tx_pi),
      .afe_thr_upper  (afe_thr_upper),
      .afe_thr_lower  (afe_thr_lower),
      .upd_rx_pos     (upd_rx_pos),
      .upd_tx_dly     (upd_tx_dly),
      .upd_gate       (upd_gate),
      .upd_live_rxph  (upd_live_rxph),
      .upd_live_thu   (upd_live_thu),
      .upd_live_thl   (upd_live_thl),
      .upd_live_txph  (upd_live_txph),
      .upd_shadow_rxph(upd_shadow_rxph),
      .upd_shadow_thu (upd_shadow_thu),
      .upd_shadow_thl (upd_shadow_thl),
      .upd_shadow_txph(upd_shadow_txph),
      .upd_prev_rxph  (upd_prev_rxph),
      .upd_prev_thu   (upd_prev_thu),
      .upd_prev_thl   (upd_prev_thl),
      .upd_prev_txph  (upd_prev_txph),
      .train_load     (train_load),
      .track_diff     (track_diff)
  );

  // ==========================================================================
  // Handshake and window control
  // ==========================================================================
  pk_upd_ctl u_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_type  (dfi_phyupd_type),
      .dfi_phyupd_ack   (dfi_phyupd_ack),
      .cfg_settle       (cfg_settle),
      .cfg_cmd_delay    (cfg_cmd_delay),
      .cfg_rl           (cfg_rl),
      .cfg_wl           (cfg_wl),
      .cfg_resp_timeout (cfg_resp_timeout),
      .cfg_win_deadline (cfg_win_deadline),
      .cfg_ack_latency  (cfg_ack_latency),
      .cfg_backoff      (cfg_backoff),
      .cfg_min_interval (cfg_min_interval),
      .cfg_retrain_limit(cfg_retrain_limit),
      .cfg_trk_en       (cfg_trk_en),
      .seq_init_complete(seq_init_complete),
      .seq_retrain_done (seq_retrain_done),
      .seq_gap_start    (seq_gap_start),
      .seq_gap_active   (seq_gap_active),
      .aln_pin_busy     (aln_pin_busy),
      .seq_iss_valid    (seq_iss_valid),
      .seq_iss_op       (seq_iss_op),
      .mon_retrain_req  (mon_retrain_req),
      .mon_all_clear    (mon_all_clear),
      .reg_update_req   (reg_update_req),
      .reg_train_start  (reg_train_start),
      .reg_eye_start    (reg_eye_start),
      .track_diff       (track_diff),
      .train_load       (train_load),
      .swap             (swap),
      .upd_bus_own      (upd_bus_own),
      .upd_retrain_go   (upd_retrain_go),
      .upd_scan_go      (upd_scan_go),
      .upd_trk_hold     (upd_trk_hold),
      .upd_window_active(upd_window_active),
      .upd_retrain_state(upd_retrain_state),
      .upd_evt          (upd_evt)
  );

endmodule
