// ============================================================================
// pk_upd_store_prop_sva.sv : settings store write priority assertions
// ============================================================================

module pk_upd_store_prop_sva (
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
    input logic [ 17:0] dft_rollback,

    input logic [107:0] afe_rx_pi,
    input logic [ 95:0] afe_tx_pi,
    input logic [125:0] afe_thr_upper,
    input logic [125:0] afe_thr_lower,
    input logic [125:0] upd_rx_pos,
    input logic [ 63:0] upd_tx_dly,
    input logic [  5:0] upd_gate,

    input logic [233:0] upd_live_rxph,
    input logic [125:0] upd_live_thu,
    input logic [125:0] upd_live_thl,
    input logic [159:0] upd_live_txph,
    input logic [233:0] upd_shadow_rxph,
    input logic [125:0] upd_shadow_thu,
    input logic [125:0] upd_shadow_thl,
    input logic [159:0] upd_shadow_txph,
    input logic [233:0] upd_prev_rxph,
    input logic [125:0] upd_prev_thu,
    input logic [125:0] upd_prev_thl,
    input logic [159:0] upd_prev_txph,

    input logic train_load,
    input logic track_diff
);

`include "pk_defs.vh"

  localparam int RXL = PK_RX_LANES;
  localparam int DQL = PK_DQ_LANES;
  localparam int PW = PK_RXPH_W;
  localparam int TW = PK_TXPH_W;
  localparam int DW = PK_DAC_W;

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
    case (seq_owner)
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
  for (genvar l = 0; l < RXL; l++) begin : g_rx
    wire ov_rx = reg_ov_we_rx && reg_ov_lane == 5'(l);

    pk_upd_store_prop_set_sva #(
        .W (PW)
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

    pk_upd_store_prop_set_sva #(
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

    pk_upd_store_prop_set_sva #(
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

  for (genvar l = 0; l < DQL; l++) begin : g_tx
    wire ov_tx = reg_ov_we_tx && reg_ov_lane == 5'(l);

    pk_upd_store_prop_set_sva #(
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

  // ==========================================================================
  // Gate delay and store status
  // ==========================================================================
  wire gate_probe = seq_owner == PK_OWN_TIM && tim_prb_gate_en;

  logic [5:0] gate_ref_q;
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
      gate_ref_q <= '0;
    end else if (restore) begin
      gate_ref_q <= reg_rs_gate;
    end else if (load && gate_probe) begin
      gate_ref_q <= tim_prb_gate;
    end
  end

  // Gate register from the timing probe where enabled, else the gate that
  // restore and training loads wrote
  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> upd_gate == $past(gate_probe ? tim_prb_gate : gate_ref_q));

  // A request is wanted where a lane that is not dead has shadow apart from
  // live
  a_track_diff :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> track_diff == $past(any_differs));

  a_train_load :
  assert property (@(posedge clk) disable iff (!rst_n) train_load == (load || restore));

endmodule

// ============================================================================
// Write priority of one setting
// ============================================================================
module pk_upd_store_prop_set_sva #(
    parameter int W = 13
) (
    input logic         clk,
    input logic         rst_n,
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
    input logic [W-1:0] live,
    input logic [W-1:0] shadow,
    input logic [W-1:0] prev,
    input logic [W-1:0] afe
);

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

  // Code replaced by the last swap, held until a restore or training load
  logic         saved_valid_q;
  logic [W-1:0] saved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_valid_q <= 1'b0;
    end else if (row == ROW_SWAP) begin
      saved_valid_q <= 1'b1;
      saved_q       <= live;
    end else if (row == ROW_RESTORE || row == ROW_LOAD) begin
      saved_valid_q <= 1'b0;
    end
  end

  a_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_RESTORE |=>
      live == $past(restore_value) && shadow == $past(restore_value) &&
      prev == $past(restore_value));

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_LOAD |=>
      live == $past(probe_value) && shadow == $past(probe_value) && prev == $past(probe_value));

  // Live takes previous, shadow takes previous or the override
  a_rollback :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_ROLLBACK |=>
      live == $past(prev) && prev == $past(prev) &&
      shadow == $past(ov_we ? ov_value : prev));

  // Live takes shadow, previous takes live, shadow takes a write of the same
  // clock with the override first
  a_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_SWAP |=>
      live == $past(shadow) && prev == $past(live) &&
      shadow == $past(ov_we ? ov_value : step ? step_value : shadow));

  // An override wins over a tracker step
  a_override :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_OVERRIDE |=> $stable(live) && $stable(prev) && shadow == $past(ov_value));

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_STEP |=> $stable(live) && $stable(prev) && shadow == $past(step_value));

  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_NONE |=> $stable(live) && $stable(prev) && $stable(shadow));

  // Live moves only in a swap, a rollback, a training load or a restore
  a_live_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(swap || rollback || (load && probe_en) || restore) |=> $stable(live));

  // AFE register from the owner's probe where enabled, live elsewhere,
  // kept while the lane was busy a clock before
  a_afe :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> afe == $past(hold ? afe : probe_en ? probe_value : live));

  // A rollback restores exactly the code that the last swap replaced
  a_prev_kept :
  assert property (@(posedge clk) disable iff (!rst_n) saved_valid_q |-> prev == saved_q);

  a_rollback_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      row == ROW_ROLLBACK && saved_valid_q |=> live == $past(saved_q));

endmodule

bind pk_upd_store pk_upd_store_prop_sva u_pk_upd_store_prop_sva (.*);
