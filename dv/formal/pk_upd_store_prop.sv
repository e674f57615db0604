// ============================================================================
// pk_upd_store_prop.sv : formal wrapper of the settings store
// ============================================================================

module pk_upd_store_prop (
    input logic clk,
    input logic rst_n,

    input logic [ 2:0] seq_owner,
    input logic [17:0] seq_lane_dead,
    input logic [17:0] aln_pin_busy,
    input logic        restore,
    input logic        swap,

    input logic [233:0] reg_rs_rxph,
    input logic [125:0] reg_rs_thu,
    input logic [125:0] reg_rs_thl,
    input logic [159:0] reg_rs_txph,
    input logic [  5:0] reg_rs_gate,

    input logic [ 4:0] reg_ov_lane,
    input logic        reg_ov_we_rx,
    input logic        reg_ov_we_tx,
    input logic [31:0] reg_ov_data,

    input logic [233:0] thr_prb_rxph,
    input logic [ 17:0] thr_prb_rxph_en,
    input logic [125:0] thr_prb_thu,
    input logic [ 17:0] thr_prb_thu_en,
    input logic [125:0] thr_prb_thl,
    input logic [ 17:0] thr_prb_thl_en,
    input logic [159:0] thr_prb_txph,
    input logic [ 15:0] thr_prb_txph_en,
    input logic         thr_ld,

    input logic [233:0] tim_prb_rxph,
    input logic [ 17:0] tim_prb_rxph_en,
    input logic [125:0] tim_prb_thu,
    input logic [ 17:0] tim_prb_thu_en,
    input logic [125:0] tim_prb_thl,
    input logic [ 17:0] tim_prb_thl_en,
    input logic [159:0] tim_prb_txph,
    input logic [ 15:0] tim_prb_txph_en,
    input logic [  5:0] tim_prb_gate,
    input logic         tim_prb_gate_en,
    input logic         tim_ld,

    input logic [233:0] eye_prb_rxph,
    input logic [ 17:0] eye_prb_rxph_en,
    input logic [125:0] eye_prb_thu,
    input logic [ 17:0] eye_prb_thu_en,
    input logic [125:0] eye_prb_thl,
    input logic [ 17:0] eye_prb_thl_en,

    input logic [233:0] dft_prb_rxph,
    input logic [ 17:0] dft_prb_rxph_en,
    input logic [125:0] dft_prb_thu,
    input logic [ 17:0] dft_prb_thu_en,
    input logic [125:0] dft_prb_thl,
    input logic [ 17:0] dft_prb_thl_en,
    input logic [159:0] dft_prb_txph,
    input logic [ 15:0] dft_prb_txph_en,
    input logic [ 17:0] dft_sh_we_rxph,
    input logic [ 17:0] dft_sh_we_thu,
    input logic [ 17:0] dft_sh_we_thl,
    input logic [ 15:0] dft_sh_we_txph,
    input logic [233:0] dft_sh_rxph,
    input logic [125:0] dft_sh_thu,
    input logic [125:0] dft_sh_thl,
    input logic [159:0] dft_sh_txph,
    input logic [ 17:0] dft_rollback
);

`include "pk_defs.vh"

  localparam int RXL = PK_RX_LANES;
  localparam int DQL = PK_DQ_LANES;
  localparam int PW = PK_RXPH_W;
  localparam int TW = PK_TXPH_W;
  localparam int DW = PK_DAC_W;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic [107:0] afe_rx_pi;
  logic [ 95:0] afe_tx_pi;
  logic [125:0] afe_thr_upper;
  logic [125:0] afe_thr_lower;
  logic [125:0] upd_rx_pos;
  logic [ 63:0] upd_tx_dly;
  logic [  5:0] upd_gate;
  logic [233:0] upd_live_rxph;
  logic [125:0] upd_live_thu;
  logic [125:0] upd_live_thl;
  logic [159:0] upd_live_txph;
  logic [233:0] upd_shadow_rxph;
  logic [125:0] upd_shadow_thu;
  logic [125:0] upd_shadow_thl;
  logic [159:0] upd_shadow_txph;
  logic [233:0] upd_prev_rxph;
  logic [125:0] upd_prev_thu;
  logic [125:0] upd_prev_thl;
  logic [159:0] upd_prev_txph;
  logic         train_load;
  logic         track_diff;

  pk_upd_store u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_owner       (seq_owner),
      .seq_lane_dead   (seq_lane_dead),
      .aln_pin_busy    (aln_pin_busy),
      .restore         (restore),
      .swap            (swap),
      .reg_rs_rxph     (reg_rs_rxph),
      .reg_rs_thu      (reg_rs_thu),
      .reg_rs_thl      (reg_rs_thl),
      .reg_rs_txph     (reg_rs_txph),
      .reg_rs_gate     (reg_rs_gate),
      .reg_ov_lane     (reg_ov_lane),
      .reg_ov_we_rx    (reg_ov_we_rx),
      .reg_ov_we_tx    (reg_ov_we_tx),
      .reg_ov_data     (reg_ov_data),
      .thr_prb_rxph    (thr_prb_rxph),
      .thr_prb_rxph_en (thr_prb_rxph_en),
      .thr_prb_thu     (thr_prb_thu),
      .thr_prb_thu_en  (thr_prb_thu_en),
      .thr_prb_thl     (thr_prb_thl),
      .thr_prb_thl_en  (thr_prb_thl_en),
      .thr_prb_txph    (thr_prb_txph),
      .thr_prb_txph_en (thr_prb_txph_en),
      .thr_ld          (thr_ld),
      .tim_prb_rxph    (tim_prb_rxph),
      .tim_prb_rxph_en (tim_prb_rxph_en),
      .tim_prb_thu     (tim_prb_thu),
      .tim_prb_thu_en  (tim_prb_thu_en),
      .tim_prb_thl     (tim_prb_thl),
      .tim_prb_thl_en  (tim_prb_thl_en),
      .tim_prb_txph    (tim_prb_txph),
      .tim_prb_txph_en (tim_prb_txph_en),
      .tim_prb_gate    (tim_prb_gate),
      .tim_prb_gate_en (tim_prb_gate_en),
      .tim_ld          (tim_ld),
      .eye_prb_rxph    (eye_prb_rxph),
      .eye_prb_rxph_en (eye_prb_rxph_en),
      .eye_prb_thu     (eye_prb_thu),
      .eye_prb_thu_en  (eye_prb_thu_en),
      .eye_prb_thl     (eye_prb_thl),
      .eye_prb_thl_en  (eye_prb_thl_en),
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
      .afe_rx_pi       (afe_rx_pi),
      .afe_tx_pi       (afe_tx_pi),
      .afe_thr_upper   (afe_thr_upper),
      .afe_thr_lower   (afe_thr_lower),
      .upd_rx_pos      (upd_rx_pos),
      .upd_tx_dly      (upd_tx_dly),
      .upd_gate        (upd_gate),
      .upd_live_rxph   (upd_live_rxph),
      .upd_live_thu    (upd_live_thu),
      .upd_live_thl    (upd_live_thl),
      .upd_live_txph   (upd_live_txph),
      .upd_shadow_rxph (upd_shadow_rxph),
      .upd_shadow_thu  (upd_shadow_thu),
      .upd_shadow_thl  (upd_shadow_thl),
      .upd_shadow_txph (upd_shadow_txph),
      .upd_prev_rxph   (upd_prev_rxph),
      .upd_prev_thu    (upd_prev_thu),
      .upd_prev_thl    (upd_prev_thl),
      .upd_prev_txph   (upd_prev_txph),
      .train_load      (train_load),
      .track_diff      (track_diff)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // ==========================================================================
  // Owner's probes and loads
  // ==========================================================================
  logic [RXL*PW-1:0] prb_rxph;
  logic [   RXL-1:0] prb_rxph_en;
  logic [RXL*DW-1:0] prb_thu;
  logic [   RXL-1:0] prb_thu_en;
  logic [RXL*DW-1:0] prb_thl;
  logic [   RXL-1:0] prb_thl_en;
  logic [DQL*TW-1:0] prb_txph;
  logic [   DQL-1:0] prb_txph_en;

  always_comb begin
    {prb_rxph, prb_rxph_en, prb_thu, prb_thu_en} = '0;
    {prb_thl, prb_thl_en, prb_txph, prb_txph_en} = '0;
    unique case (seq_owner)
      PK_OWN_THR: begin
        {prb_rxph, prb_rxph_en, prb_thu, prb_thu_en} =
            {thr_prb_rxph, thr_prb_rxph_en, thr_prb_thu, thr_prb_thu_en};
        {prb_thl, prb_thl_en, prb_txph, prb_txph_en} =
            {thr_prb_thl, thr_prb_thl_en, thr_prb_txph, thr_prb_txph_en};
      end
      PK_OWN_TIM: begin
        {prb_rxph, prb_rxph_en, prb_thu, prb_thu_en} =
            {tim_prb_rxph, tim_prb_rxph_en, tim_prb_thu, tim_prb_thu_en};
        {prb_thl, prb_thl_en, prb_txph, prb_txph_en} =
            {tim_prb_thl, tim_prb_thl_en, tim_prb_txph, tim_prb_txph_en};
      end
      // The eye scanner has no write-phase probe
      PK_OWN_EYE: begin
        {prb_rxph, prb_rxph_en, prb_thu, prb_thu_en} =
            {eye_prb_rxph, eye_prb_rxph_en, eye_prb_thu, eye_prb_thu_en};
        {prb_thl, prb_thl_en} = {eye_prb_thl, eye_prb_thl_en};
      end
      PK_OWN_DFT: begin
        {prb_rxph, prb_rxph_en, prb_thu, prb_thu_en} =
            {dft_prb_rxph, dft_prb_rxph_en, dft_prb_thu, dft_prb_thu_en};
        {prb_thl, prb_thl_en, prb_txph, prb_txph_en} =
            {dft_prb_thl, dft_prb_thl_en, dft_prb_txph, dft_prb_txph_en};
      end
      default: ;
    endcase
  end

  wire load = (thr_ld && seq_owner == PK_OWN_THR) || (tim_ld && seq_owner == PK_OWN_TIM);

  // Override fields in the LIVE_RX and LIVE_TX layout
  wire [PW-1:0] ov_rxph = reg_ov_data[PW-1:0];
  wire [DW-1:0] ov_thu = reg_ov_data[16+:DW];
  wire [DW-1:0] ov_thl = reg_ov_data[24+:DW];
  wire [TW-1:0] ov_txph = reg_ov_data[TW-1:0];

  // ==========================================================================
  // Lanes with a burst in flight, one clock late
  // ==========================================================================
  logic [RXL-1:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= '0;
    else busy_q <= aln_pin_busy;
  end

  // ==========================================================================
  // Every lane setting
  // ==========================================================================
  genvar l;
  generate
    for (l = 0; l < RXL; l++) begin : g_rx
      wire ov_rx = reg_ov_we_rx && reg_ov_lane == 5'(l);

      pk_upd_store_prop_set #(
          .W     (PW),
          .COVER (l == 0)
      ) u_rxph (
          .clk           (clk),
          .rst_n         (rst_n),
          .restore       (restore),
          .restore_value (reg_rs_rxph[PW*l+:PW]),
          .load          (load),
          .probe_en      (prb_rxph_en[l]),
          .probe_value   (prb_rxph[PW*l+:PW]),
          .rollback      (dft_rollback[l]),
          .swap          (swap),
          .ov_we         (ov_rx),
          .ov_value      (ov_rxph),
          .step          (dft_sh_we_rxph[l]),
          .step_value    (dft_sh_rxph[PW*l+:PW]),
          .hold          (busy_q[l]),
          .live          (upd_live_rxph[PW*l+:PW]),
          .shadow        (upd_shadow_rxph[PW*l+:PW]),
          .prev          (upd_prev_rxph[PW*l+:PW]),
          .afe           ({upd_rx_pos[PK_POS_W*l+:PK_POS_W], afe_rx_pi[PK_PI_W*l+:PK_PI_W]})
      );

      pk_upd_store_prop_set #(
          .W (DW)
      ) u_thu (
          .clk           (clk),
          .rst_n         (rst_n),
          .restore       (restore),
          .restore_value (reg_rs_thu[DW*l+:DW]),
          .load          (load),
          .probe_en      (prb_thu_en[l]),
          .probe_value   (prb_thu[DW*l+:DW]),
          .rollback      (dft_rollback[l]),
          .swap          (swap),
          .ov_we         (ov_rx),
          .ov_value      (ov_thu),
          .step          (dft_sh_we_thu[l]),
          .step_value    (dft_sh_thu[DW*l+:DW]),
          .hold          (busy_q[l]),
          .live          (upd_live_thu[DW*l+:DW]),
          .shadow        (upd_shadow_thu[DW*l+:DW]),
          .prev          (upd_prev_thu[DW*l+:DW]),
          .afe           (afe_thr_upper[DW*l+:DW])
      );

      pk_upd_store_prop_set #(
          .W (DW)
      ) u_thl (
          .clk           (clk),
          .rst_n         (rst_n),
          .restore       (restore),
          .restore_value (reg_rs_thl[DW*l+:DW]),
          .load          (load),
          .probe_en      (prb_thl_en[l]),
          .probe_value   (prb_thl[DW*l+:DW]),
          .rollback      (dft_rollback[l]),
          .swap          (swap),
          .ov_we         (ov_rx),
          .ov_value      (ov_thl),
          .step          (dft_sh_we_thl[l]),
          .step_value    (dft_sh_thl[DW*l+:DW]),
          .hold          (busy_q[l]),
          .live          (upd_live_thl[DW*l+:DW]),
          .shadow        (upd_shadow_thl[DW*l+:DW]),
          .prev          (upd_prev_thl[DW*l+:DW]),
          .afe           (afe_thr_lower[DW*l+:DW])
      );
    end

    for (l = 0; l < DQL; l++) begin : g_tx
      wire ov_tx = reg_ov_we_tx && reg_ov_lane == 5'(l);

      pk_upd_store_prop_set #(
          .W (TW)
      ) u_txph (
          .clk           (clk),
          .rst_n         (rst_n),
          .restore       (restore),
          .restore_value (reg_rs_txph[TW*l+:TW]),
          .load          (load),
          .probe_en      (prb_txph_en[l]),
          .probe_value   (prb_txph[TW*l+:TW]),
          .rollback      (dft_rollback[l]),
          .swap          (swap),
          .ov_we         (ov_tx),
          .ov_value      (ov_txph),
          .step          (dft_sh_we_txph[l]),
          .step_value    (dft_sh_txph[TW*l+:TW]),
          .hold          (busy_q[l]),
          .live          (upd_live_txph[TW*l+:TW]),
          .shadow        (upd_shadow_txph[TW*l+:TW]),
          .prev          (upd_prev_txph[TW*l+:TW]),
          .afe           ({upd_tx_dly[PK_DLY_W*l+:PK_DLY_W], afe_tx_pi[PK_PI_W*l+:PK_PI_W]})
      );
    end
  endgenerate

  // ==========================================================================
  // Gate delay and store status
  // ==========================================================================
  wire gate_probe = seq_owner == PK_OWN_TIM && tim_prb_gate_en;

  logic       valid_q;
  logic [5:0] gate_ref_q;
  logic [5:0] gate_expect_q;
  logic       diff_expect_q;
  logic       any_differs;

  always_comb begin
    any_differs = 1'b0;
    for (int k = 0; k < RXL; k++) begin
      if (!seq_lane_dead[k]) begin
        if (upd_shadow_rxph[PW*k+:PW] != upd_live_rxph[PW*k+:PW]) any_differs = 1'b1;
        if (upd_shadow_thu[DW*k+:DW] != upd_live_thu[DW*k+:DW]) any_differs = 1'b1;
        if (upd_shadow_thl[DW*k+:DW] != upd_live_thl[DW*k+:DW]) any_differs = 1'b1;
        if (k < DQL && upd_shadow_txph[TW*k+:TW] != upd_live_txph[TW*k+:TW]) any_differs = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      gate_ref_q <= '0;
    end else begin
      valid_q <= 1'b1;
      if (restore) gate_ref_q <= reg_rs_gate;
      else if (load && gate_probe) gate_ref_q <= tim_prb_gate;
    end
  end

  always_ff @(posedge clk) begin
    gate_expect_q <= gate_probe ? tim_prb_gate : gate_ref_q;
    diff_expect_q <= any_differs;
  end

  always_comb begin
    if (rst_n && valid_q) begin
      // Gate register from the timing probe where enabled, else the gate
      // that restore and training loads wrote
      a_gate : assert (upd_gate == gate_expect_q);

      // A request is wanted where a lane that is not dead has shadow apart
      // from live
      a_track_diff : assert (track_diff == diff_expect_q);
    end

    if (rst_n) begin
      a_train_load : assert (train_load == (load || restore));

      // The gate register is internal, so its reference is tied to it here
      // to keep the induction short.
      a_gate_register : assert (u_dut.gate_live == gate_ref_q);

      // So is the registered busy bit that holds the AFE codes
      a_busy_register : assert (u_dut.lane_busy_q == busy_q);
    end
  end

endmodule

// ============================================================================
// Write priority of one setting
// ============================================================================
module pk_upd_store_prop_set #(
    parameter int W     = 13,
    parameter bit COVER = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Writes of the clock, as the store's inputs give them
    input logic         restore,
    input logic [W-1:0] restore_value,
    input logic         load,
    input logic         probe_en,
    input logic [W-1:0] probe_value,
    input logic         rollback,
    input logic         swap,
    input logic         ov_we,
    input logic [W-1:0] ov_value,
    input logic         step,
    input logic [W-1:0] step_value,
    input logic         hold,

    // Copies and AFE register of the unit
    input logic [W-1:0] live,
    input logic [W-1:0] shadow,
    input logic [W-1:0] prev,
    input logic [W-1:0] afe
);

  // ==========================================================================
  // Row of the priority table taken in each clock
  // ==========================================================================
  typedef enum logic [2:0] {
    ROW_NONE,
    ROW_RESTORE,
    ROW_LOAD,
    ROW_ROLLBACK,
    ROW_SWAP,
    ROW_OVERRIDE,
    ROW_STEP
  } row_t;

  row_t row;

  always_comb begin
    if (restore) row = ROW_RESTORE;
    else if (load && probe_en) row = ROW_LOAD;
    else if (rollback) row = ROW_ROLLBACK;
    else if (swap) row = ROW_SWAP;
    else if (ov_we) row = ROW_OVERRIDE;
    else if (step) row = ROW_STEP;
    else row = ROW_NONE;
  end

  // ==========================================================================
  // Expected copies after the clock edge
  // ==========================================================================
  logic [W-1:0] next_live;
  logic [W-1:0] next_shadow;
  logic [W-1:0] next_prev;

  always_comb begin
    next_live   = live;
    next_shadow = shadow;
    next_prev   = prev;
    case (row)
      ROW_RESTORE: {next_live, next_shadow, next_prev} = {3{restore_value}};
      ROW_LOAD: {next_live, next_shadow, next_prev} = {3{probe_value}};
      ROW_ROLLBACK: begin
        next_live   = prev;
        next_shadow = ov_we ? ov_value : prev;
      end
      ROW_SWAP: begin
        next_live   = shadow;
        next_prev   = live;
        next_shadow = ov_we ? ov_value : step ? step_value : shadow;
      end
      ROW_OVERRIDE: next_shadow = ov_value;
      ROW_STEP: next_shadow = step_value;
      default: ;
    endcase
  end

  logic         valid_q;
  row_t         row_q;
  logic [W-1:0] live_expect_q;
  logic [W-1:0] shadow_expect_q;
  logic [W-1:0] prev_expect_q;
  logic [W-1:0] afe_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    row_q           <= row;
    live_expect_q   <= next_live;
    shadow_expect_q <= next_shadow;
    prev_expect_q   <= next_prev;
    afe_expect_q    <= hold ? afe : probe_en ? probe_value : live;
  end

  wire copies_ok = live == live_expect_q && shadow == shadow_expect_q && prev == prev_expect_q;

  // Live before the edge and whether the clock held a write that may move it
  logic [W-1:0] live_before_q;
  logic         live_write_q;

  always_ff @(posedge clk) begin
    live_before_q <= live;
    live_write_q  <= swap || rollback || (load && probe_en) || restore;
  end

  // ==========================================================================
  // Code replaced by the last swap
  // ==========================================================================
  // Held from a swap until a restore or training load replaces previous.
  logic         saved_valid_q;
  logic [W-1:0] saved_q;
  logic         rollback_checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_valid_q      <= 1'b0;
      rollback_checked_q <= 1'b0;
    end else begin
      rollback_checked_q <= (row == ROW_ROLLBACK) && saved_valid_q;
      if (row == ROW_SWAP) begin
        saved_valid_q <= 1'b1;
        saved_q       <= live;
      end else if (row == ROW_RESTORE || row == ROW_LOAD) begin
        saved_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n && valid_q) begin
      // Live, shadow and previous take the restore value
      a_restore : assert (row_q != ROW_RESTORE || copies_ok);

      // Live, shadow and previous take the owner's enabled probe
      a_load : assert (row_q != ROW_LOAD || copies_ok);

      // Live takes previous, shadow takes previous or the override
      a_rollback : assert (row_q != ROW_ROLLBACK || copies_ok);

      // Live takes shadow, previous takes live, shadow takes a write of the
      // same clock with the override first
      a_swap : assert (row_q != ROW_SWAP || copies_ok);

      // An override wins over a tracker step
      a_override : assert (row_q != ROW_OVERRIDE || copies_ok);

      a_step : assert (row_q != ROW_STEP || copies_ok);

      a_keep : assert (row_q != ROW_NONE || copies_ok);

      // Live moves only in a swap, a rollback, a training load or a restore
      a_live_cause : assert (live == live_before_q || live_write_q);

      // AFE register from the owner's probe where enabled, live elsewhere,
      // kept while the lane was busy a clock before
      a_afe : assert (afe == afe_expect_q);
    end

    if (rst_n) begin
      // A rollback restores exactly the code that the last swap replaced
      a_prev_kept : assert (!saved_valid_q || prev == saved_q);
      a_rollback_exact : assert (!rollback_checked_q || live == saved_q);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  generate
    if (COVER) begin : g_cover
      always_comb begin
        if (rst_n && valid_q) begin
          c_swap_override : cover (row_q == ROW_SWAP && live != prev && shadow != live);
          c_rollback_override : cover (row_q == ROW_ROLLBACK && shadow != prev);
          c_rollback_exact : cover (rollback_checked_q);
        end
      end
    end
  endgenerate

endmodule
