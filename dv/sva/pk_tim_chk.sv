// ============================================================================
// pk_tim_chk.sv : timing training assertions
// ============================================================================

module pk_tim_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         own,
    input logic         seq_start,
    input logic [ 17:0] seq_lanes,
    input logic         seq_abort,
    input logic         tim_done,
    input logic [ 17:0] tim_pass,
    input logic [  3:0] cfg_settle,
    input logic [  4:0] cfg_rl,
    input logic [  3:0] cfg_wl,
    input logic [  3:0] cfg_cmd_delay,
    input logic [ 17:0] aln_busy,
    input logic         pat_mode_done,
    input logic         tim_cmd_valid,
    input logic [  2:0] tim_cmd_op,
    input logic         tim_cmd_ready,
    input logic         tim_pat_valid,
    input logic [  1:0] tim_pat_mode,
    input logic [233:0] tim_prb_rxph,
    input logic [ 17:0] tim_prb_rxph_en,
    input logic [ 17:0] tim_prb_thu_en,
    input logic [ 17:0] tim_prb_thl_en,
    input logic [159:0] tim_prb_txph,
    input logic [ 15:0] tim_prb_txph_en,
    input logic [  5:0] tim_prb_gate,
    input logic         tim_prb_gate_en,
    input logic         tim_ld,
    input logic [  3:0] state,
    input logic [  2:0] stage,
    input logic [ 17:0] lanes,
    input logic         end_go,
    input logic [ 17:0] settled,
    input logic [ 12:0] phase_max,
    input logic [179:0] best_len,
    input logic [233:0] centre,
    input logic [233:0] edge_lo,
    input logic [233:0] edge_hi
);

`include "pk_defs.vh"

  localparam int RXL = PK_RX_LANES;
  localparam int DQL = PK_DQ_LANES;
  localparam int PW = PK_RXPH_W;
  localparam int TW = PK_TXPH_W;
  // Kept equal to the margin of the unit
  localparam int SETTLE_MARGIN = 3;
  // Kept equal to the unit's encodings and lane pipeline
  localparam logic [3:0] ST_END = 4'd10;
  localparam logic [2:0] STG_READ = 3'd2;
  localparam logic [2:0] STG_FINE = 3'd4;
  localparam int END_WAIT_MAX = 6;

  // A step runs from an owned start to its done, an abort or loss of ownership
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else if (seq_abort || !own || tim_done) active_q <= 1'b0;
    else if (seq_start) active_q <= 1'b1;
  end

  // Values of the previous clock
  logic           abort_q;
  logic           own_q;
  logic [   17:0] busy_q;
  logic [  233:0] rxph_q;
  logic [   17:0] rxph_en_q;
  logic [  159:0] txph_q;
  logic [   15:0] txph_en_q;
  logic [    5:0] gate_q;
  logic           gate_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q   <= 1'b0;
      own_q     <= 1'b0;
      busy_q    <= '0;
      rxph_q    <= '0;
      rxph_en_q <= '0;
      txph_q    <= '0;
      txph_en_q <= '0;
      gate_q    <= '0;
      gate_en_q <= 1'b0;
    end else begin
      abort_q   <= seq_abort;
      own_q     <= own;
      busy_q    <= aln_busy;
      rxph_q    <= tim_prb_rxph;
      rxph_en_q <= tim_prb_rxph_en;
      txph_q    <= tim_prb_txph;
      txph_en_q <= tim_prb_txph_en;
      gate_q    <= tim_prb_gate;
      gate_en_q <= tim_prb_gate_en;
    end
  end

  wire quit_window = seq_abort || abort_q || !own || !own_q;

  // --------------------------------------------------------------------------
  // Probes of busy lanes
  // --------------------------------------------------------------------------
  // A probe counts as changed when its enable changes or its value changes
  // while enabled before or after.
  logic [RXL-1:0] rx_changed;
  logic [DQL-1:0] tx_changed;

  for (genvar l = 0; l < RXL; l++) begin : g_rx
    assign rx_changed[l] = (tim_prb_rxph_en[l] != rxph_en_q[l]) ||
        ((tim_prb_rxph_en[l] || rxph_en_q[l]) && tim_prb_rxph[PW*l+:PW] != rxph_q[PW*l+:PW]);

    a_rx_probe_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_changed[l] && !quit_window |-> !busy_q[l]);

    a_rx_probe_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        tim_prb_rxph_en[l] |-> tim_prb_rxph[PW*l+:PW] <= PK_RXPH_MAX);
  end

  for (genvar l = 0; l < DQL; l++) begin : g_tx
    assign tx_changed[l] = (tim_prb_txph_en[l] != txph_en_q[l]) ||
        ((tim_prb_txph_en[l] || txph_en_q[l]) && tim_prb_txph[TW*l+:TW] != txph_q[TW*l+:TW]);

    a_tx_probe_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_changed[l] && !quit_window |-> !busy_q[l]);
  end

  wire gate_changed = (tim_prb_gate_en != gate_en_q) ||
      ((tim_prb_gate_en || gate_en_q) && tim_prb_gate != gate_q);

  a_gate_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_changed && !quit_window |-> busy_q == '0);

  a_no_threshold_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_prb_thu_en == '0 && tim_prb_thl_en == '0);

  // --------------------------------------------------------------------------
  // Settle time before the burst reaches the pins
  // --------------------------------------------------------------------------
  // Clocks since the last code change of any RX or TX probe
  logic [7:0] rx_age;
  logic [7:0] tx_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_age <= '1;
      tx_age <= '1;
    end else begin
      rx_age <= (rx_changed != '0) ? 8'd1 : (rx_age == '1 ? rx_age : rx_age + 8'd1);
      tx_age <= (tx_changed != '0) ? 8'd1 : (tx_age == '1 ? tx_age : tx_age + 8'd1);
    end
  end

  int rd_need;
  int wr_need;

  always_comb begin
    rd_need = int'(cfg_settle) + SETTLE_MARGIN - int'(cfg_cmd_delay) - int'(cfg_rl);
    wr_need = int'(cfg_settle) + SETTLE_MARGIN - int'(cfg_cmd_delay) - int'(cfg_wl);
  end

  wire take = tim_cmd_valid && tim_cmd_ready;

  a_rdtr_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && tim_cmd_op == PK_OP_RDTR && rx_changed == '0 |-> int'(rx_age) >= rd_need);

  a_wrtr_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && tim_cmd_op == PK_OP_WRTR && tx_changed == '0 |-> int'(tx_age) >= wr_need);

  a_no_probe_with_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> rx_changed == '0 && tx_changed == '0 && !gate_changed);

  // --------------------------------------------------------------------------
  // Command and pattern handshakes
  // --------------------------------------------------------------------------
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_cmd_valid && !tim_cmd_ready && !seq_abort && own |=>
      tim_cmd_valid && $stable(tim_cmd_op));

  a_cmd_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_cmd_valid |-> tim_cmd_op == PK_OP_RDTR || tim_cmd_op == PK_OP_WRTR);

  a_cmd_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_cmd_valid |-> active_q);

  a_pat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_pat_valid && !pat_mode_done && !seq_abort && own |=>
      tim_pat_valid && $stable(tim_pat_mode));

  a_pat_no_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_pat_valid |-> !tim_cmd_valid);

  // --------------------------------------------------------------------------
  // Step control
  // --------------------------------------------------------------------------
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_done |=> !tim_done);

  a_done_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_done |-> active_q && (tim_pass & ~seq_lanes) == '0);

  a_abort_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort && active_q |=> tim_prb_rxph_en == '0 && tim_prb_txph_en == '0 &&
      !tim_prb_gate_en && !tim_cmd_valid && !tim_pat_valid && !tim_ld && !tim_done);

  a_load_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_ld |-> active_q && (tim_prb_rxph_en & ~seq_lanes) == '0 &&
      (tim_prb_txph_en & ~seq_lanes[DQL-1:0]) == '0);

  // --------------------------------------------------------------------------
  // Sweep results
  // --------------------------------------------------------------------------
  // A sweep waits at its end only for the lane pipelines
  a_end_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_END && !quit_window |-> ##[0:END_WAIT_MAX] end_go || seq_abort || !own);

  a_end_after_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_go |-> settled == '1);

  // The edges keep the passing run's width about the trained phase, so their
  // midpoint rounded down is the phase, unless a phase limit cuts them.
  for (genvar l = 0; l < RXL; l++) begin : g_edges
    wire [ 9:0] width = best_len[10*l+:10];
    wire [12:0] lo = edge_lo[PW*l+:PW];
    wire [12:0] mid = centre[PW*l+:PW];
    wire [12:0] hi = edge_hi[PW*l+:PW];
    wire        result = end_go && lanes[l] && width != '0 &&
        (stage == STG_READ || (stage == STG_FINE && l < DQL));

    a_edges_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        result |-> lo <= mid && mid <= hi && hi <= phase_max);

    a_edges_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        result && lo != '0 && hi != phase_max |->
        int'(hi) - int'(lo) + 1 == int'(width) && int'(mid) - int'(lo) == (int'(width) - 1) / 2);
  end

  a_probes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q && !$past(active_q) |->
      tim_prb_rxph_en == '0 && tim_prb_txph_en == '0 && !tim_prb_gate_en);

endmodule

bind pk_tim pk_tim_chk u_pk_tim_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .own            (own),
    .seq_start      (seq_start),
    .seq_lanes      (seq_lanes),
    .seq_abort      (seq_abort),
    .tim_done       (tim_done),
    .tim_pass       (tim_pass),
    .cfg_settle     (cfg_settle),
    .cfg_rl         (cfg_rl),
    .cfg_wl         (cfg_wl),
    .cfg_cmd_delay  (cfg_cmd_delay),
    .aln_busy       (aln_busy),
    .pat_mode_done  (pat_mode_done),
    .tim_cmd_valid  (tim_cmd_valid),
    .tim_cmd_op     (tim_cmd_op),
    .tim_cmd_ready  (tim_cmd_ready),
    .tim_pat_valid  (tim_pat_valid),
    .tim_pat_mode   (tim_pat_mode),
    .tim_prb_rxph   (tim_prb_rxph),
    .tim_prb_rxph_en(tim_prb_rxph_en),
    .tim_prb_thu_en (tim_prb_thu_en),
    .tim_prb_thl_en (tim_prb_thl_en),
    .tim_prb_txph   (tim_prb_txph),
    .tim_prb_txph_en(tim_prb_txph_en),
    .tim_prb_gate   (tim_prb_gate),
    .tim_prb_gate_en(tim_prb_gate_en),
    .tim_ld         (tim_ld),
    .state          (state),
    .stage          (stage),
    .lanes          (lanes),
    .end_go         (end_go),
    .settled        (settled),
    .phase_max      (phase_max),
    .best_len       (best_len),
    .centre         (centre),
    .edge_lo        (edge_lo),
    .edge_hi        (edge_hi)
);

// ============================================================================
// Lane runs and crossing centre
// ============================================================================
module pk_tim_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic [9:0] cross_lo,
    input logic [9:0] cross_hi,
    input logic [9:0] cross_mid,
    input logic       cross_use
);

  // The crossing centre is rounded inside its run
  a_cross_mid_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      cross_use && !$past(clear) |->
      cross_mid >= $past(cross_lo) && cross_mid <= $past(cross_hi));

endmodule

bind pk_tim_lane pk_tim_lane_chk u_pk_tim_lane_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .cross_lo (cross_lo),
    .cross_hi (cross_hi),
    .cross_mid(cross_mid),
    .cross_use(cross_use)
);
