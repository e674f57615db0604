// ============================================================================
// pk_upd_chk.sv : update handshake and settings store assertions
// ============================================================================

module pk_upd_chk (
    input logic         clk,
    input logic         rst_n,

    input logic         dfi_phyupd_req,
    input logic [  1:0] dfi_phyupd_type,
    input logic         dfi_phyupd_ack,

    input logic [  3:0] cfg_settle,
    input logic [  3:0] cfg_cmd_delay,
    input logic [  4:0] cfg_rl,
    input logic [  3:0] cfg_wl,
    input logic [ 15:0] cfg_resp_timeout,
    input logic [  7:0] cfg_win_deadline,
    input logic [  3:0] cfg_ack_latency,

    input logic         seq_gap_active,
    input logic         seq_retrain_done,
    input logic [ 17:0] aln_pin_busy,
    input logic [ 17:0] dft_rollback,

    input logic [107:0] afe_rx_pi,
    input logic [ 95:0] afe_tx_pi,
    input logic [125:0] afe_thr_upper,
    input logic [125:0] afe_thr_lower,
    input logic [125:0] upd_rx_pos,
    input logic [ 63:0] upd_tx_dly,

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

    input logic         swap,
    input logic         train_load,
    input logic         upd_bus_own,
    input logic         upd_retrain_go,
    input logic         upd_scan_go,
    input logic         upd_trk_hold,
    input logic [  7:0] upd_evt
);

`include "pk_defs.vh"

  // --------------------------------------------------------------------------
  // Reference terms
  // --------------------------------------------------------------------------
  localparam int WARMUP = 4;

  logic req;
  logic ack;
  logic grant;
  int   quiet_clocks;
  int   resp_clocks;
  int   deadline_clocks;
  int   hold_clocks;
  int   pin_min;

  assign req   = dfi_phyupd_req;
  assign ack   = dfi_phyupd_ack;
  assign grant = req && ack;

  // A zero in these fields acts as one
  assign quiet_clocks    = (cfg_ack_latency == 0) ? 1 : int'(cfg_ack_latency);
  assign resp_clocks     = (cfg_resp_timeout == 0) ? 1 : int'(cfg_resp_timeout);
  assign deadline_clocks = (cfg_win_deadline == 0) ? 1 : int'(cfg_win_deadline);
  assign pin_min = int'(cfg_cmd_delay) + ((int'(cfg_rl) < int'(cfg_wl)) ? int'(cfg_rl) :
                                                                          int'(cfg_wl));
  assign hold_clocks = (int'(cfg_settle) + 1 - pin_min > 2) ? int'(cfg_settle) + 1 - pin_min : 2;

  int   warm_q;
  int   quiet_q;
  int   wait_q;
  int   since_grant_q;
  int   hold_q;
  int   since_fall_q;
  logic req_q;
  logic ack_q;
  logic granted_q;
  logic track_win_q;
  logic run_q;
  logic swapped_q;
  logic tail_q;

  // Release tail: acknowledge high since the grant, for at most
  // ACK_LATENCY clocks after the request falls
  logic fell_now;
  logic tail_now;

  assign fell_now = req_q && !req;
  assign tail_now = fell_now ? (granted_q && ack_q && ack) : (tail_q && ack);

  // Grant state as seen on the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q        <= 0;
      quiet_q       <= 0;
      wait_q        <= 0;
      since_grant_q <= 0;
      hold_q        <= 0;
      since_fall_q  <= 0;
      req_q         <= 1'b0;
      ack_q         <= 1'b0;
      granted_q     <= 1'b0;
      track_win_q   <= 1'b0;
      run_q         <= 1'b0;
      swapped_q     <= 1'b0;
      tail_q        <= 1'b0;
    end else begin
      if (warm_q < WARMUP) warm_q <= warm_q + 1;
      req_q   <= req;
      ack_q   <= ack;
      quiet_q <= (!req && !ack) ? quiet_q + 1 : 0;

      if (!req) begin
        granted_q   <= 1'b0;
        track_win_q <= 1'b0;
        run_q       <= 1'b0;
        wait_q      <= 0;
      end else if (grant && !granted_q) begin
        granted_q     <= 1'b1;
        track_win_q   <= dfi_phyupd_type == PK_UPD_TRACK;
        run_q         <= dfi_phyupd_type != PK_UPD_TRACK;
        since_grant_q <= 1;
      end else begin
        if (!granted_q) wait_q <= wait_q + 1;
        since_grant_q <= since_grant_q + 1;
      end

      if (swap) begin
        swapped_q <= 1'b1;
        hold_q    <= 0;
      end else if (!req) begin
        swapped_q <= 1'b0;
      end else if (swapped_q) begin
        hold_q <= hold_q + 1;
      end

      if (req) begin
        tail_q       <= 1'b0;
        since_fall_q <= 0;
      end else begin
        tail_q       <= tail_now && (since_fall_q + 1 < quiet_clocks);
        since_fall_q <= since_fall_q + 1;
      end
    end
  end

  wire warm = warm_q >= WARMUP;

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  a_type_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req && $past(req) |-> $stable(dfi_phyupd_type));

  a_type_legal :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> dfi_phyupd_type != 2'd3);

  // H1: acknowledge low for ACK_LATENCY clocks with the request low first
  a_quiet_before_request :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      req && !req_q |-> quiet_q >= quiet_clocks);

  a_response_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      req && !granted_q && !grant |-> wait_q < resp_clocks);

  a_timeout_event :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      upd_evt[0] |-> fell_now && !granted_q && wait_q == resp_clocks);

  a_tracking_not_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      req && !req_q && dfi_phyupd_type == PK_UPD_TRACK |-> !$past(seq_gap_active));

  a_bus_own :
  assert property (@(posedge clk) disable iff (!rst_n) ack || (req && granted_q) |-> upd_bus_own);

  a_trk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req && dfi_phyupd_type == PK_UPD_TRACK |-> upd_trk_hold);

  // H2, H3: stray acknowledge flagged, release tail not
  a_stray_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      upd_evt[2] == $past(ack && !req && !tail_now));

  // --------------------------------------------------------------------------
  // Tracking window
  // --------------------------------------------------------------------------
  a_swap_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> grant && granted_q && track_win_q && aln_pin_busy == 18'd0);

  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !swapped_q);

  a_deadline_event :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      upd_evt[1] |-> fell_now && granted_q && track_win_q && !swapped_q);

  a_escalate_event :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      upd_evt[3] |-> !$past(run_q && dfi_phyupd_type == PK_UPD_RETRAIN) && !upd_retrain_go);

  a_reserved_events :
  assert property (@(posedge clk) disable iff (!rst_n) upd_evt[7:5] == 3'd0);

  a_swap_event :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> upd_evt[4]);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fell_now && swapped_q |-> hold_q == hold_clocks);

  a_window_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      req && granted_q && track_win_q && !swapped_q |-> since_grant_q <= deadline_clocks);

  // --------------------------------------------------------------------------
  // Retrain and eye scan
  // --------------------------------------------------------------------------
  a_run_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && !granted_q && dfi_phyupd_type != PK_UPD_TRACK |=>
      (upd_retrain_go == ($past(dfi_phyupd_type) == PK_UPD_RETRAIN)) &&
      (upd_scan_go == ($past(dfi_phyupd_type) == PK_UPD_SCAN)));

  a_run_go_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_retrain_go || upd_scan_go |-> $past(grant && !granted_q));

  a_run_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      fell_now && run_q |-> $past(seq_retrain_done));

  // --------------------------------------------------------------------------
  // Settings store
  // --------------------------------------------------------------------------
  wire store_quiet = !train_load && (dft_rollback == 18'd0);

  a_swap_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap && store_quiet |=>
      upd_live_rxph == $past(upd_shadow_rxph) && upd_live_thu == $past(upd_shadow_thu) &&
      upd_live_thl == $past(upd_shadow_thl) && upd_live_txph == $past(upd_shadow_txph) &&
      upd_prev_rxph == $past(upd_live_rxph) && upd_prev_thu == $past(upd_live_thu) &&
      upd_prev_thl == $past(upd_live_thl) && upd_prev_txph == $past(upd_live_txph));

  a_live_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      $changed(upd_live_rxph) || $changed(upd_live_thu) || $changed(upd_live_thl) ||
      $changed(upd_live_txph) |-> $past(swap || train_load || (dft_rollback != 18'd0)));

  a_prev_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !warm)
      $changed(upd_prev_rxph) || $changed(upd_prev_thu) || $changed(upd_prev_thl) ||
      $changed(upd_prev_txph) |-> $past(swap || train_load));

  for (genvar l = 0; l < PK_RX_LANES; l++) begin : g_rx
    // Rollback restores exactly the previous code
    a_rollback :
    assert property (@(posedge clk) disable iff (!rst_n)
        dft_rollback[l] && !train_load |=>
        upd_live_rxph[13*l+:13] == $past(upd_prev_rxph[13*l+:13]) &&
        upd_live_thu[7*l+:7] == $past(upd_prev_thu[7*l+:7]) &&
        upd_live_thl[7*l+:7] == $past(upd_prev_thl[7*l+:7]));

    // No setting of a busy lane changes
    a_rx_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !warm)
        $changed(afe_rx_pi[6*l+:6]) || $changed(upd_rx_pos[7*l+:7]) ||
        $changed(afe_thr_upper[7*l+:7]) || $changed(afe_thr_lower[7*l+:7]) |->
        !$past(aln_pin_busy[l], 2));
  end

  for (genvar l = 0; l < PK_DQ_LANES; l++) begin : g_tx
    a_rollback :
    assert property (@(posedge clk) disable iff (!rst_n)
        dft_rollback[l] && !train_load |=>
        upd_live_txph[10*l+:10] == $past(upd_prev_txph[10*l+:10]));

    a_tx_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !warm)
        $changed(afe_tx_pi[6*l+:6]) || $changed(upd_tx_dly[4*l+:4]) |->
        !$past(aln_pin_busy[l], 2));
  end

endmodule

bind pk_upd pk_upd_chk u_pk_upd_chk (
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
    .seq_gap_active   (seq_gap_active),
    .seq_retrain_done (seq_retrain_done),
    .aln_pin_busy     (aln_pin_busy),
    .dft_rollback     (dft_rollback),
    .afe_rx_pi        (afe_rx_pi),
    .afe_tx_pi        (afe_tx_pi),
    .afe_thr_upper    (afe_thr_upper),
    .afe_thr_lower    (afe_thr_lower),
    .upd_rx_pos       (upd_rx_pos),
    .upd_tx_dly       (upd_tx_dly),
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
    .swap             (swap),
    .train_load       (train_load),
    .upd_bus_own      (upd_bus_own),
    .upd_retrain_go   (upd_retrain_go),
    .upd_scan_go      (upd_scan_go),
    .upd_trk_hold     (upd_trk_hold),
    .upd_evt          (upd_evt)
);

// ============================================================================
// Retrain count
// ============================================================================
module pk_upd_ctl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dfi_phyupd_req,
    input logic [1:0] dfi_phyupd_type,
    input logic       dfi_phyupd_ack,
    input logic       seq_retrain_done,
    input logic       mon_all_clear,
    input logic [3:0] retrain_count_q,
    input logic       run_counted_q,
    input logic       esc_stop_q
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A retrain or eye scan runs from the clock after its grant up to the
  // clock of seq_retrain_done, while its request is still high.
  logic granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
    end else if (!dfi_phyupd_req) begin
      granted_q <= 1'b0;
    end else if (dfi_phyupd_ack) begin
      granted_q <= 1'b1;
    end
  end

  wire running = dfi_phyupd_req && granted_q && (dfi_phyupd_type != PK_UPD_TRACK);
  wire counted_end = seq_retrain_done && run_counted_q && (dfi_phyupd_type == PK_UPD_RETRAIN);
  wire count_fell = retrain_count_q < $past(retrain_count_q);

  logic [3:0] count_next;

  assign count_next = (counted_end && retrain_count_q != 4'hF) ? retrain_count_q + 4'd1 :
                                                                 retrain_count_q;

  // Whatever the all-clear, a run keeps the count and its end adds one
  a_count_kept_in_run :
  assert property (running |=> retrain_count_q == $past(count_next) && !$fell(esc_stop_q));

  a_count_clear_cause :
  assert property (count_fell || $fell(esc_stop_q) |->
      $past(mon_all_clear && !running) && retrain_count_q == 4'd0 && !esc_stop_q);

  c_all_clear_in_run : cover property (running && mon_all_clear && retrain_count_q != 4'd0);
  c_end_with_all_clear : cover property (running && seq_retrain_done && mon_all_clear);

endmodule

bind pk_upd_ctl pk_upd_ctl_chk u_pk_upd_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .dfi_phyupd_req  (dfi_phyupd_req),
    .dfi_phyupd_type (dfi_phyupd_type),
    .dfi_phyupd_ack  (dfi_phyupd_ack),
    .seq_retrain_done(seq_retrain_done),
    .mon_all_clear   (mon_all_clear),
    .retrain_count_q (retrain_count_q),
    .run_counted_q   (run_counted_q),
    .esc_stop_q      (esc_stop_q)
);

// ============================================================================
// Codes held by bursts in flight
// ============================================================================
module pk_upd_hold_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_iss_valid,
    input logic [  2:0] seq_iss_op,
    input logic [  3:0] cfg_cmd_delay,
    input logic [  4:0] cfg_rl,
    input logic [  3:0] cfg_wl,
    input logic [  3:0] cfg_wcrcl,
    input logic         aln_rx_valid,
    input logic [  1:0] aln_rx_tag,
    input logic         aln_tag_err,
    input logic [107:0] afe_rx_pi,
    input logic [125:0] afe_thr_upper,
    input logic [125:0] afe_thr_lower,
    input logic [125:0] upd_rx_pos,
    input logic [ 95:0] afe_tx_pi,
    input logic [ 63:0] upd_tx_dly
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int DQL = PK_DQ_LANES;
  localparam int RXL = PK_RX_LANES;

  // --------------------------------------------------------------------------
  // Commands and code changes
  // --------------------------------------------------------------------------
  wire iss_rd = seq_iss_valid && (seq_iss_op == PK_OP_RD || seq_iss_op == PK_OP_RDTR);
  wire iss_wr = seq_iss_valid && (seq_iss_op == PK_OP_WR);
  wire iss_tx = seq_iss_valid && (seq_iss_op == PK_OP_WR || seq_iss_op == PK_OP_WRTR);
  wire frame_rd = aln_rx_valid && (aln_rx_tag == PK_TAG_DATA || aln_rx_tag == PK_TAG_TRAIN);
  wire frame_wcrc = aln_rx_valid && (aln_rx_tag == PK_TAG_WCRC || aln_tag_err);

  // Codes of the previous clock. The first clock after reset compares with
  // the reset values, which the outputs hold in reset.
  logic [107:0] rx_pi_q;
  logic [125:0] upper_q;
  logic [125:0] lower_q;
  logic [125:0] pos_q;
  logic [ 95:0] tx_pi_q;
  logic [ 63:0] tx_dly_q;

  always_ff @(posedge clk) begin
    rx_pi_q  <= afe_rx_pi;
    upper_q  <= afe_thr_upper;
    lower_q  <= afe_thr_lower;
    pos_q    <= upd_rx_pos;
    tx_pi_q  <= afe_tx_pi;
    tx_dly_q <= upd_tx_dly;
  end

  logic [RXL-1:0] rx_changed;
  logic [DQL-1:0] tx_changed;

  always_comb begin
    for (int l = 0; l < RXL; l++) begin
      rx_changed[l] = afe_rx_pi[6*l+:6] != rx_pi_q[6*l+:6] ||
                      upd_rx_pos[7*l+:7] != pos_q[7*l+:7] ||
                      afe_thr_upper[7*l+:7] != upper_q[7*l+:7] ||
                      afe_thr_lower[7*l+:7] != lower_q[7*l+:7];
    end
    for (int l = 0; l < DQL; l++) begin
      tx_changed[l] = afe_tx_pi[6*l+:6] != tx_pi_q[6*l+:6] ||
                      upd_tx_dly[4*l+:4] != tx_dly_q[4*l+:4];
    end
  end

  // Not counted in reset or in the first clock after it
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  wire rx_any = live_q && rx_changed != '0;
  wire edc_any = live_q && rx_changed[RXL-1:DQL] != '0;
  wire tx_any = live_q && tx_changed != '0;

  // --------------------------------------------------------------------------
  // Pin intervals
  // --------------------------------------------------------------------------
  // Each count is loaded two clocks after the issue, so it is non-zero from
  // clock i + 3 up to the last sampled or transmitted clock of the youngest
  // burst of its kind: c + RL + 1 for a read, c + WL + WCRCL + 1 for a write
  // CRC and c + WL + 2 for write data. The extra clock of a symbol delay is
  // not checked, because the delay may change up to clock i + 2.
  logic [1:0] iss_rd_d;
  logic [1:0] iss_wr_d;
  logic [1:0] iss_tx_d;
  int         rd_pin_left;
  int         crc_pin_left;
  int         tx_pin_left;

  function automatic int count_down(int left, logic load, int span);
    int next = (left > 0) ? left - 1 : 0;
    return (load && span > next) ? span : next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_rd_d     <= '0;
      iss_wr_d     <= '0;
      iss_tx_d     <= '0;
      rd_pin_left  <= 0;
      crc_pin_left <= 0;
      tx_pin_left  <= 0;
    end else begin
      iss_rd_d <= {iss_rd_d[0], iss_rd};
      iss_wr_d <= {iss_wr_d[0], iss_wr};
      iss_tx_d <= {iss_tx_d[0], iss_tx};
      rd_pin_left <= count_down(rd_pin_left, iss_rd_d[1], int'(cfg_cmd_delay) + int'(cfg_rl) - 1);
      crc_pin_left <= count_down(crc_pin_left, iss_wr_d[1],
                                 int'(cfg_cmd_delay) + int'(cfg_wl) + int'(cfg_wcrcl) - 1);
      tx_pin_left <= count_down(tx_pin_left, iss_tx_d[1], int'(cfg_cmd_delay) + int'(cfg_wl));
    end
  end

  a_rx_pins_held :
  assert property (rx_any |-> rd_pin_left == 0)
  else $error("pk_upd_hold_chk: RX code changed while a read was at the pins");

  a_crc_pins_held :
  assert property (edc_any |-> crc_pin_left == 0)
  else $error("pk_upd_hold_chk: EDC code changed while a write CRC was at the pins");

  a_tx_pins_held :
  assert property (tx_any |-> tx_pin_left == 0)
  else $error("pk_upd_hold_chk: TX code changed while write data was in flight");

  // --------------------------------------------------------------------------
  // Position clocks
  // --------------------------------------------------------------------------
  // A burst framed in clock f takes its position in clock f - 5. The last
  // code change up to that clock must come before the burst's clock i + 3.
  longint now_q;
  longint rx_change_old;
  longint edc_change_old;
  logic [4:0] rx_any_d;
  logic [4:0] edc_any_d;
  longint rd_issue[$];
  longint wr_issue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q          <= 0;
      rx_change_old  <= -1000;
      edc_change_old <= -1000;
      rx_any_d       <= '0;
      edc_any_d      <= '0;
      rd_issue.delete();
      wr_issue.delete();
    end else begin
      now_q     <= now_q + 1;
      rx_any_d  <= {rx_any_d[3:0], rx_any};
      edc_any_d <= {edc_any_d[3:0], edc_any};
      if (rx_any_d[4]) rx_change_old <= now_q - 5;
      if (edc_any_d[4]) edc_change_old <= now_q - 5;

      if (frame_rd && rd_issue.size() != 0) void'(rd_issue.pop_front());
      if (frame_wcrc && wr_issue.size() != 0) void'(wr_issue.pop_front());
      if (iss_rd) rd_issue.push_back(now_q);
      if (iss_wr) wr_issue.push_back(now_q);
    end
  end

  // Change clock t - 5 seen in clock t, with t - 5 at most f - 5
  longint rx_change_last;
  longint edc_change_last;

  assign rx_change_last  = rx_any_d[4] ? now_q - 5 : rx_change_old;
  assign edc_change_last = edc_any_d[4] ? now_q - 5 : edc_change_old;

  a_rd_frame_issued :
  assert property (frame_rd |-> rd_issue.size() != 0)
  else $error("pk_upd_hold_chk: read frame without an issued read");

  a_wcrc_frame_issued :
  assert property (frame_wcrc |-> wr_issue.size() != 0)
  else $error("pk_upd_hold_chk: write CRC frame without an issued WR");

  a_rd_position_held :
  assert property (frame_rd && rd_issue.size() != 0 |-> rx_change_last < rd_issue[0] + 3)
  else $error("pk_upd_hold_chk: RX code changed between a read's issue and its position clock");

  a_wcrc_position_held :
  assert property (frame_wcrc && wr_issue.size() != 0 |-> edc_change_last < wr_issue[0] + 3)
  else $error("pk_upd_hold_chk: EDC code changed between a WR's issue and its CRC position clock");

endmodule

bind pk_slice pk_upd_hold_chk u_pk_upd_hold_chk (
    .clk          (pk_clk),
    .rst_n        (rst_n),
    .seq_iss_valid(seq_iss_valid),
    .seq_iss_op   (seq_iss_op),
    .cfg_cmd_delay(cfg_cmd_delay),
    .cfg_rl       (cfg_rl),
    .cfg_wl       (cfg_wl),
    .cfg_wcrcl    (cfg_wcrcl),
    .aln_rx_valid (aln_rx_valid),
    .aln_rx_tag   (aln_rx_tag),
    .aln_tag_err  (aln_tag_err),
    .afe_rx_pi    (afe_rx_pi),
    .afe_thr_upper(afe_thr_upper),
    .afe_thr_lower(afe_thr_lower),
    .upd_rx_pos   (upd_rx_pos),
    .afe_tx_pi    (afe_tx_pi),
    .upd_tx_dly   (upd_tx_dly)
);
