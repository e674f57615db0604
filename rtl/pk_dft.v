// ============================================================================
// pk_dft.v : drift tracker, refresh-gap sequencer and lanes
// ============================================================================

module pk_dft (
    input wire clk,
    input wire rst_n,

    // Gap ownership and step control
    input  wire        own,
    input  wire        seq_gap_start,
    input  wire        seq_gap_active,
    input  wire [15:0] seq_gap_left,
    input  wire        seq_abort,
    input  wire [17:0] seq_lane_dead,
    output wire        dft_gap_done,

    // Configuration
    input wire       cfg_trk_en,
    input wire [3:0] cfg_settle,
    input wire [3:0] cfg_cmd_delay,
    input wire [4:0] cfg_rl,
    input wire [3:0] cfg_wl,
    input wire [3:0] cfg_wcrcl,
    input wire [2:0] cfg_trk_hyst,
    input wire [7:0] cfg_trk_margin,
    input wire [3:0] cfg_trk_floor,
    input wire [7:0] cfg_trk_range,
    input wire [7:0] cfg_rb_margin,
    input wire [7:0] cfg_pass_tol,

    // Lane state and burst results
    input wire [ 17:0] aln_busy,
    input wire         pat_mode_done,
    input wire         pat_res_valid,
    input wire [107:0] pat_res_sym_err,
    input wire [107:0] pat_res_up_err,
    input wire [107:0] pat_res_lo_err,

    // Settings store
    input wire         upd_trk_hold,
    input wire         upd_swap_evt,
    input wire         upd_retrain_go,
    input wire [233:0] upd_live_rxph,
    input wire [125:0] upd_live_thu,
    input wire [125:0] upd_live_thl,
    input wire [159:0] upd_live_txph,
    input wire [233:0] upd_prev_rxph,
    input wire [125:0] upd_prev_thu,
    input wire [125:0] upd_prev_thl,
    input wire [159:0] upd_prev_txph,

    // Trained eye edges
    input wire [125:0] thr_edge_up_lo,
    input wire [125:0] thr_edge_up_hi,
    input wire [125:0] thr_edge_lo_lo,
    input wire [125:0] thr_edge_lo_hi,
    input wire [233:0] tim_edge_rx_lo,
    input wire [233:0] tim_edge_rx_hi,
    input wire [159:0] tim_edge_tx_lo,
    input wire [159:0] tim_edge_tx_hi,

    // Commands and pattern mode
    output wire        dft_cmd_valid,
    output wire [ 2:0] dft_cmd_op,
    output wire [31:0] dft_cmd_addr,
    input  wire        dft_cmd_ready,
    output wire        dft_pat_valid,
    output wire [ 1:0] dft_pat_mode,

    // Probes
    output wire [233:0] dft_prb_rxph,
    output wire [ 17:0] dft_prb_rxph_en,
    output wire [125:0] dft_prb_thu,
    output wire [ 17:0] dft_prb_thu_en,
    output wire [125:0] dft_prb_thl,
    output wire [ 17:0] dft_prb_thl_en,
    output wire [159:0] dft_prb_txph,
    output wire [ 15:0] dft_prb_txph_en,

    // Shadow steps and rollback
    output wire [ 17:0] dft_sh_we_rxph,
    output wire [ 17:0] dft_sh_we_thu,
    output wire [ 17:0] dft_sh_we_thl,
    output wire [ 15:0] dft_sh_we_txph,
    output wire [233:0] dft_sh_rxph,
    output wire [125:0] dft_sh_thu,
    output wire [125:0] dft_sh_thl,
    output wire [159:0] dft_sh_txph,
    output wire [ 17:0] dft_rollback,

    // Status
    output wire [17:0] dft_clamp,
    output wire [17:0] dft_limit,
    output wire        dft_clamp_evt,
    output wire        dft_limit_evt,
    output wire        dft_rollback_evt
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer PW = PK_RXPH_W;
  localparam integer TW = PK_TXPH_W;
  localparam integer DW = PK_DAC_W;
  localparam integer EW = PK_ERRCNT_W;

  // ==========================================================================
  // Configuration for the lanes
  // ==========================================================================
  localparam integer TRACK_W = 23;

  reg  [TRACK_W-1:0] track_in_q;
  reg  [        2:0] hyst_q;
  reg  [        7:0] d_margin_q;
  reg  [        3:0] floor_q;
  reg  [        7:0] range_q;
  reg  [        7:0] rb_margin_q;
  reg                retune_q;
  reg                resize_q;
  reg                ref_stale_q;
  reg                relearn_q;

  wire [TRACK_W-1:0] track_lane = {hyst_q, d_margin_q, floor_q, range_q};

  // The lanes take a TRACK change in the clock of retune_q, one clock after
  // it enters, so the sequencer can drop the steps of a gap that probed or
  // judged its range ends under both values. A new HYSTERESIS needs no
  // strobe, because a lane steps only in the direction of the vote that
  // reaches the level.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q  <= {TRACK_W{1'b0}};
      hyst_q      <= 3'd0;
      d_margin_q  <= 8'd0;
      floor_q     <= 4'd0;
      range_q     <= 8'd0;
      rb_margin_q <= 8'd0;
      retune_q    <= 1'b0;
      resize_q    <= 1'b0;
    end else begin
      track_in_q  <= {cfg_trk_hyst, cfg_trk_margin, cfg_trk_floor, cfg_trk_range};
      hyst_q      <= track_in_q[22:20];
      d_margin_q  <= track_in_q[19:12];
      floor_q     <= track_in_q[11:8];
      range_q     <= track_in_q[7:0];
      rb_margin_q <= cfg_rb_margin;
      retune_q    <= track_in_q[19:0] != track_lane[19:0];
      resize_q    <= track_in_q[19:12] != d_margin_q;
    end
  end

  // ==========================================================================
  // Burst results
  // ==========================================================================
  // The results are registered on entry, because their valid strobe reaches
  // the sums of every lane and would otherwise start at the input port
  reg              res_valid_q;
  reg [RXL*EW-1:0] res_sym_err_q;
  reg [RXL*EW-1:0] res_up_err_q;
  reg [RXL*EW-1:0] res_lo_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q   <= 1'b0;
      res_sym_err_q <= {(RXL * EW) {1'b0}};
      res_up_err_q  <= {(RXL * EW) {1'b0}};
      res_lo_err_q  <= {(RXL * EW) {1'b0}};
    end else begin
      res_valid_q   <= pat_res_valid;
      res_sym_err_q <= pat_res_sym_err;
      res_up_err_q  <= pat_res_up_err;
      res_lo_err_q  <= pat_res_lo_err;
    end
  end

  // ==========================================================================
  // Gap sequencer
  // ==========================================================================
  wire [    1:0] sel;
  wire           gap_clear;
  wire           set_plus;
  wire           set_minus;
  wire           restore;
  wire           drop;
  wire           forget;
  wire           revote;
  wire           add_centre;
  wire           add_loop;
  wire           add_plus;
  wire           add_minus;
  wire           verify_go;
  wire           verify_on;
  wire           base_update;
  wire           centre_meas;
  wire           loop_meas;
  wire           decide;
  wire           post;
  wire [RXL-1:0] lane_tx_changed;

  pk_dft_ctl u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .own           (own),
      .seq_gap_start (seq_gap_start),
      .seq_gap_active(seq_gap_active),
      .seq_gap_left  (seq_gap_left),
      .seq_abort     (seq_abort),
      .dft_gap_done  (dft_gap_done),
      .cfg_trk_en    (cfg_trk_en),
      .cfg_settle    (cfg_settle),
      .cfg_cmd_delay (cfg_cmd_delay),
      .cfg_rl        (cfg_rl),
      .cfg_wl        (cfg_wl),
      .cfg_wcrcl     (cfg_wcrcl),
      .aln_busy      (aln_busy),
      .pat_mode_done (pat_mode_done),
      .pat_res_valid (res_valid_q),
      .upd_trk_hold  (upd_trk_hold),
      .upd_swap_evt  (upd_swap_evt),
      .upd_retrain_go(upd_retrain_go),
      .retune        (retune_q),
      .tx_changed    (lane_tx_changed != {RXL{1'b0}}),
      .rolled_back   (dft_rollback != {RXL{1'b0}}),
      .dft_cmd_valid (dft_cmd_valid),
      .dft_cmd_op    (dft_cmd_op),
      .dft_cmd_addr  (dft_cmd_addr),
      .dft_cmd_ready (dft_cmd_ready),
      .dft_pat_valid (dft_pat_valid),
      .dft_pat_mode  (dft_pat_mode),
      .sel           (sel),
      .gap_clear     (gap_clear),
      .set_plus      (set_plus),
      .set_minus     (set_minus),
      .restore       (restore),
      .drop          (drop),
      .forget        (forget),
      .revote        (revote),
      .add_centre    (add_centre),
      .add_loop      (add_loop),
      .add_plus      (add_plus),
      .add_minus     (add_minus),
      .verify_go     (verify_go),
      .verify_on     (verify_on),
      .base_update   (base_update),
      .centre_meas   (centre_meas),
      .loop_meas     (loop_meas),
      .decide        (decide),
      .post          (post)
  );

  // A pair that straddles a D_MARGIN change has its points at two values
  // of D, so no reference is taken from the change up to the next tracked
  // gap. The references themselves keep the D that they were summed at.
  wire ref_hold = revote && ref_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_stale_q <= 1'b0;
    end else if (resize_q) begin
      ref_stale_q <= 1'b1;
    end else if (gap_clear) begin
      ref_stale_q <= 1'b0;
    end
  end

  // A retrain answers an alarm, so the eye may have changed under the
  // references, and they are dropped from its grant up to the next tracked
  // gap. A clear ENABLE keeps them, because they describe the eye and not
  // the setting.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relearn_q <= 1'b0;
    end else if (upd_retrain_go) begin
      relearn_q <= 1'b1;
    end else if (gap_clear) begin
      relearn_q <= 1'b0;
    end
  end

  // PASS_TOL judges the training sweeps only
  wire           unused_pass_tol = ^cfg_pass_tol;

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [RXL-1:0] lane_clamp_evt;
  wire [RXL-1:0] lane_limit_evt;

  genvar l;
  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_lane
      localparam integer HAS_TX = (l < DQL) ? 1 : 0;

      wire [TW-1:0] live_txph;
      wire [TW-1:0] prev_txph;
      wire [TW-1:0] edge_tx_lo;
      wire [TW-1:0] edge_tx_hi;
      wire [PW-1:0] prb_value;
      wire [DW-1:0] prb_value_thl;
      wire          prb_en_txph;
      wire [TW-1:0] sh_txph;
      wire          sh_we_txph;

      if (l < DQL) begin : g_tx
        assign live_txph              = upd_live_txph[TW*l+:TW];
        assign prev_txph              = upd_prev_txph[TW*l+:TW];
        assign edge_tx_lo             = tim_edge_tx_lo[TW*l+:TW];
        assign edge_tx_hi             = tim_edge_tx_hi[TW*l+:TW];
        assign dft_prb_txph[TW*l+:TW] = prb_value[TW-1:0];
        assign dft_prb_txph_en[l]     = prb_en_txph;
        assign dft_sh_txph[TW*l+:TW]  = sh_txph;
        assign dft_sh_we_txph[l]      = sh_we_txph;
      end else begin : g_no_tx
        assign live_txph  = {TW{1'b0}};
        assign prev_txph  = {TW{1'b0}};
        assign edge_tx_lo = {TW{1'b0}};
        assign edge_tx_hi = {TW{1'b0}};

        // An EDC lane has no write phase
        wire unused_tx = ^{prb_en_txph, sh_txph, sh_we_txph};
      end

      pk_dft_lane #(
          .HAS_TX(HAS_TX)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .sel           (sel),
          .gap_clear     (gap_clear),
          .set_plus      (set_plus),
          .set_minus     (set_minus),
          .restore       (restore),
          .drop          (drop),
          .forget        (forget),
          .relearn       (relearn_q),
          .ref_hold      (ref_hold),
          .add_centre    (add_centre),
          .add_loop      (add_loop),
          .add_plus      (add_plus),
          .add_minus     (add_minus),
          .verify_go     (verify_go),
          .verify_on     (verify_on),
          .base_update   (base_update),
          .centre_meas   (centre_meas),
          .loop_meas     (loop_meas),
          .decide        (decide),
          .post          (post),
          .cfg_trk_hyst  (hyst_q),
          .cfg_trk_margin(d_margin_q),
          .cfg_trk_floor (floor_q),
          .cfg_trk_range (range_q),
          .cfg_rb_margin (rb_margin_q),
          .dead          (seq_lane_dead[l]),
          .live_rxph     (upd_live_rxph[PW*l+:PW]),
          .live_thu      (upd_live_thu[DW*l+:DW]),
          .live_thl      (upd_live_thl[DW*l+:DW]),
          .live_txph     (live_txph),
          .prev_rxph     (upd_prev_rxph[PW*l+:PW]),
          .prev_thu      (upd_prev_thu[DW*l+:DW]),
          .prev_thl      (upd_prev_thl[DW*l+:DW]),
          .prev_txph     (prev_txph),
          .edge_rx_lo    (tim_edge_rx_lo[PW*l+:PW]),
          .edge_rx_hi    (tim_edge_rx_hi[PW*l+:PW]),
          .edge_up_lo    (thr_edge_up_lo[DW*l+:DW]),
          .edge_up_hi    (thr_edge_up_hi[DW*l+:DW]),
          .edge_lo_lo    (thr_edge_lo_lo[DW*l+:DW]),
          .edge_lo_hi    (thr_edge_lo_hi[DW*l+:DW]),
          .edge_tx_lo    (edge_tx_lo),
          .edge_tx_hi    (edge_tx_hi),
          .sym_err       (res_sym_err_q[EW*l+:EW]),
          .up_err        (res_up_err_q[EW*l+:EW]),
          .lo_err        (res_lo_err_q[EW*l+:EW]),
          .prb_value     (prb_value),
          .prb_value_thl (prb_value_thl),
          .prb_en_rxph   (dft_prb_rxph_en[l]),
          .prb_en_thu    (dft_prb_thu_en[l]),
          .prb_en_thl    (dft_prb_thl_en[l]),
          .prb_en_txph   (prb_en_txph),
          .sh_rxph       (dft_sh_rxph[PW*l+:PW]),
          .sh_thu        (dft_sh_thu[DW*l+:DW]),
          .sh_thl        (dft_sh_thl[DW*l+:DW]),
          .sh_txph       (sh_txph),
          .sh_we_rxph    (dft_sh_we_rxph[l]),
          .sh_we_thu     (dft_sh_we_thu[l]),
          .sh_we_thl     (dft_sh_we_thl[l]),
          .sh_we_txph    (sh_we_txph),
          .rollback      (dft_rollback[l]),
          .tx_changed    (lane_tx_changed[l]),
          .clamp         (dft_clamp[l]),
          .limit         (dft_limit[l]),
          .clamp_evt     (lane_clamp_evt[l]),
          .limit_evt     (lane_limit_evt[l])
      );

      assign dft_prb_rxph[PW*l+:PW] = prb_value;
      assign dft_prb_thu[DW*l+:DW]  = prb_value[DW-1:0];
      assign dft_prb_thl[DW*l+:DW]  = prb_value_thl;
    end
  endgenerate

  assign dft_clamp_evt    = lane_clamp_evt != {RXL{1'b0}};
  assign dft_limit_evt    = lane_limit_evt != {RXL{1'b0}};
  assign dft_rollback_evt = dft_rollback != {RXL{1'b0}};

endmodule
