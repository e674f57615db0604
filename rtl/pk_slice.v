// ============================================================================
// pk_slice.v : PAM3 PHY slice, digital top level
// ============================================================================

module pk_slice #(
    parameter integer PK_EYESCAN_EN = 1,
    parameter integer PK_TRACKER_EN = 1
) (
    input wire pk_clk,
    input wire pk_rst_n,

    // DFI command
    input wire        dfi_cmd_valid,
    input wire [ 2:0] dfi_cmd_op,
    input wire [31:0] dfi_cmd_addr,

    // DFI write and read data
    input  wire         dfi_wrdata_en,
    input  wire [959:0] dfi_wrdata,
    input  wire         dfi_rddata_en,
    output wire         dfi_rddata_valid,
    output wire [959:0] dfi_rddata,
    output wire         dfi_rddata_err,

    // DFI update and init
    output wire       dfi_phyupd_req,
    output wire [1:0] dfi_phyupd_type,
    input  wire       dfi_phyupd_ack,
    output wire       dfi_init_complete,

    // DRAM command port
    output wire        dram_cmd_valid,
    output wire [ 2:0] dram_cmd_op,
    output wire [31:0] dram_cmd_addr,

    // AFE symbols
    input  wire [1439:0] afe_rx_sym,
    output wire [1279:0] afe_tx_sym,
    output wire          afe_tx_en,

    // AFE control
    output wire [107:0] afe_rx_pi,
    output wire [ 95:0] afe_tx_pi,
    output wire [125:0] afe_thr_upper,
    output wire [125:0] afe_thr_lower,
    output wire [ 17:0] afe_term_en,

    // APB3
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // Interrupt
    output wire irq
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;

  // ==========================================================================
  // Reset and registered DFI inputs
  // ==========================================================================
  wire              rst_n;
  wire              dfi_cmd_valid_q;
  wire [       2:0] dfi_cmd_op_q;
  wire [      31:0] dfi_cmd_addr_q;
  wire              dfi_rddata_en_q;
  wire              dfi_wrdata_en_q;

  // ==========================================================================
  // Inter-unit wires
  // ==========================================================================

  // Configuration from the registers
  wire [       3:0] cfg_cmd_delay;
  wire [       4:0] cfg_rl;
  wire [       3:0] cfg_wl;
  wire [       3:0] cfg_wcrcl;
  wire [       3:0] cfg_settle;
  wire [      15:0] cfg_trefi;
  wire [      15:0] cfg_trfc;
  wire [      15:0] cfg_resp_timeout;
  wire [       7:0] cfg_win_deadline;
  wire [       3:0] cfg_ack_latency;
  wire [      15:0] cfg_backoff;
  wire [      15:0] cfg_min_interval;
  wire [       3:0] cfg_retrain_limit;
  wire [       8:1] cfg_step_en;
  wire [       3:0] cfg_restart_step;
  wire [       3:0] cfg_bursts_pp;
  wire [       7:0] cfg_pass_tol;
  wire [       3:0] cfg_retries;
  wire [       7:0] cfg_min_width;
  wire [       6:0] cfg_half_level;
  wire [       9:0] cfg_rd_span;
  wire [       9:0] cfg_wr_span;
  wire              cfg_agg_en;
  wire [   RXL-1:0] cfg_victim_mask;
  wire              cfg_trk_en;
  wire [       2:0] cfg_trk_hyst;
  wire [       7:0] cfg_trk_margin;
  wire [       3:0] cfg_trk_floor;
  wire [       7:0] cfg_trk_range;
  wire [       7:0] cfg_rb_margin;
  wire [       3:0] cfg_bucket_log2;
  wire              cfg_alarm_en;
  wire [      15:0] cfg_lane_alarm;
  wire [      15:0] cfg_slice_alarm;
  wire [       4:0] cfg_eye_lane;
  wire              cfg_eye_lower;
  wire [       3:0] cfg_eye_bursts;

  // Software requests, one-clock pulses
  wire              reg_train_start;
  wire              reg_restore_start;
  wire              reg_update_req;
  wire              reg_eye_start;
  wire              reg_mon_clear;
  wire              reg_eye_abort;

  // Software overrides and restore values
  wire [       4:0] reg_ov_lane;
  wire              reg_ov_we_rx;
  wire              reg_ov_we_tx;
  wire [      31:0] reg_ov_data;
  wire [RXL*13-1:0] reg_rs_rxph;
  wire [ RXL*7-1:0] reg_rs_thu;
  wire [ RXL*7-1:0] reg_rs_thl;
  wire [DQL*10-1:0] reg_rs_txph;
  wire [       5:0] reg_rs_gate;

  // Eye RAM window
  wire              reg_eye_rd;
  wire [      10:0] reg_eye_addr;
  wire [      31:0] eye_rd_data;

  // Command path
  wire              seq_iss_valid;
  wire [       2:0] seq_iss_op;
  wire              seq_txpat_req;
  wire [       2:0] seq_owner;
  wire              seq_init_complete;
  wire              seq_train_active;
  wire              seq_retrain_done;
  wire [       3:0] seq_step;
  wire [   RXL-1:0] seq_lanes;
  wire              seq_abort;
  wire              seq_thr_start;
  wire              seq_tim_start;
  wire              seq_eye_start;
  wire              seq_gap_start;
  wire              seq_gap_active;
  wire [      15:0] seq_gap_left;
  wire [   RXL-1:0] seq_lane_pass;
  wire [   RXL-1:0] seq_lane_dead;
  wire [ RXL*4-1:0] seq_fail_step;
  wire [      31:0] seq_train_clocks;
  wire [       7:0] seq_proto_evt;
  wire              seq_done_evt;
  wire              seq_dead_evt;

  // Codec
  wire              cod_tx_valid;
  wire [DQL*80-1:0] cod_tx_sym;
  wire              cod_ill_valid;
  wire [ RXL*5-1:0] cod_ill_cnt;
  wire              cod_crc_valid;
  wire              cod_crc_write;
  wire [       1:0] cod_crc_fail;
  wire              cod_wq_err;

  // Alignment
  wire              aln_rx_valid;
  wire [       1:0] aln_rx_tag;
  wire [RXL*80-1:0] aln_rx_sym;
  wire [RXL*80-1:0] aln_raw_sym;
  wire [   RXL-1:0] aln_busy;
  wire [   RXL-1:0] aln_pin_busy;
  wire              aln_tag_err;

  // Pattern engine
  wire              pat_tx_valid;
  wire [DQL*80-1:0] pat_tx_sym;
  wire              pat_cmd_valid;
  wire [       2:0] pat_cmd_op;
  wire [      31:0] pat_cmd_addr;
  wire              pat_cmd_ready;
  wire              pat_mode_done;
  wire              pat_res_valid;
  wire [ RXL*6-1:0] pat_res_sym_err;
  wire [ RXL*6-1:0] pat_res_up_err;
  wire [ RXL*6-1:0] pat_res_lo_err;

  // Engine buses: commands, pattern mode, probes, training load, step
  wire thr_cmd_valid, tim_cmd_valid, eye_cmd_valid, dft_cmd_valid;
  wire [2:0] thr_cmd_op, tim_cmd_op, eye_cmd_op, dft_cmd_op;
  wire [31:0] thr_cmd_addr, tim_cmd_addr, eye_cmd_addr, dft_cmd_addr;
  wire thr_cmd_ready, tim_cmd_ready, eye_cmd_ready, dft_cmd_ready;
  wire thr_pat_valid, tim_pat_valid, eye_pat_valid, dft_pat_valid;
  wire [1:0] thr_pat_mode, tim_pat_mode, eye_pat_mode, dft_pat_mode;

  wire [RXL*13-1:0] thr_prb_rxph, tim_prb_rxph, eye_prb_rxph, dft_prb_rxph;
  wire [RXL-1:0] thr_prb_rxph_en, tim_prb_rxph_en, eye_prb_rxph_en, dft_prb_rxph_en;
  wire [RXL*7-1:0] thr_prb_thu, tim_prb_thu, eye_prb_thu, dft_prb_thu;
  wire [RXL-1:0] thr_prb_thu_en, tim_prb_thu_en, eye_prb_thu_en, dft_prb_thu_en;
  wire [RXL*7-1:0] thr_prb_thl, tim_prb_thl, eye_prb_thl, dft_prb_thl;
  wire [RXL-1:0] thr_prb_thl_en, tim_prb_thl_en, eye_prb_thl_en, dft_prb_thl_en;
  wire [DQL*10-1:0] thr_prb_txph, tim_prb_txph, dft_prb_txph;
  wire [DQL-1:0] thr_prb_txph_en, tim_prb_txph_en, dft_prb_txph_en;
  wire [5:0] tim_prb_gate;
  wire       tim_prb_gate_en;
  wire thr_ld, tim_ld;
  wire thr_term_force;

  wire thr_done, tim_done, eye_done;
  wire [RXL-1:0] thr_pass, tim_pass;

  // Training results
  wire [RXL*7-1:0] thr_off_up, thr_off_lo;
  wire [RXL*7-1:0] thr_edge_up_lo, thr_edge_up_hi;
  wire [RXL*7-1:0] thr_edge_lo_lo, thr_edge_lo_hi;
  wire [RXL*13-1:0] tim_edge_rx_lo, tim_edge_rx_hi;
  wire [DQL*10-1:0] tim_edge_tx_lo, tim_edge_tx_hi;
  wire [RXL*7-1:0] reg_rs_edge_up_lo, reg_rs_edge_up_hi;
  wire [RXL*7-1:0] reg_rs_edge_lo_lo, reg_rs_edge_lo_hi;
  wire [RXL*13-1:0] reg_rs_edge_rx_lo, reg_rs_edge_rx_hi;
  wire [DQL*10-1:0] reg_rs_edge_tx_lo, reg_rs_edge_tx_hi;
  wire [RXL*7-1:0] trk_edge_up_lo, trk_edge_up_hi;
  wire [RXL*7-1:0] trk_edge_lo_lo, trk_edge_lo_hi;
  wire [RXL*13-1:0] trk_edge_rx_lo, trk_edge_rx_hi;
  wire [DQL*10-1:0] trk_edge_tx_lo, trk_edge_tx_hi;

  // Drift tracker
  wire dft_gap_done;
  wire [RXL-1:0] dft_sh_we_rxph, dft_sh_we_thu, dft_sh_we_thl;
  wire [   DQL-1:0] dft_sh_we_txph;
  wire [RXL*13-1:0] dft_sh_rxph;
  wire [RXL*7-1:0] dft_sh_thu, dft_sh_thl;
  wire [DQL*10-1:0] dft_sh_txph;
  wire [   RXL-1:0] dft_rollback;
  wire [RXL-1:0] dft_clamp, dft_limit;
  wire dft_clamp_evt, dft_limit_evt, dft_rollback_evt;

  // Settings store and update controller
  wire [RXL*7-1:0] upd_rx_pos;
  wire [DQL*4-1:0] upd_tx_dly;
  wire [      5:0] upd_gate;
  wire [RXL*13-1:0] upd_live_rxph, upd_shadow_rxph, upd_prev_rxph;
  wire [RXL*7-1:0] upd_live_thu, upd_shadow_thu, upd_prev_thu;
  wire [RXL*7-1:0] upd_live_thl, upd_shadow_thl, upd_prev_thl;
  wire [DQL*10-1:0] upd_live_txph, upd_shadow_txph, upd_prev_txph;
  wire              upd_bus_own;
  wire              upd_retrain_go;
  wire              upd_scan_go;
  wire              upd_trk_hold;
  wire              upd_swap_evt;
  wire              upd_window_active;
  wire [       1:0] upd_retrain_state;
  wire [       7:0] upd_evt;

  // Error monitor
  wire [RXL*32-1:0] mon_ill_total;
  wire [31:0] mon_crc_rd_total0, mon_crc_rd_total1;
  wire [31:0] mon_crc_wr_total0, mon_crc_wr_total1;
  wire [RXL*16-1:0] mon_win_lane;
  wire [      15:0] mon_win_slice;
  wire [     RXL:0] mon_alarm;
  wire              mon_retrain_req;
  wire              mon_all_clear;
  wire              mon_alarm_evt;

  // Eye scanner status
  wire              eye_busy;
  wire              eye_accept;
  wire              eye_irq;
  wire [      15:0] eye_status;

  // Termination from the registers
  wire [   RXL-1:0] afe_term_en_cfg;

  // ==========================================================================
  // Registers
  // ==========================================================================
  pk_reg #(
      .PK_EYESCAN_EN(PK_EYESCAN_EN),
      .PK_TRACKER_EN(PK_TRACKER_EN)
  ) u_reg (
      .clk              (pk_clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .cfg_cmd_delay    (cfg_cmd_delay),
      .cfg_rl           (cfg_rl),
      .cfg_wl           (cfg_wl),
      .cfg_wcrcl        (cfg_wcrcl),
      .cfg_settle       (cfg_settle),
      .cfg_trefi        (cfg_trefi),
      .cfg_trfc         (cfg_trfc),
      .cfg_resp_timeout (cfg_resp_timeout),
      .cfg_win_deadline (cfg_win_deadline),
      .cfg_ack_latency  (cfg_ack_latency),
      .cfg_backoff      (cfg_backoff),
      .cfg_min_interval (cfg_min_interval),
      .cfg_retrain_limit(cfg_retrain_limit),
      .cfg_term_en      (afe_term_en_cfg),
      .cfg_step_en      (cfg_step_en),
      .cfg_restart_step (cfg_restart_step),
      .cfg_bursts_pp    (cfg_bursts_pp),
      .cfg_pass_tol     (cfg_pass_tol),
      .cfg_retries      (cfg_retries),
      .cfg_min_width    (cfg_min_width),
      .cfg_half_level   (cfg_half_level),
      .cfg_rd_span      (cfg_rd_span),
      .cfg_wr_span      (cfg_wr_span),
      .cfg_agg_en       (cfg_agg_en),
      .cfg_victim_mask  (cfg_victim_mask),
      .cfg_trk_en       (cfg_trk_en),
      .cfg_trk_hyst     (cfg_trk_hyst),
      .cfg_trk_margin   (cfg_trk_margin),
      .cfg_trk_floor    (cfg_trk_floor),
      .cfg_trk_range    (cfg_trk_range),
      .cfg_rb_margin    (cfg_rb_margin),
      .cfg_bucket_log2  (cfg_bucket_log2),
      .cfg_alarm_en     (cfg_alarm_en),
      .cfg_lane_alarm   (cfg_lane_alarm),
      .cfg_slice_alarm  (cfg_slice_alarm),
      .cfg_eye_lane     (cfg_eye_lane),
      .cfg_eye_lower    (cfg_eye_lower),
      .cfg_eye_bursts   (cfg_eye_bursts),
      .reg_train_start  (reg_train_start),
      .reg_restore_start(reg_restore_start),
      .reg_update_req   (reg_update_req),
      .reg_eye_start    (reg_eye_start),
      .reg_mon_clear    (reg_mon_clear),
      .reg_eye_abort    (reg_eye_abort),
      .reg_ov_lane      (reg_ov_lane),
      .reg_ov_we_rx     (reg_ov_we_rx),
      .reg_ov_we_tx     (reg_ov_we_tx),
      .reg_ov_data      (reg_ov_data),
      .reg_rs_rxph      (reg_rs_rxph),
      .reg_rs_thu       (reg_rs_thu),
      .reg_rs_thl       (reg_rs_thl),
      .reg_rs_txph      (reg_rs_txph),
      .reg_rs_gate      (reg_rs_gate),
      .reg_eye_rd       (reg_eye_rd),
      .reg_eye_addr     (reg_eye_addr),
      .eye_rd_data      (eye_rd_data),
      .eye_busy         (eye_busy),
      .eye_done         (eye_irq),
      .eye_status       (eye_status),
      .seq_init_complete(seq_init_complete),
      .seq_train_active (seq_train_active),
      .seq_step         (seq_step),
      .seq_lane_pass    (seq_lane_pass),
      .seq_lane_dead    (seq_lane_dead),
      .seq_fail_step    (seq_fail_step),
      .seq_train_clocks (seq_train_clocks),
      .seq_proto_evt    (seq_proto_evt),
      .seq_done_evt     (seq_done_evt),
      .seq_dead_evt     (seq_dead_evt),
      .aln_tag_err      (aln_tag_err),
      .cod_wq_err       (cod_wq_err),
      .upd_gate         (upd_gate),
      .upd_live_rxph    (upd_live_rxph),
      .upd_live_thu     (upd_live_thu),
      .upd_live_thl     (upd_live_thl),
      .upd_live_txph    (upd_live_txph),
      .upd_shadow_rxph  (upd_shadow_rxph),
      .upd_shadow_thu   (upd_shadow_thu),
      .upd_shadow_thl   (upd_shadow_thl),
      .upd_shadow_txph  (upd_shadow_txph),
      .upd_prev_rxph    (upd_prev_rxph),
      .upd_prev_thu     (upd_prev_thu),
      .upd_prev_thl     (upd_prev_thl),
      .upd_prev_txph    (upd_prev_txph),
      .upd_window_active(upd_window_active),
      .upd_retrain_state(upd_retrain_state),
      .upd_evt          (upd_evt),
      .thr_off_up       (thr_off_up),
      .thr_off_lo       (thr_off_lo),
      .thr_edge_up_lo   (trk_edge_up_lo),
      .thr_edge_up_hi   (trk_edge_up_hi),
      .thr_edge_lo_lo   (trk_edge_lo_lo),
      .thr_edge_lo_hi   (trk_edge_lo_hi),
      .tim_edge_rx_lo   (trk_edge_rx_lo),
      .tim_edge_rx_hi   (trk_edge_rx_hi),
      .tim_edge_tx_lo   (trk_edge_tx_lo),
      .tim_edge_tx_hi   (trk_edge_tx_hi),
      .reg_rs_edge_up_lo(reg_rs_edge_up_lo),
      .reg_rs_edge_up_hi(reg_rs_edge_up_hi),
      .reg_rs_edge_lo_lo(reg_rs_edge_lo_lo),
      .reg_rs_edge_lo_hi(reg_rs_edge_lo_hi),
      .reg_rs_edge_rx_lo(reg_rs_edge_rx_lo),
      .reg_rs_edge_rx_hi(reg_rs_edge_rx_hi),
      .reg_rs_edge_tx_lo(reg_rs_edge_tx_lo),
      .reg_rs_edge_tx_hi(reg_rs_edge_tx_hi),
      .mon_ill_total    (mon_ill_total),
      .mon_crc_rd_total0(mon_crc_rd_total0),
      .mon_crc_rd_total1(mon_crc_rd_total1),
      .mon_crc_wr_total0(mon_crc_wr_total0),
      .mon_crc_wr_total1(mon_crc_wr_total1),
      .mon_win_lane     (mon_win_lane),
      .mon_win_slice    (mon_win_slice),
      .mon_alarm        (mon_alarm),
      .mon_alarm_evt    (mon_alarm_evt),
      .dft_clamp        (dft_clamp),
      .dft_limit        (dft_limit),
      .dft_clamp_evt    (dft_clamp_evt),
      .dft_limit_evt    (dft_limit_evt),
      .dft_rollback_evt (dft_rollback_evt)
  );

  // ==========================================================================
  // Reset synchronizer, DFI input register and termination
  // ==========================================================================
  pk_glue u_glue (
      .pk_clk         (pk_clk),
      .pk_rst_n       (pk_rst_n),
      .dfi_cmd_valid  (dfi_cmd_valid),
      .dfi_cmd_op     (dfi_cmd_op),
      .dfi_cmd_addr   (dfi_cmd_addr),
      .dfi_rddata_en  (dfi_rddata_en),
      .dfi_wrdata_en  (dfi_wrdata_en),
      .afe_term_en_cfg(afe_term_en_cfg),
      .thr_term_force (thr_term_force),
      .afe_term_en    (afe_term_en),
      .rst_n          (rst_n),
      .dfi_cmd_valid_q(dfi_cmd_valid_q),
      .dfi_cmd_op_q   (dfi_cmd_op_q),
      .dfi_cmd_addr_q (dfi_cmd_addr_q),
      .dfi_rddata_en_q(dfi_rddata_en_q),
      .dfi_wrdata_en_q(dfi_wrdata_en_q)
  );

  // ==========================================================================
  // Training sequencer and command path
  // ==========================================================================
  pk_seq u_seq (
      .clk              (pk_clk),
      .rst_n            (rst_n),
      .dfi_cmd_valid    (dfi_cmd_valid_q),
      .dfi_cmd_op       (dfi_cmd_op_q),
      .dfi_cmd_addr     (dfi_cmd_addr_q),
      .dfi_rddata_en    (dfi_rddata_en_q),
      .dfi_wrdata_en    (dfi_wrdata_en_q),
      .dram_cmd_valid   (dram_cmd_valid),
      .dram_cmd_op      (dram_cmd_op),
      .dram_cmd_addr    (dram_cmd_addr),
      .cfg_cmd_delay    (cfg_cmd_delay),
      .cfg_rl           (cfg_rl),
      .cfg_wl           (cfg_wl),
      .cfg_wcrcl        (cfg_wcrcl),
      .cfg_trefi        (cfg_trefi),
      .cfg_trfc         (cfg_trfc),
      .cfg_ack_latency  (cfg_ack_latency),
      .cfg_step_en      (cfg_step_en),
      .cfg_restart_step (cfg_restart_step),
      .cfg_retries      (cfg_retries),
      .cfg_trk_en       (cfg_trk_en),
      .reg_train_start  (reg_train_start),
      .reg_restore_start(reg_restore_start),
      .upd_bus_own      (upd_bus_own),
      .upd_retrain_go   (upd_retrain_go),
      .upd_scan_go      (upd_scan_go),
      .pat_cmd_valid    (pat_cmd_valid),
      .pat_cmd_op       (pat_cmd_op),
      .pat_cmd_addr     (pat_cmd_addr),
      .pat_cmd_ready    (pat_cmd_ready),
      .thr_cmd_valid    (thr_cmd_valid),
      .thr_cmd_op       (thr_cmd_op),
      .thr_cmd_addr     (thr_cmd_addr),
      .thr_cmd_ready    (thr_cmd_ready),
      .tim_cmd_valid    (tim_cmd_valid),
      .tim_cmd_op       (tim_cmd_op),
      .tim_cmd_addr     (tim_cmd_addr),
      .tim_cmd_ready    (tim_cmd_ready),
      .eye_cmd_valid    (eye_cmd_valid),
      .eye_cmd_op       (eye_cmd_op),
      .eye_cmd_addr     (eye_cmd_addr),
      .eye_cmd_ready    (eye_cmd_ready),
      .dft_cmd_valid    (dft_cmd_valid),
      .dft_cmd_op       (dft_cmd_op),
      .dft_cmd_addr     (dft_cmd_addr),
      .dft_cmd_ready    (dft_cmd_ready),
      .thr_done         (thr_done),
      .thr_pass         (thr_pass),
      .tim_done         (tim_done),
      .tim_pass         (tim_pass),
      .eye_done         (eye_done),
      .dft_gap_done     (dft_gap_done),
      .aln_busy         (aln_busy),
      .seq_iss_valid    (seq_iss_valid),
      .seq_iss_op       (seq_iss_op),
      .seq_txpat_req    (seq_txpat_req),
      .seq_owner        (seq_owner),
      .seq_init_complete(seq_init_complete),
      .seq_train_active (seq_train_active),
      .seq_retrain_done (seq_retrain_done),
      .seq_step         (seq_step),
      .seq_lanes        (seq_lanes),
      .seq_abort        (seq_abort),
      .seq_thr_start    (seq_thr_start),
      .seq_tim_start    (seq_tim_start),
      .seq_eye_start    (seq_eye_start),
      .seq_gap_start    (seq_gap_start),
      .seq_gap_active   (seq_gap_active),
      .seq_gap_left     (seq_gap_left),
      .seq_lane_pass    (seq_lane_pass),
      .seq_lane_dead    (seq_lane_dead),
      .seq_fail_step    (seq_fail_step),
      .seq_train_clocks (seq_train_clocks),
      .seq_proto_evt    (seq_proto_evt),
      .seq_done_evt     (seq_done_evt),
      .seq_dead_evt     (seq_dead_evt)
  );

  assign dfi_init_complete = seq_init_complete;

  // ==========================================================================
  // Lane codec
  // ==========================================================================
  pk_cod u_cod (
      .clk             (pk_clk),
      .rst_n           (rst_n),
      .dfi_wrdata_en   (dfi_wrdata_en),
      .dfi_wrdata      (dfi_wrdata),
      .cod_tx_valid    (cod_tx_valid),
      .cod_tx_sym      (cod_tx_sym),
      .aln_rx_valid    (aln_rx_valid),
      .aln_rx_tag      (aln_rx_tag),
      .aln_rx_sym      (aln_rx_sym),
      .aln_tag_err     (aln_tag_err),
      .aln_busy        (aln_busy),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_err  (dfi_rddata_err),
      .cod_ill_valid   (cod_ill_valid),
      .cod_ill_cnt     (cod_ill_cnt),
      .cod_crc_valid   (cod_crc_valid),
      .cod_crc_write   (cod_crc_write),
      .cod_crc_fail    (cod_crc_fail),
      .cod_wq_err      (cod_wq_err)
  );

  // ==========================================================================
  // Alignment
  // ==========================================================================
  pk_aln u_aln (
      .clk           (pk_clk),
      .rst_n         (rst_n),
      .afe_rx_sym    (afe_rx_sym),
      .afe_tx_sym    (afe_tx_sym),
      .afe_tx_en     (afe_tx_en),
      .cod_tx_valid  (cod_tx_valid),
      .cod_tx_sym    (cod_tx_sym),
      .pat_tx_valid  (pat_tx_valid),
      .pat_tx_sym    (pat_tx_sym),
      .seq_iss_valid (seq_iss_valid),
      .seq_iss_op    (seq_iss_op),
      .dram_cmd_valid(dram_cmd_valid),
      .dram_cmd_op   (dram_cmd_op),
      .cfg_cmd_delay (cfg_cmd_delay),
      .cfg_rl        (cfg_rl),
      .cfg_wl        (cfg_wl),
      .cfg_wcrcl     (cfg_wcrcl),
      .upd_rx_pos    (upd_rx_pos),
      .upd_tx_dly    (upd_tx_dly),
      .upd_gate      (upd_gate),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_tag    (aln_rx_tag),
      .aln_rx_sym    (aln_rx_sym),
      .aln_raw_sym   (aln_raw_sym),
      .aln_busy      (aln_busy),
      .aln_pin_busy  (aln_pin_busy),
      .aln_tag_err   (aln_tag_err)
  );

  // ==========================================================================
  // Pattern engine
  // ==========================================================================
  pk_pat u_pat (
      .clk            (pk_clk),
      .rst_n          (rst_n),
      .seq_owner      (seq_owner),
      .seq_txpat_req  (seq_txpat_req),
      .cfg_agg_en     (cfg_agg_en),
      .cfg_victim_mask(cfg_victim_mask),
      .thr_pat_valid  (thr_pat_valid),
      .thr_pat_mode   (thr_pat_mode),
      .tim_pat_valid  (tim_pat_valid),
      .tim_pat_mode   (tim_pat_mode),
      .eye_pat_valid  (eye_pat_valid),
      .eye_pat_mode   (eye_pat_mode),
      .dft_pat_valid  (dft_pat_valid),
      .dft_pat_mode   (dft_pat_mode),
      .pat_mode_done  (pat_mode_done),
      .pat_cmd_valid  (pat_cmd_valid),
      .pat_cmd_op     (pat_cmd_op),
      .pat_cmd_addr   (pat_cmd_addr),
      .pat_cmd_ready  (pat_cmd_ready),
      .pat_tx_valid   (pat_tx_valid),
      .pat_tx_sym     (pat_tx_sym),
      .aln_rx_valid   (aln_rx_valid),
      .aln_rx_tag     (aln_rx_tag),
      .aln_rx_sym     (aln_rx_sym),
      .pat_res_valid  (pat_res_valid),
      .pat_res_sym_err(pat_res_sym_err),
      .pat_res_up_err (pat_res_up_err),
      .pat_res_lo_err (pat_res_lo_err)
  );

  // ==========================================================================
  // Threshold calibration
  // ==========================================================================
  pk_thr u_thr (
      .clk            (pk_clk),
      .rst_n          (rst_n),
      .own            (seq_owner == PK_OWN_THR),
      .seq_start      (seq_thr_start),
      .seq_step       (seq_step),
      .seq_lanes      (seq_lanes),
      .seq_abort      (seq_abort),
      .thr_done       (thr_done),
      .thr_pass       (thr_pass),
      .cfg_settle     (cfg_settle),
      .cfg_bursts_pp  (cfg_bursts_pp),
      .cfg_pass_tol   (cfg_pass_tol),
      .cfg_min_width  (cfg_min_width),
      .cfg_half_level (cfg_half_level),
      .cfg_rl         (cfg_rl),
      .cfg_cmd_delay  (cfg_cmd_delay),
      .aln_busy       (aln_busy),
      .aln_raw_sym    (aln_raw_sym),
      .pat_mode_done  (pat_mode_done),
      .pat_res_valid  (pat_res_valid),
      .pat_res_sym_err(pat_res_sym_err),
      .pat_res_up_err (pat_res_up_err),
      .pat_res_lo_err (pat_res_lo_err),
      .upd_live_rxph  (upd_live_rxph),
      .upd_live_thu   (upd_live_thu),
      .upd_live_thl   (upd_live_thl),
      .thr_cmd_valid  (thr_cmd_valid),
      .thr_cmd_op     (thr_cmd_op),
      .thr_cmd_addr   (thr_cmd_addr),
      .thr_cmd_ready  (thr_cmd_ready),
      .thr_pat_valid  (thr_pat_valid),
      .thr_pat_mode   (thr_pat_mode),
      .thr_prb_rxph   (thr_prb_rxph),
      .thr_prb_rxph_en(thr_prb_rxph_en),
      .thr_prb_thu    (thr_prb_thu),
      .thr_prb_thu_en (thr_prb_thu_en),
      .thr_prb_thl    (thr_prb_thl),
      .thr_prb_thl_en (thr_prb_thl_en),
      .thr_prb_txph   (thr_prb_txph),
      .thr_prb_txph_en(thr_prb_txph_en),
      .thr_ld         (thr_ld),
      .thr_term_force (thr_term_force),
      .thr_off_up     (thr_off_up),
      .thr_off_lo     (thr_off_lo),
      .thr_edge_up_lo (thr_edge_up_lo),
      .thr_edge_up_hi (thr_edge_up_hi),
      .thr_edge_lo_lo (thr_edge_lo_lo),
      .thr_edge_lo_hi (thr_edge_lo_hi)
  );

  // ==========================================================================
  // Timing training
  // ==========================================================================
  pk_tim u_tim (
      .clk            (pk_clk),
      .rst_n          (rst_n),
      .own            (seq_owner == PK_OWN_TIM),
      .seq_start      (seq_tim_start),
      .seq_step       (seq_step),
      .seq_lanes      (seq_lanes),
      .seq_abort      (seq_abort),
      .tim_done       (tim_done),
      .tim_pass       (tim_pass),
      .cfg_settle     (cfg_settle),
      .cfg_bursts_pp  (cfg_bursts_pp),
      .cfg_pass_tol   (cfg_pass_tol),
      .cfg_min_width  (cfg_min_width),
      .cfg_rd_span    (cfg_rd_span),
      .cfg_wr_span    (cfg_wr_span),
      .cfg_rl         (cfg_rl),
      .cfg_wl         (cfg_wl),
      .cfg_cmd_delay  (cfg_cmd_delay),
      .aln_busy       (aln_busy),
      .aln_rx_valid   (aln_rx_valid),
      .aln_rx_tag     (aln_rx_tag),
      .aln_rx_sym     (aln_rx_sym),
      .pat_mode_done  (pat_mode_done),
      .pat_res_valid  (pat_res_valid),
      .pat_res_sym_err(pat_res_sym_err),
      .pat_res_up_err (pat_res_up_err),
      .pat_res_lo_err (pat_res_lo_err),
      .upd_live_rxph  (upd_live_rxph),
      .upd_live_thu   (upd_live_thu),
      .upd_live_thl   (upd_live_thl),
      .upd_live_txph  (upd_live_txph),
      .upd_gate       (upd_gate),
      .tim_cmd_valid  (tim_cmd_valid),
      .tim_cmd_op     (tim_cmd_op),
      .tim_cmd_addr   (tim_cmd_addr),
      .tim_cmd_ready  (tim_cmd_ready),
      .tim_pat_valid  (tim_pat_valid),
      .tim_pat_mode   (tim_pat_mode),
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
      .tim_edge_rx_lo (tim_edge_rx_lo),
      .tim_edge_rx_hi (tim_edge_rx_hi),
      .tim_edge_tx_lo (tim_edge_tx_lo),
      .tim_edge_tx_hi (tim_edge_tx_hi)
  );

  // ==========================================================================
  // Eye scanner
  // ==========================================================================
  generate
    if (PK_EYESCAN_EN != 0) begin : g_eye
      pk_eye u_eye (
          .clk              (pk_clk),
          .rst_n            (rst_n),
          .own              (seq_owner == PK_OWN_EYE),
          .seq_start        (seq_eye_start),
          .seq_abort        (seq_abort),
          .eye_done         (eye_done),
          .eye_busy         (eye_busy),
          .reg_eye_start    (reg_eye_start),
          .reg_eye_abort    (reg_eye_abort),
          .seq_init_complete(seq_init_complete),
          .seq_lane_dead    (seq_lane_dead),
          .upd_retrain_state(upd_retrain_state),
          .eye_accept       (eye_accept),
          .eye_irq          (eye_irq),
          .eye_status       (eye_status),
          .cfg_settle       (cfg_settle),
          .cfg_cmd_delay    (cfg_cmd_delay),
          .cfg_rl           (cfg_rl),
          .cfg_eye_lane     (cfg_eye_lane),
          .cfg_eye_lower    (cfg_eye_lower),
          .cfg_eye_bursts   (cfg_eye_bursts),
          .aln_busy         (aln_busy),
          .pat_mode_done    (pat_mode_done),
          .pat_res_valid    (pat_res_valid),
          .pat_res_up_err   (pat_res_up_err),
          .pat_res_lo_err   (pat_res_lo_err),
          .upd_live_rxph    (upd_live_rxph),
          .upd_live_thu     (upd_live_thu),
          .upd_live_thl     (upd_live_thl),
          .eye_cmd_valid    (eye_cmd_valid),
          .eye_cmd_op       (eye_cmd_op),
          .eye_cmd_addr     (eye_cmd_addr),
          .eye_cmd_ready    (eye_cmd_ready),
          .eye_pat_valid    (eye_pat_valid),
          .eye_pat_mode     (eye_pat_mode),
          .eye_prb_rxph     (eye_prb_rxph),
          .eye_prb_rxph_en  (eye_prb_rxph_en),
          .eye_prb_thu      (eye_prb_thu),
          .eye_prb_thu_en   (eye_prb_thu_en),
          .eye_prb_thl      (eye_prb_thl),
          .eye_prb_thl_en   (eye_prb_thl_en),
          .reg_eye_rd       (reg_eye_rd),
          .reg_eye_addr     (reg_eye_addr),
          .eye_rd_data      (eye_rd_data)
      );
    end else begin : g_no_eye
      // Scanner inputs have no reader in this build
      wire unused_eye = ^{cfg_eye_lane, cfg_eye_lower, cfg_eye_bursts, reg_eye_rd,
                          reg_eye_addr, seq_eye_start, eye_cmd_ready, reg_eye_start,
                          reg_eye_abort};

      assign eye_done        = 1'b0;
      assign eye_busy        = 1'b0;
      assign eye_accept      = 1'b0;
      assign eye_irq         = 1'b0;
      assign eye_status      = 16'd0;
      assign eye_cmd_valid   = 1'b0;
      assign eye_cmd_op      = PK_OP_NOP;
      assign eye_cmd_addr    = 32'd0;
      assign eye_pat_valid   = 1'b0;
      assign eye_pat_mode    = PK_PM_PRBS;
      assign eye_prb_rxph    = {RXL * 13{1'b0}};
      assign eye_prb_rxph_en = {RXL{1'b0}};
      assign eye_prb_thu     = {RXL * 7{1'b0}};
      assign eye_prb_thu_en  = {RXL{1'b0}};
      assign eye_prb_thl     = {RXL * 7{1'b0}};
      assign eye_prb_thl_en  = {RXL{1'b0}};
      assign eye_rd_data     = 32'd0;
    end
  endgenerate

  // ==========================================================================
  // Error monitor
  // ==========================================================================
  pk_mon u_mon (
      .clk              (pk_clk),
      .rst_n            (rst_n),
      .cfg_bucket_log2  (cfg_bucket_log2),
      .cfg_alarm_en     (cfg_alarm_en),
      .cfg_lane_alarm   (cfg_lane_alarm),
      .cfg_slice_alarm  (cfg_slice_alarm),
      .reg_mon_clear    (reg_mon_clear),
      .seq_init_complete(seq_init_complete),
      .seq_lane_dead    (seq_lane_dead),
      .seq_retrain_done (seq_retrain_done),
      .cod_ill_valid    (cod_ill_valid),
      .cod_ill_cnt      (cod_ill_cnt),
      .cod_crc_valid    (cod_crc_valid),
      .cod_crc_write    (cod_crc_write),
      .cod_crc_fail     (cod_crc_fail),
      .mon_ill_total    (mon_ill_total),
      .mon_crc_rd_total0(mon_crc_rd_total0),
      .mon_crc_rd_total1(mon_crc_rd_total1),
      .mon_crc_wr_total0(mon_crc_wr_total0),
      .mon_crc_wr_total1(mon_crc_wr_total1),
      .mon_win_lane     (mon_win_lane),
      .mon_win_slice    (mon_win_slice),
      .mon_alarm        (mon_alarm),
      .mon_retrain_req  (mon_retrain_req),
      .mon_all_clear    (mon_all_clear),
      .mon_alarm_evt    (mon_alarm_evt)
  );

  // ==========================================================================
  // Drift tracker
  // ==========================================================================
  pk_dft_edge u_dft_edge (
      .thr_edge_up_lo   (thr_edge_up_lo),
      .thr_edge_up_hi   (thr_edge_up_hi),
      .thr_edge_lo_lo   (thr_edge_lo_lo),
      .thr_edge_lo_hi   (thr_edge_lo_hi),
      .tim_edge_rx_lo   (tim_edge_rx_lo),
      .tim_edge_rx_hi   (tim_edge_rx_hi),
      .tim_edge_tx_lo   (tim_edge_tx_lo),
      .tim_edge_tx_hi   (tim_edge_tx_hi),
      .reg_rs_edge_up_lo(reg_rs_edge_up_lo),
      .reg_rs_edge_up_hi(reg_rs_edge_up_hi),
      .reg_rs_edge_lo_lo(reg_rs_edge_lo_lo),
      .reg_rs_edge_lo_hi(reg_rs_edge_lo_hi),
      .reg_rs_edge_rx_lo(reg_rs_edge_rx_lo),
      .reg_rs_edge_rx_hi(reg_rs_edge_rx_hi),
      .reg_rs_edge_tx_lo(reg_rs_edge_tx_lo),
      .reg_rs_edge_tx_hi(reg_rs_edge_tx_hi),
      .trk_edge_up_lo   (trk_edge_up_lo),
      .trk_edge_up_hi   (trk_edge_up_hi),
      .trk_edge_lo_lo   (trk_edge_lo_lo),
      .trk_edge_lo_hi   (trk_edge_lo_hi),
      .trk_edge_rx_lo   (trk_edge_rx_lo),
      .trk_edge_rx_hi   (trk_edge_rx_hi),
      .trk_edge_tx_lo   (trk_edge_tx_lo),
      .trk_edge_tx_hi   (trk_edge_tx_hi)
  );

  generate
    if (PK_TRACKER_EN != 0) begin : g_dft
      pk_dft u_dft (
          .clk             (pk_clk),
          .rst_n           (rst_n),
          .own             (seq_owner == PK_OWN_DFT),
          .seq_gap_start   (seq_gap_start),
          .seq_gap_active  (seq_gap_active),
          .seq_gap_left    (seq_gap_left),
          .seq_abort       (seq_abort),
          .seq_lane_dead   (seq_lane_dead),
          .dft_gap_done    (dft_gap_done),
          .cfg_trk_en      (cfg_trk_en),
          .cfg_settle      (cfg_settle),
          .cfg_cmd_delay   (cfg_cmd_delay),
          .cfg_rl          (cfg_rl),
          .cfg_wl          (cfg_wl),
          .cfg_wcrcl       (cfg_wcrcl),
          .cfg_trk_hyst    (cfg_trk_hyst),
          .cfg_trk_margin  (cfg_trk_margin),
          .cfg_trk_floor   (cfg_trk_floor),
          .cfg_trk_range   (cfg_trk_range),
          .cfg_rb_margin   (cfg_rb_margin),
          .cfg_pass_tol    (cfg_pass_tol),
          .aln_busy        (aln_busy),
          .pat_mode_done   (pat_mode_done),
          .pat_res_valid   (pat_res_valid),
          .pat_res_sym_err (pat_res_sym_err),
          .pat_res_up_err  (pat_res_up_err),
          .pat_res_lo_err  (pat_res_lo_err),
          .upd_trk_hold    (upd_trk_hold),
          .upd_swap_evt    (upd_swap_evt),
          .upd_retrain_go  (upd_retrain_go),
          .upd_live_rxph   (upd_live_rxph),
          .upd_live_thu    (upd_live_thu),
          .upd_live_thl    (upd_live_thl),
          .upd_live_txph   (upd_live_txph),
          .upd_prev_rxph   (upd_prev_rxph),
          .upd_prev_thu    (upd_prev_thu),
          .upd_prev_thl    (upd_prev_thl),
          .upd_prev_txph   (upd_prev_txph),
          .thr_edge_up_lo  (trk_edge_up_lo),
          .thr_edge_up_hi  (trk_edge_up_hi),
          .thr_edge_lo_lo  (trk_edge_lo_lo),
          .thr_edge_lo_hi  (trk_edge_lo_hi),
          .tim_edge_rx_lo  (trk_edge_rx_lo),
          .tim_edge_rx_hi  (trk_edge_rx_hi),
          .tim_edge_tx_lo  (trk_edge_tx_lo),
          .tim_edge_tx_hi  (trk_edge_tx_hi),
          .dft_cmd_valid   (dft_cmd_valid),
          .dft_cmd_op      (dft_cmd_op),
          .dft_cmd_addr    (dft_cmd_addr),
          .dft_cmd_ready   (dft_cmd_ready),
          .dft_pat_valid   (dft_pat_valid),
          .dft_pat_mode    (dft_pat_mode),
          .dft_prb_rxph    (dft_prb_rxph),
          .dft_prb_rxph_en (dft_prb_rxph_en),
          .dft_prb_thu     (dft_prb_thu),
          .dft_prb_thu_en  (dft_prb_thu_en),
          .dft_prb_thl     (dft_prb_thl),
          .dft_prb_thl_en  (dft_prb_thl_en),
          .dft_prb_txph    (dft_prb_txph),
          .dft_prb_txph_en (dft_prb_txph_en),
          .dft_sh_we_rxph  (dft_sh_we_rxph),
          .dft_sh_we_thu   (dft_sh_we_thu),
          .dft_sh_we_thl   (dft_sh_we_thl),
          .dft_sh_we_txph  (dft_sh_we_txph),
          .dft_sh_rxph     (dft_sh_rxph),
          .dft_sh_thu      (dft_sh_thu),
          .dft_sh_thl      (dft_sh_thl),
          .dft_sh_txph     (dft_sh_txph),
          .dft_rollback    (dft_rollback),
          .dft_clamp       (dft_clamp),
          .dft_limit       (dft_limit),
          .dft_clamp_evt   (dft_clamp_evt),
          .dft_limit_evt   (dft_limit_evt),
          .dft_rollback_evt(dft_rollback_evt)
      );
    end else begin : g_no_dft
      // Tracker inputs have no reader in this build
      wire unused_dft = ^{cfg_trk_hyst, cfg_trk_margin, cfg_trk_floor, cfg_trk_range,
                          cfg_rb_margin, seq_gap_start, seq_gap_left, dft_cmd_ready,
                          upd_trk_hold, upd_swap_evt};

      assign dft_gap_done     = 1'b1;
      assign dft_cmd_valid    = 1'b0;
      assign dft_cmd_op       = PK_OP_NOP;
      assign dft_cmd_addr     = 32'd0;
      assign dft_pat_valid    = 1'b0;
      assign dft_pat_mode     = PK_PM_PRBS;
      assign dft_prb_rxph     = {RXL * 13{1'b0}};
      assign dft_prb_rxph_en  = {RXL{1'b0}};
      assign dft_prb_thu      = {RXL * 7{1'b0}};
      assign dft_prb_thu_en   = {RXL{1'b0}};
      assign dft_prb_thl      = {RXL * 7{1'b0}};
      assign dft_prb_thl_en   = {RXL{1'b0}};
      assign dft_prb_txph     = {DQL * 10{1'b0}};
      assign dft_prb_txph_en  = {DQL{1'b0}};
      assign dft_sh_we_rxph   = {RXL{1'b0}};
      assign dft_sh_we_thu    = {RXL{1'b0}};
      assign dft_sh_we_thl    = {RXL{1'b0}};
      assign dft_sh_we_txph   = {DQL{1'b0}};
      assign dft_sh_rxph      = {RXL * 13{1'b0}};
      assign dft_sh_thu       = {RXL * 7{1'b0}};
      assign dft_sh_thl       = {RXL * 7{1'b0}};
      assign dft_sh_txph      = {DQL * 10{1'b0}};
      assign dft_rollback     = {RXL{1'b0}};
      assign dft_clamp        = {RXL{1'b0}};
      assign dft_limit        = {RXL{1'b0}};
      assign dft_clamp_evt    = 1'b0;
      assign dft_limit_evt    = 1'b0;
      assign dft_rollback_evt = 1'b0;
    end
  endgenerate

  // ==========================================================================
  // Settings store and update controller
  // ==========================================================================
  pk_upd u_upd (
      .clk              (pk_clk),
      .rst_n            (rst_n),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_type  (dfi_phyupd_type),
      .dfi_phyupd_ack   (dfi_phyupd_ack),
      .afe_rx_pi        (afe_rx_pi),
      .afe_tx_pi        (afe_tx_pi),
      .afe_thr_upper    (afe_thr_upper),
      .afe_thr_lower    (afe_thr_lower),
      .upd_rx_pos       (upd_rx_pos),
      .upd_tx_dly       (upd_tx_dly),
      .upd_gate         (upd_gate),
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
      .seq_owner        (seq_owner),
      .seq_init_complete(seq_init_complete),
      .seq_train_active (seq_train_active),
      .seq_retrain_done (seq_retrain_done),
      .seq_gap_start    (seq_gap_start),
      .seq_gap_active   (seq_gap_active),
      .seq_lane_dead    (seq_lane_dead),
      .seq_restore      (reg_restore_start),
      .aln_pin_busy     (aln_pin_busy),
      .seq_iss_valid    (seq_iss_valid),
      .seq_iss_op       (seq_iss_op),
      .mon_retrain_req  (mon_retrain_req),
      .mon_all_clear    (mon_all_clear),
      .reg_update_req   (reg_update_req),
      .reg_train_start  (reg_train_start),
      .reg_eye_start    (eye_accept),
      .reg_ov_lane      (reg_ov_lane),
      .reg_ov_we_rx     (reg_ov_we_rx),
      .reg_ov_we_tx     (reg_ov_we_tx),
      .reg_ov_data      (reg_ov_data),
      .reg_rs_rxph      (reg_rs_rxph),
      .reg_rs_thu       (reg_rs_thu),
      .reg_rs_thl       (reg_rs_thl),
      .reg_rs_txph      (reg_rs_txph),
      .reg_rs_gate      (reg_rs_gate),
      .thr_prb_rxph     (thr_prb_rxph),
      .thr_prb_rxph_en  (thr_prb_rxph_en),
      .thr_prb_thu      (thr_prb_thu),
      .thr_prb_thu_en   (thr_prb_thu_en),
      .thr_prb_thl      (thr_prb_thl),
      .thr_prb_thl_en   (thr_prb_thl_en),
      .thr_prb_txph     (thr_prb_txph),
      .thr_prb_txph_en  (thr_prb_txph_en),
      .thr_ld           (thr_ld),
      .tim_prb_rxph     (tim_prb_rxph),
      .tim_prb_rxph_en  (tim_prb_rxph_en),
      .tim_prb_thu      (tim_prb_thu),
      .tim_prb_thu_en   (tim_prb_thu_en),
      .tim_prb_thl      (tim_prb_thl),
      .tim_prb_thl_en   (tim_prb_thl_en),
      .tim_prb_txph     (tim_prb_txph),
      .tim_prb_txph_en  (tim_prb_txph_en),
      .tim_prb_gate     (tim_prb_gate),
      .tim_prb_gate_en  (tim_prb_gate_en),
      .tim_ld           (tim_ld),
      .eye_prb_rxph     (eye_prb_rxph),
      .eye_prb_rxph_en  (eye_prb_rxph_en),
      .eye_prb_thu      (eye_prb_thu),
      .eye_prb_thu_en   (eye_prb_thu_en),
      .eye_prb_thl      (eye_prb_thl),
      .eye_prb_thl_en   (eye_prb_thl_en),
      .dft_prb_rxph     (dft_prb_rxph),
      .dft_prb_rxph_en  (dft_prb_rxph_en),
      .dft_prb_thu      (dft_prb_thu),
      .dft_prb_thu_en   (dft_prb_thu_en),
      .dft_prb_thl      (dft_prb_thl),
      .dft_prb_thl_en   (dft_prb_thl_en),
      .dft_prb_txph     (dft_prb_txph),
      .dft_prb_txph_en  (dft_prb_txph_en),
      .dft_gap_done     (dft_gap_done),
      .dft_sh_we_rxph   (dft_sh_we_rxph),
      .dft_sh_we_thu    (dft_sh_we_thu),
      .dft_sh_we_thl    (dft_sh_we_thl),
      .dft_sh_we_txph   (dft_sh_we_txph),
      .dft_sh_rxph      (dft_sh_rxph),
      .dft_sh_thu       (dft_sh_thu),
      .dft_sh_thl       (dft_sh_thl),
      .dft_sh_txph      (dft_sh_txph),
      .dft_rollback     (dft_rollback),
      .upd_live_rxph    (upd_live_rxph),
      .upd_live_thu     (upd_live_thu),
      .upd_live_thl     (upd_live_thl),
      .upd_live_txph    (upd_live_txph),
      .upd_shadow_rxph  (upd_shadow_rxph),
      .upd_shadow_thu   (upd_shadow_thu),
      .upd_shadow_thl   (upd_shadow_thl),
      .upd_shadow_txph  (upd_shadow_txph),
      .upd_prev_rxph    (upd_prev_rxph),
      .upd_prev_thu     (upd_prev_thu),
      .upd_prev_thl     (upd_prev_thl),
      .upd_prev_txph    (upd_prev_txph),
      .upd_bus_own      (upd_bus_own),
      .upd_retrain_go   (upd_retrain_go),
      .upd_scan_go      (upd_scan_go),
      .upd_trk_hold     (upd_trk_hold),
      .upd_swap_evt     (upd_swap_evt),
      .upd_window_active(upd_window_active),
      .upd_retrain_state(upd_retrain_state),
      .upd_evt          (upd_evt)
  );

endmodule
