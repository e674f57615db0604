// ============================================================================
// pk_upd_store.v : settings store, probe mux and AFE registers
// ============================================================================

module pk_upd_store (
    input wire clk,
    input wire rst_n,

    // Owner and writes
    input wire [ 2:0] seq_owner,
    input wire [17:0] seq_lane_dead,
    input wire [17:0] aln_pin_busy,
    input wire        restore,
    input wire        swap,

    // Restore values
    input wire [233:0] reg_rs_rxph,
    input wire [125:0] reg_rs_thu,
    input wire [125:0] reg_rs_thl,
    input wire [159:0] reg_rs_txph,
    input wire [  5:0] reg_rs_gate,

    // Register overrides
    input wire [ 4:0] reg_ov_lane,
    input wire        reg_ov_we_rx,
    input wire        reg_ov_we_tx,
    /* verilator lint_off UNUSEDSIGNAL */
    // LIVE_RX and LIVE_TX layout, whose unused bits are ignored
    input wire [31:0] reg_ov_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Threshold calibration probes
    input wire [233:0] thr_prb_rxph,
    input wire [ 17:0] thr_prb_rxph_en,
    input wire [125:0] thr_prb_thu,
    input wire [ 17:0] thr_prb_thu_en,
    input wire [125:0] thr_prb_thl,
    input wire [ 17:0] thr_prb_thl_en,
    input wire [159:0] thr_prb_txph,
    input wire [ 15:0] thr_prb_txph_en,
    input wire         thr_ld,

    // Timing training probes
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

    // Eye scanner probes
    input wire [233:0] eye_prb_rxph,
    input wire [ 17:0] eye_prb_rxph_en,
    input wire [125:0] eye_prb_thu,
    input wire [ 17:0] eye_prb_thu_en,
    input wire [125:0] eye_prb_thl,
    input wire [ 17:0] eye_prb_thl_en,

    // Drift tracker probes, steps and rollback
    input wire [233:0] dft_prb_rxph,
    input wire [ 17:0] dft_prb_rxph_en,
    input wire [125:0] dft_prb_thu,
    input wire [ 17:0] dft_prb_thu_en,
    input wire [125:0] dft_prb_thl,
    input wire [ 17:0] dft_prb_thl_en,
    input wire [159:0] dft_prb_txph,
    input wire [ 15:0] dft_prb_txph_en,
    input wire [ 17:0] dft_sh_we_rxph,
    input wire [ 17:0] dft_sh_we_thu,
    input wire [ 17:0] dft_sh_we_thl,
    input wire [ 15:0] dft_sh_we_txph,
    input wire [233:0] dft_sh_rxph,
    input wire [125:0] dft_sh_thu,
    input wire [125:0] dft_sh_thl,
    input wire [159:0] dft_sh_txph,
    input wire [ 17:0] dft_rollback,

    // AFE control and alignment settings
    output wire [107:0] afe_rx_pi,
    output wire [ 95:0] afe_tx_pi,
    output wire [125:0] afe_thr_upper,
    output wire [125:0] afe_thr_lower,
    output wire [125:0] upd_rx_pos,
    output wire [ 63:0] upd_tx_dly,
    output reg  [  5:0] upd_gate,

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

    // To the update controller
    output wire train_load,
    output reg  track_diff
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer PW = PK_RXPH_W;
  localparam integer TW = PK_TXPH_W;
  localparam integer DW = PK_DAC_W;

  // ==========================================================================
  // Owner's probes
  // ==========================================================================
  reg [RXL*PW-1:0] prb_rxph;
  reg [   RXL-1:0] prb_rxph_en;
  reg [RXL*DW-1:0] prb_thu;
  reg [   RXL-1:0] prb_thu_en;
  reg [RXL*DW-1:0] prb_thl;
  reg [   RXL-1:0] prb_thl_en;
  reg [DQL*TW-1:0] prb_txph;
  reg [   DQL-1:0] prb_txph_en;

  always @(*) begin
    prb_rxph    = {RXL * PW{1'b0}};
    prb_rxph_en = {RXL{1'b0}};
    prb_thu     = {RXL * DW{1'b0}};
    prb_thu_en  = {RXL{1'b0}};
    prb_thl     = {RXL * DW{1'b0}};
    prb_thl_en  = {RXL{1'b0}};
    prb_txph    = {DQL * TW{1'b0}};
    prb_txph_en = {DQL{1'b0}};
    case (seq_owner)
      PK_OWN_THR: begin
        prb_rxph    = thr_prb_rxph;
        prb_rxph_en = thr_prb_rxph_en;
        prb_thu     = thr_prb_thu;
        prb_thu_en  = thr_prb_thu_en;
        prb_thl     = thr_prb_thl;
        prb_thl_en  = thr_prb_thl_en;
        prb_txph    = thr_prb_txph;
        prb_txph_en = thr_prb_txph_en;
      end
      PK_OWN_TIM: begin
        prb_rxph    = tim_prb_rxph;
        prb_rxph_en = tim_prb_rxph_en;
        prb_thu     = tim_prb_thu;
        prb_thu_en  = tim_prb_thu_en;
        prb_thl     = tim_prb_thl;
        prb_thl_en  = tim_prb_thl_en;
        prb_txph    = tim_prb_txph;
        prb_txph_en = tim_prb_txph_en;
      end
      PK_OWN_EYE: begin
        prb_rxph    = eye_prb_rxph;
        prb_rxph_en = eye_prb_rxph_en;
        prb_thu     = eye_prb_thu;
        prb_thu_en  = eye_prb_thu_en;
        prb_thl     = eye_prb_thl;
        prb_thl_en  = eye_prb_thl_en;
      end
      PK_OWN_DFT: begin
        prb_rxph    = dft_prb_rxph;
        prb_rxph_en = dft_prb_rxph_en;
        prb_thu     = dft_prb_thu;
        prb_thu_en  = dft_prb_thu_en;
        prb_thl     = dft_prb_thl;
        prb_thl_en  = dft_prb_thl_en;
        prb_txph    = dft_prb_txph;
        prb_txph_en = dft_prb_txph_en;
      end
      default: begin
      end
    endcase
  end

  wire gate_probe_en = (seq_owner == PK_OWN_TIM) && tim_prb_gate_en;

  // Training load of the owner's enabled probes
  wire engine_load = (thr_ld && (seq_owner == PK_OWN_THR)) || (tim_ld && (seq_owner == PK_OWN_TIM));

  assign train_load = engine_load || restore;

  // ==========================================================================
  // Shadow writes
  // ==========================================================================
  // An override wins over a tracker step on the same lane, and a rollback
  // over a tracker step, so a rejected value is not requested again.
  wire [ PW-1:0] ov_rxph = reg_ov_data[PW-1:0];
  wire [ DW-1:0] ov_thu = reg_ov_data[16+DW-1:16];
  wire [ DW-1:0] ov_thl = reg_ov_data[24+DW-1:24];
  wire [ TW-1:0] ov_txph = reg_ov_data[TW-1:0];

  // ==========================================================================
  // Lanes with a burst in flight
  // ==========================================================================
  // An AFE code is kept while its lane is busy, so a probe dropped when a
  // controller command abandons a step waits for the controller's burst to
  // end. The busy bit is taken one clock late, which lets a code change in
  // clock t where the lane was idle in clock t - 2, as an engine's probe does.
  reg  [RXL-1:0] lane_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy_q <= {RXL{1'b0}};
    end else begin
      lane_busy_q <= aln_pin_busy;
    end
  end

  // ==========================================================================
  // Lane settings
  // ==========================================================================
  wire [   RXL-1:0] diff_rxph;
  wire [   RXL-1:0] diff_thu;
  wire [   RXL-1:0] diff_thl;
  wire [   DQL-1:0] diff_txph;
  wire [RXL*PW-1:0] afe_rxph;
  wire [DQL*TW-1:0] afe_txph;

  genvar l;
  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_rx
      localparam [4:0] LANE = l;
      wire ov_we = reg_ov_we_rx && (reg_ov_lane == LANE);

      pk_upd_set #(
          .W    (PW),
          .RESET(PK_RXPH_RESET)
      ) u_rxph (
          .clk          (clk),
          .rst_n        (rst_n),
          .restore      (restore),
          .restore_value(reg_rs_rxph[PW*l+:PW]),
          .load         (engine_load),
          .probe_en     (prb_rxph_en[l]),
          .probe_value  (prb_rxph[PW*l+:PW]),
          .rollback     (dft_rollback[l]),
          .swap         (swap),
          .shadow_we    (ov_we || (dft_sh_we_rxph[l] && !dft_rollback[l])),
          .shadow_value (ov_we ? ov_rxph : dft_sh_rxph[PW*l+:PW]),
          .hold         (lane_busy_q[l]),
          .live         (upd_live_rxph[PW*l+:PW]),
          .shadow       (upd_shadow_rxph[PW*l+:PW]),
          .prev         (upd_prev_rxph[PW*l+:PW]),
          .afe          (afe_rxph[PW*l+:PW]),
          .differs      (diff_rxph[l])
      );

      pk_upd_set #(
          .W    (DW),
          .RESET(PK_THU_RESET)
      ) u_thu (
          .clk          (clk),
          .rst_n        (rst_n),
          .restore      (restore),
          .restore_value(reg_rs_thu[DW*l+:DW]),
          .load         (engine_load),
          .probe_en     (prb_thu_en[l]),
          .probe_value  (prb_thu[DW*l+:DW]),
          .rollback     (dft_rollback[l]),
          .swap         (swap),
          .shadow_we    (ov_we || (dft_sh_we_thu[l] && !dft_rollback[l])),
          .shadow_value (ov_we ? ov_thu : dft_sh_thu[DW*l+:DW]),
          .hold         (lane_busy_q[l]),
          .live         (upd_live_thu[DW*l+:DW]),
          .shadow       (upd_shadow_thu[DW*l+:DW]),
          .prev         (upd_prev_thu[DW*l+:DW]),
          .afe          (afe_thr_upper[DW*l+:DW]),
          .differs      (diff_thu[l])
      );

      pk_upd_set #(
          .W    (DW),
          .RESET(PK_THL_RESET)
      ) u_thl (
          .clk          (clk),
          .rst_n        (rst_n),
          .restore      (restore),
          .restore_value(reg_rs_thl[DW*l+:DW]),
          .load         (engine_load),
          .probe_en     (prb_thl_en[l]),
          .probe_value  (prb_thl[DW*l+:DW]),
          .rollback     (dft_rollback[l]),
          .swap         (swap),
          .shadow_we    (ov_we || (dft_sh_we_thl[l] && !dft_rollback[l])),
          .shadow_value (ov_we ? ov_thl : dft_sh_thl[DW*l+:DW]),
          .hold         (lane_busy_q[l]),
          .live         (upd_live_thl[DW*l+:DW]),
          .shadow       (upd_shadow_thl[DW*l+:DW]),
          .prev         (upd_prev_thl[DW*l+:DW]),
          .afe          (afe_thr_lower[DW*l+:DW]),
          .differs      (diff_thl[l])
      );

      // PI code and position from one register
      assign afe_rx_pi[PK_PI_W*l+:PK_PI_W]    = afe_rxph[PW*l+:PK_PI_W];
      assign upd_rx_pos[PK_POS_W*l+:PK_POS_W] = afe_rxph[PW*l+PK_PI_W+:PK_POS_W];
    end

    for (l = 0; l < DQL; l = l + 1) begin : g_tx
      localparam [4:0] LANE = l;
      wire ov_we = reg_ov_we_tx && (reg_ov_lane == LANE);

      pk_upd_set #(
          .W    (TW),
          .RESET(PK_TXPH_RESET)
      ) u_txph (
          .clk          (clk),
          .rst_n        (rst_n),
          .restore      (restore),
          .restore_value(reg_rs_txph[TW*l+:TW]),
          .load         (engine_load),
          .probe_en     (prb_txph_en[l]),
          .probe_value  (prb_txph[TW*l+:TW]),
          .rollback     (dft_rollback[l]),
          .swap         (swap),
          .shadow_we    (ov_we || (dft_sh_we_txph[l] && !dft_rollback[l])),
          .shadow_value (ov_we ? ov_txph : dft_sh_txph[TW*l+:TW]),
          .hold         (lane_busy_q[l]),
          .live         (upd_live_txph[TW*l+:TW]),
          .shadow       (upd_shadow_txph[TW*l+:TW]),
          .prev         (upd_prev_txph[TW*l+:TW]),
          .afe          (afe_txph[TW*l+:TW]),
          .differs      (diff_txph[l])
      );

      // TX PI code and symbol delay from one register
      assign afe_tx_pi[PK_PI_W*l+:PK_PI_W]    = afe_txph[TW*l+:PK_PI_W];
      assign upd_tx_dly[PK_DLY_W*l+:PK_DLY_W] = afe_txph[TW*l+PK_PI_W+:PK_DLY_W];
    end
  endgenerate

  // ==========================================================================
  // Gate delay
  // ==========================================================================
  reg [5:0] gate_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_live <= 6'd0;
      upd_gate  <= 6'd0;
    end else begin
      if (restore) begin
        gate_live <= reg_rs_gate;
      end else if (engine_load && gate_probe_en) begin
        gate_live <= tim_prb_gate;
      end
      upd_gate <= gate_probe_en ? tim_prb_gate : gate_live;
    end
  end

  // ==========================================================================
  // Shadow against live
  // ==========================================================================
  // Registered, so the wide compare stays off the request path. Dead lanes
  // never ask for an update.
  wire [RXL-1:0] diff_lane = diff_rxph | diff_thu | diff_thl | {{(RXL - DQL) {1'b0}}, diff_txph};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_diff <= 1'b0;
    end else begin
      track_diff <= (diff_lane & ~seq_lane_dead) != {RXL{1'b0}};
    end
  end

endmodule
