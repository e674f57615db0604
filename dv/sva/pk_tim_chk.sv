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
    input logic         tim_ld
);

`include "pk_defs.vh"

  localparam int RXL = PK_RX_LANES;
  localparam int DQL = PK_DQ_LANES;
  localparam int PW = PK_RXPH_W;
  localparam int TW = PK_TXPH_W;
  // Kept equal to the margin of the unit
  localparam int SETTLE_MARGIN = 3;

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
    .tim_ld         (tim_ld)
);
