// ============================================================================
// pk_dft_ctl.v : drift tracker gap budget and burst bookkeeping
// ============================================================================

module pk_dft_ctl (
    input wire clk,
    input wire rst_n,

    // Gap ownership
    input  wire        own,
    input  wire        seq_gap_start,
    input  wire        seq_gap_active,
    input  wire [15:0] seq_gap_left,
    input  wire        seq_abort,
    output reg         dft_gap_done,

    // Configuration
    input wire       cfg_trk_en,
    input wire [3:0] cfg_settle,
    input wire [3:0] cfg_cmd_delay,
    input wire [4:0] cfg_rl,
    input wire [3:0] cfg_wl,
    input wire [3:0] cfg_wcrcl,

    // Lanes, results and the settings store
    input wire [17:0] aln_busy,
    input wire        pat_mode_done,
    input wire        pat_res_valid,
    input wire        upd_trk_hold,
    input wire        upd_swap_evt,
    input wire        upd_retrain_go,
    input wire        retune,
    input wire        tx_changed,
    input wire        rolled_back,

    // Commands and pattern mode
    output wire        dft_cmd_valid,
    output wire [ 2:0] dft_cmd_op,
    output wire [31:0] dft_cmd_addr,
    input  wire        dft_cmd_ready,
    output wire        dft_pat_valid,
    output wire [ 1:0] dft_pat_mode,

    // Lane control
    output wire [1:0] sel,
    output wire       gap_clear,
    output wire       set_plus,
    output wire       set_minus,
    output wire       restore,
    output wire       drop,
    output wire       forget,
    output wire       revote,
    output wire       add_centre,
    output wire       add_loop,
    output wire       add_plus,
    output wire       add_minus,
    output wire       verify_go,
    output wire       verify_on,
    output wire       base_update,
    output wire       centre_meas,
    output wire       loop_meas,
    output wire       decide,
    output wire       post
);

  `include "pk_defs.vh"
  `include "pk_pat.vh"
  `include "pk_dft.vh"

  // --------------------------------------------------------------------------
  // Gap plan
  // --------------------------------------------------------------------------
  localparam integer BURSTS = PK_DFT_BURSTS;
  localparam integer POINT_BURSTS = PK_DFT_POINT_BURSTS;
  // A burst issued in the clock after its probe write would be in flight
  // when the AFE code changes, so every lead is at least two clocks.
  localparam integer LEAD_MIN = 2;
  // Probes are restored one clock ahead of the read bound
  localparam integer RESTORE_MIN = 4;
  // Budget terms, in clocks. The lanes decide a pair five and six clocks
  // after its last idle wait, when the last result is back, and a gap with
  // no more than margin clocks left by then is abandoned with every step it
  // holds. Beyond the lead, bursts and idle time of its points, a receive
  // pair so needs margin plus DECIDE_TAIL clocks, and a write pair margin
  // plus WRITE_TAIL after its read-back. The fit flags lag the gap count by
  // two clocks.
  localparam integer RESTORE_TAIL = 3;
  localparam integer DECIDE_TAIL = 8;
  localparam integer WRITE_TAIL = 10;
  localparam integer CENTRE_TAIL = 16;
  localparam integer FIT_LAG = 2;
  localparam integer MODE_SWITCH = 8;

  localparam integer IDLE_W = 7;
  localparam integer COST_W = 11;
  // Until a gap has measured them, the idle times are taken as the pin
  // latency plus this, which is more than the framing and check take
  localparam [IDLE_W-1:0] IDLE_SLACK = 7'd16;
  localparam [IDLE_W-1:0] IDLE_MAX = {IDLE_W{1'b1}};
  localparam [3:0] LOOP_FULL = PK_PAT_FIFO_DEPTH[3:0];

  // ==========================================================================
  // Gap in hand and bursts
  // ==========================================================================
  wire              write_gap;
  wire              do_centre;
  wire              do_loop;
  wire              mode_loop;
  wire              drained;
  wire              abort_now;
  wire [       2:0] push_tag;
  wire              q_empty;
  wire              take = dft_cmd_valid && dft_cmd_ready;
  wire              take_rd = take && (dft_cmd_op == PK_OP_RDTR);
  wire              take_wr = take && (dft_cmd_op == PK_OP_WRTR);

  reg  [IDLE_W-1:0] since_q;
  reg  [IDLE_W-1:0] idle_rd_q;
  reg  [IDLE_W-1:0] idle_wr_q;
  reg               idle_rd_seen_q;
  reg               idle_wr_seen_q;
  reg  [       3:0] loop_pend_q;

  // ==========================================================================
  // Timing from the settle time and the latencies
  // ==========================================================================
  // A read is sampled from CMD_DELAY + RL - 1 clocks after its issue clock
  // on (a lane early by up to a symbol), and a write word leaves the TX
  // register at CMD_DELAY + WL - 1. The AFE code follows a probe write by
  // two clocks. A command leaves lead clocks after the write, so its burst
  // meets the code settled, and the probes are restored with at least
  // margin clocks of the gap left, so the controller's first RD or WR at
  // the end of tRFC meets them settled too, with one clock to spare.
  localparam integer CODE_LAG = 2;
  localparam integer LAT_W = 6;
  localparam [3:0] LEAD_LO = LEAD_MIN[3:0];
  localparam [LAT_W-1:0] MARGIN_LO = RESTORE_MIN[LAT_W-1:0];
  localparam [LAT_W-1:0] LEAD_MAX = 6'd15;

  reg  [LAT_W-1:0] pin_rd_q;
  reg  [LAT_W-1:0] pin_wr_q;
  reg  [LAT_W-1:0] pin_min_q;
  reg  [LAT_W-1:0] ready_q;
  reg  [      3:0] lead_rd_q;
  reg  [      3:0] lead_wr_q;
  reg  [LAT_W-1:0] margin_q;

  wire [LAT_W-1:0] lat_base = {2'b00, cfg_cmd_delay} - {{(LAT_W - 1) {1'b0}}, 1'b1};
  wire [LAT_W-1:0] need_lead_rd = ready_q - pin_rd_q;
  wire [LAT_W-1:0] need_lead_wr = ready_q - pin_wr_q;
  wire [LAT_W-1:0] need_margin = ready_q + {{(LAT_W - 1) {1'b0}}, 1'b1} - pin_min_q;
  wire             lead_rd_big = (ready_q > pin_rd_q) && (need_lead_rd > {2'b00, LEAD_LO});
  wire             lead_wr_big = (ready_q > pin_wr_q) && (need_lead_wr > {2'b00, LEAD_LO});
  wire             margin_big = (ready_q >= pin_min_q) && (need_margin > MARGIN_LO);

  // The CRC of a WR on the DRAM port in clock c is framed as a read in
  // clock c + WL + WCRCL - RL would be. With WL + WCRCL at most RL it
  // frames before any burst issued after the REF, so an RDTR need not wait
  // for the controller's bursts to drain.
  reg              crc_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_clear_q <= 1'b0;
    end else begin
      crc_clear_q <= ({1'b0, cfg_wl} + {1'b0, cfg_wcrcl}) <= cfg_rl;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_rd_q  <= {LAT_W{1'b0}};
      pin_wr_q  <= {LAT_W{1'b0}};
      pin_min_q <= {LAT_W{1'b0}};
      ready_q   <= {LAT_W{1'b0}};
      lead_rd_q <= LEAD_LO;
      lead_wr_q <= LEAD_LO;
      margin_q  <= MARGIN_LO;
    end else begin
      pin_rd_q  <= lat_base + {1'b0, cfg_rl};
      pin_wr_q  <= lat_base + {2'b00, cfg_wl};
      pin_min_q <= (pin_rd_q < pin_wr_q) ? pin_rd_q : pin_wr_q;
      ready_q   <= {2'b00, cfg_settle} + CODE_LAG[LAT_W-1:0];
      lead_rd_q <= !lead_rd_big ? LEAD_LO : (need_lead_rd > LEAD_MAX) ? 4'd15 : need_lead_rd[3:0];
      lead_wr_q <= !lead_wr_big ? LEAD_LO : (need_lead_wr > LEAD_MAX) ? 4'd15 : need_lead_wr[3:0];
      margin_q  <= margin_big ? need_margin : MARGIN_LO;
    end
  end

  // ==========================================================================
  // Budget checks
  // ==========================================================================
  // Each check is the gap left against the clocks a step needs, with the
  // idle times measured on this gap's own bursts. A step that does not fit
  // is dropped, never shortened.
  wire [COST_W-1:0] lead_rd_c = {{(COST_W - 4) {1'b0}}, lead_rd_q};
  wire [COST_W-1:0] lead_wr_c = {{(COST_W - 4) {1'b0}}, lead_wr_q};
  wire [COST_W-1:0] margin_c = {{(COST_W - LAT_W) {1'b0}}, margin_q};
  wire [IDLE_W-1:0] idle_rd_est = {1'b0, pin_rd_q} + IDLE_SLACK;
  wire [IDLE_W-1:0] idle_wr_est = {1'b0, pin_wr_q} + IDLE_SLACK;
  wire [IDLE_W-1:0] idle_rd = idle_rd_seen_q ? idle_rd_q : idle_rd_est;
  wire [IDLE_W-1:0] idle_wr = idle_wr_seen_q ? idle_wr_q : idle_wr_est;
  wire [COST_W-1:0] idle_rd_c = {{(COST_W - IDLE_W) {1'b0}}, idle_rd};
  wire [COST_W-1:0] idle_wr_c = {{(COST_W - IDLE_W) {1'b0}}, idle_wr};
  wire [COST_W-1:0] pend_c = {{(COST_W - 4) {1'b0}}, loop_pend_q};
  wire [COST_W-1:0] bursts_c = BURSTS[COST_W-1:0];
  wire [COST_W-1:0] point_c = POINT_BURSTS[COST_W-1:0];
  wire [COST_W-1:0] restore_c = RESTORE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] decide_c = DECIDE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] write_c = WRITE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] centre_c = CENTRE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] lag_c = FIT_LAG[COST_W-1:0];
  wire [COST_W-1:0] mode_c = MODE_SWITCH[COST_W-1:0];

  reg  [COST_W-1:0] point_rd_q;
  reg  [COST_W-1:0] point_wr_q;
  reg  [COST_W-1:0] tail_rx_q;
  reg  [COST_W-1:0] tail_wr_q;
  reg  [COST_W-1:0] centre_loop_q;
  reg  [COST_W-1:0] centre_prbs_q;
  reg  [COST_W-1:0] need_rx_q;
  reg  [COST_W-1:0] need_wr_q;
  reg  [COST_W-1:0] need_centre_q;
  reg               fit_rx_q;
  reg               fit_wr_q;
  reg               fit_centre_q;
  reg               room_q;
  reg               over_q;
  reg               near_end_q;

  wire [COST_W-1:0] flush_c = (loop_pend_q == 4'd0) ? {COST_W{1'b0}} : pend_c + idle_rd_c + lag_c;
  wire [COST_W-1:0] restore_need = margin_c + restore_c;
  wire [COST_W-1:0] loop_cost = (bursts_c << 1) + idle_wr_c + idle_rd_c + flush_c;
  wire [      15:0] gap_left = seq_gap_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_rd_q    <= {COST_W{1'b1}};
      point_wr_q    <= {COST_W{1'b1}};
      tail_rx_q     <= {COST_W{1'b1}};
      tail_wr_q     <= {COST_W{1'b1}};
      centre_loop_q <= {COST_W{1'b1}};
      centre_prbs_q <= {COST_W{1'b1}};
      need_rx_q     <= {COST_W{1'b1}};
      need_wr_q     <= {COST_W{1'b1}};
      need_centre_q <= {COST_W{1'b1}};
      fit_rx_q      <= 1'b0;
      fit_wr_q      <= 1'b0;
      fit_centre_q  <= 1'b0;
      room_q        <= 1'b0;
      over_q        <= 1'b0;
      near_end_q    <= 1'b0;
    end else begin
      // Points, tails and centre measurements
      point_rd_q <= lead_rd_c + point_c + idle_rd_c;
      point_wr_q <= lead_wr_c + point_c + idle_wr_c;
      tail_rx_q <= margin_c + decide_c;
      tail_wr_q <= margin_c + write_c;
      centre_loop_q <= do_loop ? loop_cost : {COST_W{1'b0}};
      centre_prbs_q <= (do_centre ? bursts_c + idle_rd_c : {COST_W{1'b0}}) +
          ((do_loop && !write_gap) ? mode_c : {COST_W{1'b0}});

      // Whole steps up to the hand-back
      need_rx_q <= (point_rd_q << 1) + tail_rx_q + lag_c;
      need_wr_q <= (point_wr_q << 1) + (point_c << 1) + idle_rd_c + tail_wr_q + lag_c;
      need_centre_q <= centre_loop_q + centre_prbs_q + margin_c + centre_c;

      fit_rx_q <= {{(16 - COST_W) {1'b0}}, need_rx_q} <= gap_left;
      fit_wr_q <= {{(16 - COST_W) {1'b0}}, need_wr_q} <= gap_left;
      fit_centre_q <= {{(16 - COST_W) {1'b0}}, need_centre_q} <= gap_left;
      room_q <= {{(16 - COST_W) {1'b0}}, restore_need + lag_c} < gap_left;
      over_q <= {{(16 - COST_W) {1'b0}}, margin_c} >= gap_left;
      near_end_q <= gap_left <= 16'd5;
    end
  end

  // ==========================================================================
  // Idle times and the training FIFO
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q        <= {IDLE_W{1'b0}};
      idle_rd_q      <= {IDLE_W{1'b0}};
      idle_wr_q      <= {IDLE_W{1'b0}};
      idle_rd_seen_q <= 1'b0;
      idle_wr_seen_q <= 1'b0;
      loop_pend_q    <= 4'd0;
    end else begin
      if (take) begin
        since_q <= {IDLE_W{1'b0}};
      end else if (since_q != IDLE_MAX) begin
        since_q <= since_q + 1'b1;
      end

      if (drained) begin
        if (dft_cmd_op == PK_OP_WRTR) begin
          idle_wr_q      <= since_q;
          idle_wr_seen_q <= 1'b1;
        end else begin
          idle_rd_q      <= since_q;
          idle_rd_seen_q <= 1'b1;
        end
      end

      // Entries this unit left in the DRAM's training FIFO
      if (take_wr && (loop_pend_q != LOOP_FULL)) begin
        loop_pend_q <= loop_pend_q + 4'd1;
      end else if (take_rd && mode_loop && (loop_pend_q != 4'd0)) begin
        loop_pend_q <= loop_pend_q - 4'd1;
      end
    end
  end

  // ==========================================================================
  // Gap sequencer
  // ==========================================================================
  pk_dft_gap u_gap (
      .clk           (clk),
      .rst_n         (rst_n),
      .own           (own),
      .seq_gap_start (seq_gap_start),
      .seq_gap_active(seq_gap_active),
      .seq_gap_left  (seq_gap_left),
      .seq_abort     (seq_abort),
      .dft_gap_done  (dft_gap_done),
      .cfg_trk_en    (cfg_trk_en),
      .aln_busy      (aln_busy),
      .pat_mode_done (pat_mode_done),
      .upd_trk_hold  (upd_trk_hold),
      .upd_swap_evt  (upd_swap_evt),
      .upd_retrain_go(upd_retrain_go),
      .retune        (retune),
      .tx_changed    (tx_changed),
      .rolled_back   (rolled_back),
      .lead_rd       (lead_rd_q),
      .lead_wr       (lead_wr_q),
      .crc_clear     (crc_clear_q),
      .fit_rx        (fit_rx_q),
      .fit_wr        (fit_wr_q),
      .fit_centre    (fit_centre_q),
      .room          (room_q),
      .over          (over_q),
      .near_end      (near_end_q),
      .loop_pend     (loop_pend_q),
      .q_empty       (q_empty),
      .push_tag      (push_tag),
      .abort_now     (abort_now),
      .write_gap     (write_gap),
      .do_centre     (do_centre),
      .do_loop       (do_loop),
      .mode_loop     (mode_loop),
      .drained       (drained),
      .dft_cmd_valid (dft_cmd_valid),
      .dft_cmd_op    (dft_cmd_op),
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
      .verify_go     (verify_go),
      .verify_on     (verify_on),
      .base_update   (base_update),
      .centre_meas   (centre_meas),
      .loop_meas     (loop_meas),
      .decide        (decide),
      .post          (post)
  );

  // ==========================================================================
  // Queue of burst tags
  // ==========================================================================
  pk_dft_tag u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_rd      (take_rd),
      .push_tag     (push_tag),
      .abort_now    (abort_now),
      .pat_res_valid(pat_res_valid),
      .q_empty      (q_empty),
      .add_centre   (add_centre),
      .add_loop     (add_loop),
      .add_plus     (add_plus),
      .add_minus    (add_minus)
  );

  assign dft_cmd_addr = {PK_ADDR_W{1'b0}};

endmodule
