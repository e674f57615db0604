// ============================================================================
// pk_thr_chk.sv : threshold calibration assertions
// ============================================================================

module pk_thr_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         own,
    input logic         seq_start,
    input logic [  3:0] seq_step,
    input logic [ 17:0] seq_lanes,
    input logic         seq_abort,
    input logic         thr_done,
    input logic [ 17:0] thr_pass,
    input logic [ 17:0] aln_busy,
    input logic         pat_mode_done,
    input logic         thr_cmd_valid,
    input logic         thr_cmd_ready,
    input logic         thr_pat_valid,
    input logic [ 17:0] thr_prb_rxph_en,
    input logic [125:0] thr_prb_thu,
    input logic [ 17:0] thr_prb_thu_en,
    input logic [125:0] thr_prb_thl,
    input logic [ 17:0] thr_prb_thl_en,
    input logic [ 15:0] thr_prb_txph_en,
    input logic         thr_ld,
    input logic         thr_term_force
);

`include "pk_defs.vh"

  localparam int RXL = PK_RX_LANES;

  // A step runs from an owned start to its done, an abort or loss of ownership
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else if (seq_abort || !own || thr_done) active_q <= 1'b0;
    else if (seq_start) active_q <= 1'b1;
  end

  // Values of the previous clock
  logic         abort_q;
  logic         own_q;
  logic [ 17:0] busy_q;
  logic [125:0] thu_q;
  logic [125:0] thl_q;
  logic [ 17:0] thu_en_q;
  logic [ 17:0] thl_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q  <= 1'b0;
      own_q    <= 1'b0;
      busy_q   <= '0;
      thu_q    <= '0;
      thl_q    <= '0;
      thu_en_q <= '0;
      thl_en_q <= '0;
    end else begin
      abort_q  <= seq_abort;
      own_q    <= own;
      busy_q   <= aln_busy;
      thu_q    <= thr_prb_thu;
      thl_q    <= thr_prb_thl;
      thu_en_q <= thr_prb_thu_en;
      thl_en_q <= thr_prb_thl_en;
    end
  end

  wire quit_window = seq_abort || abort_q || !own || !own_q;

  // --------------------------------------------------------------------------
  // Probes of busy lanes
  // --------------------------------------------------------------------------
  // A probe counts as changed when its enable changes or its value changes
  // while enabled before or after.
  for (genvar l = 0; l < RXL; l++) begin : g_lane
    wire up_changed = (thr_prb_thu_en[l] != thu_en_q[l]) ||
        ((thr_prb_thu_en[l] || thu_en_q[l]) && thr_prb_thu[l*7+:7] != thu_q[l*7+:7]);
    wire lo_changed = (thr_prb_thl_en[l] != thl_en_q[l]) ||
        ((thr_prb_thl_en[l] || thl_en_q[l]) && thr_prb_thl[l*7+:7] != thl_q[l*7+:7]);

    a_probe_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        (up_changed || lo_changed) && !quit_window |-> !busy_q[l] && !aln_busy[l]);
  end

  // Thresholds only, and only on the lanes of the step
  a_probe_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_prb_rxph_en == '0 && thr_prb_txph_en == '0);

  a_probe_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> ((thr_prb_thu_en | thr_prb_thl_en) & ~seq_lanes) == '0);

  a_abort_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_abort |=> thr_prb_thu_en == '0 && thr_prb_thl_en == '0 && !thr_cmd_valid &&
                   !thr_pat_valid && !thr_term_force);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q && !seq_start && !$past(active_q) |->
      thr_prb_thu_en == '0 && thr_prb_thl_en == '0 && !thr_cmd_valid && !thr_pat_valid);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_cmd_valid && !thr_cmd_ready && !seq_abort && own |=>
      thr_cmd_valid || seq_abort || !own);

  a_pat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_pat_valid && !pat_mode_done && !seq_abort && own |=> thr_pat_valid);

  a_pat_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_pat_valid && pat_mode_done |=> !thr_pat_valid);

  a_cmd_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_cmd_valid || thr_pat_valid |-> active_q);

  // --------------------------------------------------------------------------
  // Offset step
  // --------------------------------------------------------------------------
  a_term_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_term_force |-> !thr_cmd_valid && !thr_pat_valid);

  a_term_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_term_force |-> active_q && seq_step == PK_STEP_OFFSET);

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------
  a_done_active :
  assert property (@(posedge clk) disable iff (!rst_n) thr_done |-> active_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) thr_done |=> !thr_done);

  a_pass_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_done |-> (thr_pass & ~seq_lanes) == '0);

  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_ld |-> $stable(thr_prb_thu) && $stable(thr_prb_thl) && $stable(thr_prb_thu_en) &&
                 $stable(thr_prb_thl_en) && active_q);

  a_load_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_ld |-> thr_prb_thu_en == thr_prb_thl_en && (thr_prb_thu_en & ~seq_lanes) == '0);

endmodule

bind pk_thr pk_thr_chk u_pk_thr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .own            (own),
    .seq_start      (seq_start),
    .seq_step       (seq_step),
    .seq_lanes      (seq_lanes),
    .seq_abort      (seq_abort),
    .thr_done       (thr_done),
    .thr_pass       (thr_pass),
    .aln_busy       (aln_busy),
    .pat_mode_done  (pat_mode_done),
    .thr_cmd_valid  (thr_cmd_valid),
    .thr_cmd_ready  (thr_cmd_ready),
    .thr_pat_valid  (thr_pat_valid),
    .thr_prb_rxph_en(thr_prb_rxph_en),
    .thr_prb_thu    (thr_prb_thu),
    .thr_prb_thu_en (thr_prb_thu_en),
    .thr_prb_thl    (thr_prb_thl),
    .thr_prb_thl_en (thr_prb_thl_en),
    .thr_prb_txph_en(thr_prb_txph_en),
    .thr_ld         (thr_ld),
    .thr_term_force (thr_term_force)
);
