// ============================================================================
// pk_seq_chk.sv : command path and sequencer assertions
// ============================================================================

module pk_seq_chk (
    input logic        clk,
    input logic        rst_n,

    input logic        dfi_cmd_valid,
    input logic [ 2:0] dfi_cmd_op,
    input logic [31:0] dfi_cmd_addr,
    input logic        dfi_rddata_en,
    input logic        dfi_wrdata_en,
    input logic        dram_cmd_valid,
    input logic [ 2:0] dram_cmd_op,
    input logic [31:0] dram_cmd_addr,
    input logic [ 3:0] cfg_cmd_delay,
    input logic [ 3:0] cfg_wl,
    input logic [15:0] cfg_trefi,
    input logic [15:0] cfg_trfc,
    input logic        upd_bus_own,

    input logic        pat_cmd_valid,
    input logic [ 2:0] pat_cmd_op,
    input logic [31:0] pat_cmd_addr,
    input logic        pat_cmd_ready,
    input logic        thr_cmd_valid,
    input logic [ 2:0] thr_cmd_op,
    input logic [31:0] thr_cmd_addr,
    input logic        thr_cmd_ready,
    input logic        tim_cmd_valid,
    input logic [ 2:0] tim_cmd_op,
    input logic [31:0] tim_cmd_addr,
    input logic        tim_cmd_ready,
    input logic        eye_cmd_valid,
    input logic [ 2:0] eye_cmd_op,
    input logic [31:0] eye_cmd_addr,
    input logic        eye_cmd_ready,
    input logic        dft_cmd_valid,
    input logic [ 2:0] dft_cmd_op,
    input logic [31:0] dft_cmd_addr,
    input logic        dft_cmd_ready,

    input logic        seq_iss_valid,
    input logic [ 2:0] seq_iss_op,
    input logic [31:0] iss_addr,
    input logic        mrw_ready,
    input logic        job_active,
    input logic        ref_en,
    input logic        ctrl_own,
    input logic        eng_live,
    input logic        thr_done,
    input logic        tim_done,
    input logic        eye_done,
    input logic        seq_txpat_req,
    input logic [ 2:0] seq_owner,
    input logic        seq_init_complete,
    input logic [ 3:0] seq_step,
    input logic [17:0] seq_lanes,
    input logic        seq_abort,
    input logic        seq_thr_start,
    input logic        seq_tim_start,
    input logic        seq_eye_start,
    input logic        seq_gap_start,
    input logic        seq_gap_active,
    input logic [15:0] seq_gap_left,
    input logic [17:0] seq_lane_dead,
    input logic [ 7:0] seq_proto_evt,
    input logic        seq_dead_evt
);

`include "pk_defs.vh"

  // --------------------------------------------------------------------------
  // Reference terms
  // --------------------------------------------------------------------------
  localparam int DELAY_MAX = 8;
  localparam int TXPAT_MAX = 19;
  localparam int WARMUP    = 24;
  localparam int WL_MAX    = 8;
  localparam int WRLAT_MAX = DELAY_MAX + WL_MAX - 5;

  logic ctrl_cmd;
  logic ctrl_rd;
  logic ctrl_wr;
  logic slice_own;
  logic violation;
  logic own_ref;
  logic iss_ref;
  int   delay_eff;
  int   txpat_offset;
  int   wrlat;

  assign ctrl_cmd  = dfi_cmd_valid && (dfi_cmd_op != PK_OP_NOP) && (dfi_cmd_op != 3'd7);
  assign ctrl_rd   = ctrl_cmd && (dfi_cmd_op == PK_OP_RD);
  assign ctrl_wr   = ctrl_cmd && (dfi_cmd_op == PK_OP_WR);
  assign slice_own = !seq_init_complete || upd_bus_own || job_active || seq_gap_active;
  assign violation = ctrl_cmd && ctrl_own;
  assign iss_ref   = seq_iss_valid && (seq_iss_op == PK_OP_REF);
  assign own_ref   = iss_ref && !ctrl_cmd;

  assign delay_eff = (cfg_cmd_delay == 0) ? 1 : (cfg_cmd_delay > DELAY_MAX) ? DELAY_MAX :
      int'(cfg_cmd_delay);
  assign txpat_offset = delay_eff + int'(cfg_wl) - 4;
  assign wrlat        = delay_eff + int'(cfg_wl) - 5;

  // Clocks since reset and since any REF
  int warm_q;
  int quiet_q;
  int since_ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q      <= 0;
      quiet_q     <= 0;
      since_ref_q <= 0;
    end else begin
      if (warm_q < WARMUP) warm_q <= warm_q + 1;
      if ($changed(cfg_cmd_delay) || $changed(cfg_wl)) quiet_q <= 0;
      else if (quiet_q < WARMUP) quiet_q <= quiet_q + 1;
      since_ref_q <= iss_ref ? 1 : since_ref_q + 1;
    end
  end

  // Latency terms hold only once reset and the last latency change are
  // further back than the longest line
  wire warm = warm_q >= WARMUP && quiet_q >= WARMUP;

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  a_pat_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pat_cmd_ready |-> pat_cmd_valid);
  a_thr_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) thr_cmd_ready |-> thr_cmd_valid);
  a_tim_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tim_cmd_ready |-> tim_cmd_valid);
  a_eye_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) eye_cmd_ready |-> eye_cmd_valid);
  a_dft_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dft_cmd_ready |-> dft_cmd_valid);

  a_ready_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (thr_cmd_ready |-> seq_owner == PK_OWN_THR) and
      (tim_cmd_ready |-> seq_owner == PK_OWN_TIM) and
      (eye_cmd_ready |-> seq_owner == PK_OWN_EYE) and (dft_cmd_ready |-> seq_owner == PK_OWN_DFT));

  // A ready is the issue of that source's command
  a_ready_issues :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pat_cmd_ready |-> seq_iss_op == pat_cmd_op && iss_addr == pat_cmd_addr) and
      (thr_cmd_ready |-> seq_iss_op == thr_cmd_op && iss_addr == thr_cmd_addr) and
      (tim_cmd_ready |-> seq_iss_op == tim_cmd_op && iss_addr == tim_cmd_addr) and
      (eye_cmd_ready |-> seq_iss_op == eye_cmd_op && iss_addr == eye_cmd_addr) and
      (dft_cmd_ready |-> seq_iss_op == dft_cmd_op && iss_addr == dft_cmd_addr));

  // An offered command stays until taken, unless its step is abandoned
  property p_hold(valid, ready, op, addr);
    @(posedge clk) disable iff (!rst_n)
    valid && !ready && !seq_abort |=>
        (valid && $stable(op) && $stable(addr)) || seq_abort || !$stable(seq_owner);
  endproperty

  a_pat_hold : assert property (p_hold(pat_cmd_valid, pat_cmd_ready, pat_cmd_op, pat_cmd_addr));
  a_thr_hold : assert property (p_hold(thr_cmd_valid, thr_cmd_ready, thr_cmd_op, thr_cmd_addr));
  a_tim_hold : assert property (p_hold(tim_cmd_valid, tim_cmd_ready, tim_cmd_op, tim_cmd_addr));
  a_eye_hold : assert property (p_hold(eye_cmd_valid, eye_cmd_ready, eye_cmd_op, eye_cmd_addr));
  a_dft_hold : assert property (p_hold(dft_cmd_valid, dft_cmd_ready, dft_cmd_op, dft_cmd_addr));

  // --------------------------------------------------------------------------
  // One command a clock, controller first
  // --------------------------------------------------------------------------
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({ctrl_cmd, own_ref, pat_cmd_ready, mrw_ready, thr_cmd_ready, tim_cmd_ready,
                eye_cmd_ready, dft_cmd_ready}));

  a_issue_has_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid == (ctrl_cmd || own_ref || pat_cmd_ready || mrw_ready || thr_cmd_ready ||
                        tim_cmd_ready || eye_cmd_ready || dft_cmd_ready));

  a_controller_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_cmd |-> seq_iss_valid && seq_iss_op == dfi_cmd_op && iss_addr == dfi_cmd_addr);

  a_slice_cmd_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_iss_valid && !ctrl_cmd |-> slice_own);

  a_violation_flag :
  assert property (@(posedge clk) disable iff (!rst_n) violation |=> seq_proto_evt[0]);

  a_flag_violation :
  assert property (@(posedge clk) disable iff (!rst_n) seq_proto_evt[0] |-> $past(violation));

  // A controller command abandons a running engine step unless it ends in
  // that clock
  a_violation_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      violation && eng_live && !thr_done && !tim_done && !eye_done |=> seq_abort);

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort |-> $past(violation));

  a_rddata_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dfi_rddata_en != ctrl_rd) |=> seq_proto_evt[1]);

  a_proto_unused :
  assert property (@(posedge clk) disable iff (!rst_n) seq_proto_evt[7:3] == 5'd0);

  // --------------------------------------------------------------------------
  // Write data tWRLAT after every WR
  // --------------------------------------------------------------------------
  logic [WRLAT_MAX:1] wr_hist_q;
  logic               wr_due;
  logic               wrdata_judged;
  logic               wrdata_miss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_hist_q <= '0;
    else wr_hist_q <= {wr_hist_q[WRLAT_MAX-1:1], ctrl_wr};
  end

  always_comb begin
    wr_due = ctrl_wr;
    for (int k = 1; k <= WRLAT_MAX; k++) begin
      if (wrlat == k) wr_due = wr_hist_q[k];
    end
  end

  assign wrdata_judged = warm && wrlat >= 0 && wrlat <= WRLAT_MAX;
  assign wrdata_miss   = wrdata_judged && (dfi_wrdata_en != wr_due);

  a_wrdata_rule :
  assert property (@(posedge clk) disable iff (!rst_n) wrdata_miss |=> seq_proto_evt[2]);

  a_flag_wrdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(wrdata_judged) && seq_proto_evt[2] |-> $past(wrdata_miss));

  c_wrdata_stray :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_proto_evt[2] && $past(wrdata_judged && dfi_wrdata_en && !wr_due));

  c_wrdata_missing :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_proto_evt[2] && $past(wrdata_judged && !dfi_wrdata_en && wr_due));

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------
  for (genvar d = 1; d <= DELAY_MAX; d++) begin : g_delay
    a_delay_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        warm && delay_eff == d && seq_iss_valid |-> ##d
        dram_cmd_valid && dram_cmd_op == $past(seq_iss_op, d) &&
        dram_cmd_addr == $past(iss_addr, d));

    a_delay_in :
    assert property (@(posedge clk) disable iff (!rst_n)
        warm && delay_eff == d |->
        dram_cmd_valid == $past(seq_iss_valid, d));
  end

  // --------------------------------------------------------------------------
  // WRTR data request
  // --------------------------------------------------------------------------
  for (genvar k = 1; k <= TXPAT_MAX; k++) begin : g_txpat
    a_txpat :
    assert property (@(posedge clk) disable iff (!rst_n)
        warm && txpat_offset == k |->
        seq_txpat_req == $past(seq_iss_valid && seq_iss_op == PK_OP_WRTR, k));
  end

  // --------------------------------------------------------------------------
  // Refresh
  // --------------------------------------------------------------------------
  // A REF that is due goes out at once unless the controller takes the clock
  a_ref_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_en && slice_own && since_ref_q >= int'(cfg_trefi) && !ctrl_cmd |-> iss_ref);

  a_ref_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) own_ref |-> since_ref_q >= int'(cfg_trfc));

  a_init_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_complete |=> seq_init_complete);

  a_slice_ref_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) own_ref |-> ref_en);

  // --------------------------------------------------------------------------
  // Refresh gaps
  // --------------------------------------------------------------------------
  a_gap_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_cmd && dfi_cmd_op == PK_OP_REF && seq_init_complete && !ctrl_own && cfg_trfc > 1 |=>
      seq_gap_start && seq_gap_left == $past(cfg_trfc) - 1);

  a_gap_active :
  assert property (@(posedge clk) disable iff (!rst_n) seq_gap_active == (seq_gap_left != 0));

  a_gap_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gap_left != 0 && !(ctrl_cmd && dfi_cmd_op == PK_OP_REF && seq_init_complete) |=>
      seq_gap_left == $past(seq_gap_left) - 1);

  a_dft_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_owner == PK_OWN_DFT |-> seq_gap_active);

  // --------------------------------------------------------------------------
  // Steps and lanes
  // --------------------------------------------------------------------------
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({seq_thr_start, seq_tim_start, seq_eye_start}));

  a_start_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_thr_start |-> seq_owner == PK_OWN_THR) and
      (seq_tim_start |-> seq_owner == PK_OWN_TIM) and
      (seq_eye_start |-> seq_owner == PK_OWN_EYE));

  a_start_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_thr_start || seq_tim_start |->
      seq_lanes != 0 && (seq_lanes & seq_lane_dead) == 0 &&
      (seq_step != PK_STEP_WRPH || seq_lanes[17:16] == 2'b00));

  a_dead_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_lane_dead & ~$past(seq_lane_dead)) != 0 |-> seq_dead_evt);

  a_dead_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(seq_lane_dead) & ~seq_lane_dead) != 0 |->
      $past(seq_step) == PK_STEP_IDLE && seq_step == PK_STEP_MRINIT);

endmodule

bind pk_seq pk_seq_chk u_pk_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dfi_cmd_valid    (dfi_cmd_valid),
    .dfi_cmd_op       (dfi_cmd_op),
    .dfi_cmd_addr     (dfi_cmd_addr),
    .dfi_rddata_en    (dfi_rddata_en),
    .dfi_wrdata_en    (dfi_wrdata_en),
    .dram_cmd_valid   (dram_cmd_valid),
    .dram_cmd_op      (dram_cmd_op),
    .dram_cmd_addr    (dram_cmd_addr),
    .cfg_cmd_delay    (cfg_cmd_delay),
    .cfg_wl           (cfg_wl),
    .cfg_trefi        (cfg_trefi),
    .cfg_trfc         (cfg_trfc),
    .upd_bus_own      (upd_bus_own),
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
    .seq_iss_valid    (seq_iss_valid),
    .seq_iss_op       (seq_iss_op),
    .iss_addr         (u_cmd.iss_addr),
    .mrw_ready        (mrw_ready),
    .job_active       (job_active),
    .ref_en           (ref_en),
    .ctrl_own      (ctrl_own),
    .eng_live         (eng_live),
    .thr_done         (thr_done),
    .tim_done         (tim_done),
    .eye_done         (eye_done),
    .seq_txpat_req    (seq_txpat_req),
    .seq_owner        (seq_owner),
    .seq_init_complete(seq_init_complete),
    .seq_step         (seq_step),
    .seq_lanes        (seq_lanes),
    .seq_abort        (seq_abort),
    .seq_thr_start    (seq_thr_start),
    .seq_tim_start    (seq_tim_start),
    .seq_eye_start    (seq_eye_start),
    .seq_gap_start    (seq_gap_start),
    .seq_gap_active   (seq_gap_active),
    .seq_gap_left     (seq_gap_left),
    .seq_lane_dead    (seq_lane_dead),
    .seq_proto_evt    (seq_proto_evt),
    .seq_dead_evt     (seq_dead_evt)
);
