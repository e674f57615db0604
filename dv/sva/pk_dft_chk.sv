// ============================================================================
// pk_dft_chk.sv : drift tracker assertions
// ============================================================================

module pk_dft_chk (
    input logic         clk,
    input logic         rst_n,

    input logic         own,
    input logic         seq_gap_active,
    input logic [ 15:0] seq_gap_left,
    input logic         seq_abort,
    input logic [ 17:0] seq_lane_dead,
    input logic         dft_gap_done,
    input logic [  3:0] cfg_settle,
    input logic [  3:0] cfg_cmd_delay,
    input logic [  4:0] cfg_rl,
    input logic [  3:0] cfg_wl,
    input logic [ 17:0] aln_busy,

    input logic         dft_cmd_valid,
    input logic [  2:0] dft_cmd_op,
    input logic [ 31:0] dft_cmd_addr,
    input logic         dft_cmd_ready,
    input logic         dft_pat_valid,
    input logic         pat_mode_done,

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
    input logic [ 17:0] dft_rollback,

    input logic         upd_retrain_go,
    input logic         gap_clear,
    input logic         held,
    input logic [  4:0] q_count,

    input logic         cfg_trk_en,
    input logic         retune,
    input logic         revote,
    input logic         forget,
    input logic         post,
    input logic         drop,
    input logic         verify_go,
    input logic         verify_on,
    input logic         set_plus,
    input logic         decide,
    input logic         emergency
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Reference terms
  // --------------------------------------------------------------------------
  // Last clock in which a change may be decided. A controller read issued
  // when the gap ends is sampled from CMD_DELAY + RL - 1 clocks on (a lane
  // may run a symbol early), and a write leaves the TX register
  // CMD_DELAY + WL - 1 clocks on.
  int pin_min;
  int release_min;
  assign pin_min = int'(cfg_cmd_delay) - 1 + ((cfg_rl < {1'b0, cfg_wl}) ? int'(cfg_rl) : int'(cfg_wl));
  assign release_min = (int'(cfg_settle) + 2 - pin_min > 3) ? int'(cfg_settle) + 2 - pin_min : 3;

  logic [17:0] rx_en;
  logic        any_en;
  logic        any_we;
  logic        quit;

  assign rx_en  = dft_prb_rxph_en | dft_prb_thu_en | dft_prb_thl_en | {2'b00, dft_prb_txph_en};
  assign any_en = rx_en != 18'd0;
  assign any_we = (dft_sh_we_rxph | dft_sh_we_thu | dft_sh_we_thl |
                   {2'b00, dft_sh_we_txph}) != 18'd0;
  assign quit   = seq_abort || !own;

  // --------------------------------------------------------------------------
  // Command and pattern handshakes
  // --------------------------------------------------------------------------
  a_cmd_hold: assert property (
      dft_cmd_valid && !dft_cmd_ready && !quit |=>
      (dft_cmd_valid && $stable(dft_cmd_op) && $stable(dft_cmd_addr)) || quit
  );

  // A command may still be offered in the clock in which the bus is taken
  // away, where the sequencer takes none, but never from the hand-back on
  a_cmd_own: assert property (dft_cmd_valid |-> !dft_gap_done && $past(own && !dft_gap_done));

  a_cmd_op: assert property (
      dft_cmd_valid |-> (dft_cmd_op == PK_OP_RDTR) || (dft_cmd_op == PK_OP_WRTR)
  );

  a_pat_hold: assert property (
      dft_pat_valid && !pat_mode_done && !quit |=> dft_pat_valid || quit
  );

  a_pat_drop: assert property (dft_pat_valid && pat_mode_done |=> !dft_pat_valid);

  // --------------------------------------------------------------------------
  // Probes move only on idle lanes
  // --------------------------------------------------------------------------
  // A probe may be dropped on a busy lane only when the gap is abandoned,
  // which happens only if the controller breaks the bus rules.
  genvar l;
  generate
    for (l = 0; l < PK_RX_LANES; l = l + 1) begin : g_rx
      logic [2:0]  en_d;
      logic [26:0] value_d;
      logic        busy_d;
      logic        quit_d;
      logic        moved;

      always_ff @(posedge clk) begin
        en_d    <= {dft_prb_rxph_en[l], dft_prb_thu_en[l], dft_prb_thl_en[l]};
        value_d <= {dft_prb_rxph[13*l+:13], dft_prb_thu[7*l+:7], dft_prb_thl[7*l+:7]};
        busy_d  <= aln_busy[l];
        quit_d  <= quit;
      end

      assign moved = (en_d != {dft_prb_rxph_en[l], dft_prb_thu_en[l], dft_prb_thl_en[l]}) ||
          (dft_prb_rxph_en[l] && (value_d[26:14] != dft_prb_rxph[13*l+:13])) ||
          (dft_prb_thu_en[l] && (value_d[13:7] != dft_prb_thu[7*l+:7])) ||
          (dft_prb_thl_en[l] && (value_d[6:0] != dft_prb_thl[7*l+:7]));

      a_probe_idle: assert property (moved |-> !busy_d || quit_d);

      a_rollback_idle: assert property (dft_rollback[l] |-> !aln_busy[l]);

      a_step_alive: assert property (
          dft_sh_we_rxph[l] || dft_sh_we_thu[l] || dft_sh_we_thl[l] |-> !seq_lane_dead[l]
      );

      a_step_range: assert property (
          dft_sh_we_rxph[l] |-> dft_sh_rxph[13*l+:13] <= PK_RXPH_MAX
      );

      a_probe_range: assert property (
          dft_prb_rxph_en[l] |-> dft_prb_rxph[13*l+:13] <= PK_RXPH_MAX
      );
    end

    for (l = 0; l < PK_DQ_LANES; l = l + 1) begin : g_tx
      logic       en_d;
      logic [9:0] value_d;
      logic       busy_d;
      logic       quit_d;
      logic       moved;

      always_ff @(posedge clk) begin
        en_d    <= dft_prb_txph_en[l];
        value_d <= dft_prb_txph[10*l+:10];
        busy_d  <= aln_busy[l];
        quit_d  <= quit;
      end

      assign moved = (en_d != dft_prb_txph_en[l]) ||
          (dft_prb_txph_en[l] && (value_d != dft_prb_txph[10*l+:10]));

      a_probe_idle: assert property (moved |-> !busy_d || quit_d);

      a_step_alive: assert property (dft_sh_we_txph[l] |-> !seq_lane_dead[l]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Gap discipline
  // --------------------------------------------------------------------------
  // Shadow steps are posted only in the clock that ends the gap
  a_step_at_end: assert property (any_we |-> dft_gap_done);

  // Probes and rollbacks only while the tracker owns the gap
  a_probe_own: assert property (any_en |-> own || seq_abort);

  a_rollback_own: assert property (dft_rollback != 18'd0 |-> own);

  // Every change is decided early enough for the controller's first command
  a_probe_release: assert property (any_en |-> int'(seq_gap_left) >= release_min);

  a_rollback_release: assert property (
      dft_rollback != 18'd0 |-> int'(seq_gap_left) >= release_min
  );

  // The gap is handed back with probes released and every burst of its own
  // framed. A gap skipped with tracking disabled may see the controller's
  // last reads still draining.
  logic issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= 1'b0;
    end else if (dft_gap_done || quit) begin
      issued <= 1'b0;
    end else if (dft_cmd_valid && dft_cmd_ready) begin
      issued <= 1'b1;
    end
  end

  a_done_clean: assert property (dft_gap_done |-> !any_en && (q_count == 5'd0));

  a_done_framed: assert property (dft_gap_done && issued |-> aln_busy == 18'd0);

  a_done_own: assert property (dft_gap_done |-> own && seq_gap_active);

  // The tracker hands the gap back by its last clock, before the sequencer
  // takes it away
  a_no_overrun: assert property (own |-> seq_gap_left >= 16'd2 || dft_gap_done);

  // A pair starts only when it fits the gap, so the gap is never abandoned
  // from its first probe write up to the clock after its decide strobe,
  // when the lanes decide the lower threshold
  logic pair_open;
  logic decided;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open <= 1'b0;
      decided   <= 1'b0;
    end else begin
      decided <= decide;
      if (quit || !seq_gap_active || dft_gap_done || decided) begin
        pair_open <= 1'b0;
      end else if (set_plus) begin
        pair_open <= 1'b1;
      end
    end
  end

  a_pair_fits: assert property (set_plus || pair_open |-> !emergency);

  // --------------------------------------------------------------------------
  // Retrain
  // --------------------------------------------------------------------------
  // From a retrain grant up to the next tracked gap nothing is posted, and
  // that gap starts with no step held
  logic retrained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrained <= 1'b0;
    end else if (upd_retrain_go) begin
      retrained <= 1'b1;
    end else if (gap_clear) begin
      retrained <= 1'b0;
    end
  end

  a_retrain_no_step: assert property (retrained |-> !any_we);

  a_retrain_held: assert property (retrained && gap_clear |-> !held);

  // --------------------------------------------------------------------------
  // TRACK changes
  // --------------------------------------------------------------------------
  // From the clock after the lanes take a new D_MARGIN, D_FLOOR or RANGE up
  // to the next tracked gap, nothing is posted, the sequencer's revote is
  // high, and that gap starts with no step held. Steps
  // held by a gap that ended in the clock of the change are dropped in the
  // next clock, which may be the next gap's first.
  logic retuned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retuned <= 1'b0;
    end else if (retune) begin
      retuned <= 1'b1;
    end else if (gap_clear) begin
      retuned <= 1'b0;
    end
  end

  a_retune_no_post: assert property (retuned |-> !post);

  a_retune_revote: assert property (retuned |-> revote);

  a_retune_held: assert property (retuned && gap_clear |-> !held || drop);

  // From the clock after ENABLE falls up to the next tracked gap, nothing is
  // posted or verified, and the lanes keep nothing
  logic disabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled <= 1'b0;
    end else if (!cfg_trk_en) begin
      disabled <= 1'b1;
    end else if (gap_clear) begin
      disabled <= 1'b0;
    end
  end

  a_disable_no_post: assert property (disabled |-> !post);

  a_disable_no_verify: assert property (disabled |-> !(verify_go && verify_on));

  a_disable_forget: assert property (disabled |-> forget);

  a_disable_held: assert property (disabled && gap_clear |-> !held || drop);

endmodule

bind pk_dft pk_dft_chk u_pk_dft_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .own            (own),
    .seq_gap_active (seq_gap_active),
    .seq_gap_left   (seq_gap_left),
    .seq_abort      (seq_abort),
    .seq_lane_dead  (seq_lane_dead),
    .dft_gap_done   (dft_gap_done),
    .cfg_settle     (cfg_settle),
    .cfg_cmd_delay  (cfg_cmd_delay),
    .cfg_rl         (cfg_rl),
    .cfg_wl         (cfg_wl),
    .aln_busy       (aln_busy),
    .dft_cmd_valid  (dft_cmd_valid),
    .dft_cmd_op     (dft_cmd_op),
    .dft_cmd_addr   (dft_cmd_addr),
    .dft_cmd_ready  (dft_cmd_ready),
    .dft_pat_valid  (dft_pat_valid),
    .pat_mode_done  (pat_mode_done),
    .dft_prb_rxph   (dft_prb_rxph),
    .dft_prb_rxph_en(dft_prb_rxph_en),
    .dft_prb_thu    (dft_prb_thu),
    .dft_prb_thu_en (dft_prb_thu_en),
    .dft_prb_thl    (dft_prb_thl),
    .dft_prb_thl_en (dft_prb_thl_en),
    .dft_prb_txph   (dft_prb_txph),
    .dft_prb_txph_en(dft_prb_txph_en),
    .dft_sh_we_rxph (dft_sh_we_rxph),
    .dft_sh_we_thu  (dft_sh_we_thu),
    .dft_sh_we_thl  (dft_sh_we_thl),
    .dft_sh_we_txph (dft_sh_we_txph),
    .dft_sh_rxph    (dft_sh_rxph),
    .dft_rollback   (dft_rollback),
    .upd_retrain_go (upd_retrain_go),
    .gap_clear      (gap_clear),
    .held           (u_ctl.u_gap.held_q),
    .q_count        (u_ctl.u_tag.q_count_q),
    .cfg_trk_en     (cfg_trk_en),
    .retune         (retune_q),
    .revote         (revote),
    .forget         (forget),
    .post           (post),
    .drop           (drop),
    .verify_go      (verify_go),
    .verify_on      (verify_on),
    .set_plus       (set_plus),
    .decide         (decide),
    .emergency      (u_ctl.u_gap.emergency)
);

// ============================================================================
// Probe codes of one lane
// ============================================================================
// A probe value past the end of its range would wrap when it is cut to the
// port width, so the full value is checked before the cut.
module pk_dft_lane_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [12:0] prb_value,
    input logic        prb_en_thu,
    input logic        prb_en_thl,
    input logic        prb_en_txph,
    input logic        lo_on,
    input logic        gap_clear,
    input logic        forget,
    input logic        relearn,
    input logic        ref_hold,
    input logic [ 2:0] mode,
    input logic        by_ref,
    input logic        fresh,
    input logic        held,
    input logic [ 1:0] vote,
    input logic [ 2:0] lo_mode,
    input logic        lo_by_ref,
    input logic        lo_fresh,
    input logic        lo_held,
    input logic [ 1:0] lo_vote,
    input logic [ 8:0] both,
    input logic [ 8:0] lo_both,
    input logic [ 8:0] ref_sel,
    input logic [ 8:0] ref_lo,
    input logic        ref_load,
    input logic        seek_load,
    input logic        first_side,
    input logic [ 8:0] d_both,
    input logic [ 1:0] d_par,
    input logic [ 3:0] seek,
    input logic [ 1:0] hi_step,
    input logic [ 1:0] lo_step,
    input logic        vote_up,
    input logic        vote_down,
    input logic        lo_vote_up,
    input logic        lo_vote_down,
    input logic [ 3:0] pend,
    input logic [15:0] acc,
    input logic [ 3:0] ref_ok,
    input logic [35:0] refs,
    input logic [ 7:0] base_rx,
    input logic [ 7:0] base_tx,
    input logic        dead,
    input logic [ 3:0] clamp_state,
    input logic [ 3:0] limit_state,
    input logic        clamp,
    input logic        limit
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The lower threshold of a threshold pair takes its own value, formed at
  // the DAC width, so prb_value counts for it only outside a pair.
  a_probe_dac: assert property (prb_en_thu || (prb_en_thl && !lo_on) |-> prb_value <= PK_DAC_MAX);

  a_probe_txph: assert property (prb_en_txph |-> prb_value <= PK_TXPH_MAX);

  // A retrain or a clear ENABLE leaves no step pending for the next gap,
  // and clears the votes and baselines. Only a retrain clears the
  // references, and it also ends a seek, so the first one-sided sum after it
  // is taken at D.
  a_forget_pend: assert property (forget && gap_clear |-> pend == 4'd0);

  a_forget_clear: assert property (
      forget |=> (acc == 16'd0) && (base_rx == 8'd0) && (base_tx == 8'd0)
  );

  a_relearn_clear: assert property (relearn |=> ref_ok == 4'd0);

  a_relearn_seek: assert property (relearn |=> seek == 4'd0);

  // No reference is taken from a gap that may mix two values of D
  a_ref_hold: assert property (ref_hold && !relearn |=> $stable(ref_ok) && $stable(refs));

  // A one-sided sum with no reference to meet casts no vote
  a_first_side: assert property (
      (mode == PK_DFT_MODE_EDGE_LO || mode == PK_DFT_MODE_EDGE_HI) && !by_ref |-> vote == 2'b00);

  a_lo_first_side: assert property (
      (lo_mode == PK_DFT_MODE_EDGE_LO || lo_mode == PK_DFT_MODE_EDGE_HI) && !lo_by_ref
      |-> lo_vote == 2'b00);

  // Nor does a one-sided sum that still averages into a new reference
  a_fresh_side: assert property (
      (mode == PK_DFT_MODE_EDGE_LO || mode == PK_DFT_MODE_EDGE_HI) && fresh |-> vote == 2'b00);

  a_lo_fresh_side: assert property (
      (lo_mode == PK_DFT_MODE_EDGE_LO || lo_mode == PK_DFT_MODE_EDGE_HI) && lo_fresh
      |-> lo_vote == 2'b00);

  // A setting closer than D_FLOOR to an end is probed on its inward side and
  // never voted toward that end
  a_floor_top: assert property (held && mode == PK_DFT_MODE_EDGE_LO |-> !vote[1]);

  a_floor_bottom: assert property (held && mode == PK_DFT_MODE_EDGE_HI |-> !vote[0]);

  a_lo_floor_top: assert property (lo_held && lo_mode == PK_DFT_MODE_EDGE_LO |-> !lo_vote[1]);

  a_lo_floor_bottom: assert property (lo_held && lo_mode == PK_DFT_MODE_EDGE_HI |-> !lo_vote[0]);

  // A reference taken from a one-sided sum exceeds twice the dead band, so
  // a later sum can vote away from the rail against it. A smaller first sum
  // drops the reference of its parameter and starts or continues the seek.
  a_side_ref: assert property (ref_load && first_side |-> d_both > 9'd2);

  a_seek_small: assert property (seek_load |-> first_side && d_both <= 9'd2);

  a_seek_set: assert property (
      seek_load && !relearn |=> seek[$past(d_par)] && !ref_ok[$past(d_par)]);

  a_seek_ref: assert property ((seek & ref_ok) == 4'd0);

  // No reference is zero, and a one-sided sum of no errors votes away from
  // the rail against any reference that has taken its first sums, so every
  // reference can move its setting both ways
  a_ref_nonzero: assert property (
      !(ref_ok[0] && refs[8:0] == 9'd0) && !(ref_ok[1] && refs[17:9] == 9'd0) &&
      !(ref_ok[2] && refs[26:18] == 9'd0) && !(ref_ok[3] && refs[35:27] == 9'd0));

  a_zero_below: assert property (
      mode == PK_DFT_MODE_EDGE_LO && by_ref && !fresh && both == 9'd0 && ref_sel != 9'd0
      |-> vote[0]);

  a_zero_above: assert property (
      mode == PK_DFT_MODE_EDGE_HI && by_ref && !fresh && both == 9'd0 && ref_sel != 9'd0
      |-> vote[1]);

  a_lo_zero_below: assert property (
      lo_mode == PK_DFT_MODE_EDGE_LO && lo_by_ref && !lo_fresh && lo_both == 9'd0 &&
      ref_lo != 9'd0
      |-> lo_vote[0]);

  a_lo_zero_above: assert property (
      lo_mode == PK_DFT_MODE_EDGE_HI && lo_by_ref && !lo_fresh && lo_both == 9'd0 &&
      ref_lo != 9'd0
      |-> lo_vote[1]);

  // A step only in the direction of the vote that reached the level
  a_step_vote_up: assert property (hi_step[1] |-> $past(vote_up));

  a_step_vote_down: assert property (hi_step[0] |-> $past(vote_down));

  a_lo_step_vote_up: assert property (lo_step[1] |-> $past(lo_vote_up));

  a_lo_step_vote_down: assert property (lo_step[0] |-> $past(lo_vote_down));

  // Status flags follow the lane's state and dead mask by one clock
  a_clamp_flag: assert property (clamp == $past((clamp_state != 4'd0) && !dead));

  a_limit_flag: assert property (limit == $past((limit_state != 4'd0) && !dead));

endmodule

bind pk_dft_lane pk_dft_lane_chk u_pk_dft_lane_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .prb_value  (prb_value),
    .prb_en_thu (prb_en_thu),
    .prb_en_thl (prb_en_thl),
    .prb_en_txph(prb_en_txph),
    .lo_on      (lo_on_q),
    .gap_clear  (gap_clear),
    .forget      (forget),
    .relearn     (relearn),
    .ref_hold    (ref_hold),
    .mode        (mode_q),
    .by_ref      (by_ref_q),
    .fresh       (by_ref_q && !side_ok_q),
    .held        (held_q),
    .vote        (vote),
    .lo_mode     (lo_mode_q),
    .lo_by_ref   (lo_by_ref_q),
    .lo_fresh    (lo_by_ref_q && !lo_side_ok_q),
    .lo_held     (lo_held_q),
    .lo_vote     (lo_vote),
    .both        (both_sum),
    .lo_both     (lo_both_sum),
    .ref_sel     (ref_sel),
    .ref_lo      (ref_lo),
    .ref_load    (ref_load),
    .seek_load   (seek_load),
    .first_side  (first_side),
    .d_both      (d_both),
    .d_par       (d_par),
    .seek        (seek_q),
    .hi_step     (hi_step_q[5:4]),
    .lo_step     (lo_step_q[5:4]),
    .vote_up     (vote_up_q),
    .vote_down   (vote_down_q),
    .lo_vote_up  (lo_vote_up_q),
    .lo_vote_down(lo_vote_down_q),
    .pend       (pend_q),
    .acc        (acc_q),
    .ref_ok     (ref_ok_q),
    .refs       (ref_q),
    .base_rx    (base_rx_q),
    .base_tx    (base_tx_q),
    .dead       (dead),
    .clamp_state(clamp_q),
    .limit_state(limit_q),
    .clamp      (clamp),
    .limit      (limit)
);

// ============================================================================
// Probe points of one parameter
// ============================================================================
// The lower threshold's points are formed at the DAC width, so a pair
// that reached past either end of the range would wrap there unseen. The
// stages are checked once their inputs have held for four clocks, because
// the sequencer never uses them earlier.
module pk_dft_point_chk #(
    parameter integer VW        = 13,
    parameter integer FIXED_MAX = 0,
    parameter integer DW        = 14
) (
    input logic          clk,
    input logic          rst_n,
    input logic [   7:0] cfg_trk_margin,
    input logic [   3:0] cfg_trk_floor,
    input logic [   1:0] sel,
    input logic [VW-1:0] value_sel,
    input logic [VW-1:0] low_sel,
    input logic [VW-1:0] high_sel,
    input logic          has_sel,
    input logic          ref_ok,
    input logic [VW-1:0] ref_dist,
    input logic [DW-1:0] dist_s2,
    input logic [   2:0] mode_d,
    input logic          by_ref_d,
    input logic [VW-1:0] value_s1,
    input logic [VW-1:0] plus_s3,
    input logic [VW-1:0] minus_s3,
    input logic [VW-1:0] plus_d,
    input logic [VW-1:0] minus_d,
    input logic          floor_s4
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Clocks since the inputs last changed
  localparam integer IW = 16 + 4 * VW;

  logic [IW-1:0] inputs;
  logic [IW-1:0] inputs_q;
  logic [   2:0] held_q;

  assign inputs = {
    cfg_trk_margin, cfg_trk_floor, has_sel, sel, value_sel, low_sel, high_sel, ref_ok, ref_dist
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inputs_q <= '0;
      held_q   <= '0;
    end else begin
      inputs_q <= inputs;
      if (inputs != inputs_q) held_q <= '0;
      else if (held_q != 3'd7) held_q <= held_q + 3'd1;
    end
  end

  wire settled = held_q >= 3'd4;

  // --------------------------------------------------------------------------
  // Probe distance
  // --------------------------------------------------------------------------
  // The terms below are formed from the inputs of this clock, which must
  // also match those of the clock before
  wire steady = settled && (inputs == inputs_q);

  int range_end;
  int value;
  int low;
  int high;
  int margin;
  int half;
  int span;
  int reach;
  bit cut_hi;
  bit cut_lo;

  always_comb begin
    if (FIXED_MAX != 0) range_end = FIXED_MAX;
    else if (sel == 2'd1 || sel == 2'd2) range_end = PK_DAC_MAX;
    else if (sel == 2'd3) range_end = PK_TXPH_MAX;
    else range_end = PK_RXPH_MAX;

    value  = int'(value_sel);
    low    = int'(low_sel);
    high   = int'(high_sel);
    margin = int'(cfg_trk_margin);
    half   = (high - low) >>> 1;
    cut_hi = high == range_end;
    cut_lo = low == 0;
    span   = cut_hi ? value - low : high - value;
    reach  = ((cut_hi != cut_lo) && (span > half)) ? span + margin : half + margin;
  end

  // An edge on its range end is where the training sweep stopped. D then
  // reaches D_MARGIN past the other edge from the live value, or half the
  // width past the live value where that is further.
  a_dist_rule: assert property (
    steady && has_sel && high >= low && !(cut_hi != cut_lo && ref_ok)
    |-> int'(dist_s2) == reach);

  // With one edge cut and a reference held, D is the reference's distance
  a_dist_ref: assert property (
    steady && has_sel && high >= low && cut_hi != cut_lo && ref_ok
    |-> dist_s2 == {{(DW - VW) {1'b0}}, ref_dist});

  // A one-sided sum that becomes the reference is taken at least D_MARGIN
  // outside the uncut edge, in the error slope
  a_first_side_cut_hi: assert property (
    steady && cut_hi && !cut_lo && value >= low && mode_d == PK_DFT_MODE_EDGE_LO && !by_ref_d
    |-> int'(plus_d) <= low - margin);

  a_first_side_cut_lo: assert property (
    steady && cut_lo && !cut_hi && value <= high && mode_d == PK_DFT_MODE_EDGE_HI && !by_ref_d
    |-> int'(minus_d) >= high + margin);

  // A setting on its range end is flagged at the limit unless D_FLOOR is
  // zero, and only its inward side is probed
  wire at_end = steady && (mode_d != PK_DFT_MODE_NONE) && (cfg_trk_floor != 4'd0) &&
      (value == 0 || value == range_end);

  a_limit_at_end: assert property (at_end |=> floor_s4);

  a_inward_at_end: assert property (
    at_end |-> mode_d == PK_DFT_MODE_LIMIT ||
               mode_d == ((value == 0) ? PK_DFT_MODE_EDGE_HI : PK_DFT_MODE_EDGE_LO));

  a_pair_plus_above: assert property (
    settled && mode_d == PK_DFT_MODE_PAIR |-> plus_s3 > value_s1);

  a_pair_minus_below: assert property (
    settled && mode_d == PK_DFT_MODE_PAIR |-> minus_s3 < value_s1);

  // Both one-sided points lie on the open side, where a point at a
  // reference's D that did not fit would have wrapped
  a_edge_lo_below: assert property (
    settled && mode_d == PK_DFT_MODE_EDGE_LO |-> plus_d == minus_d && minus_d < value_s1);

  a_edge_hi_above: assert property (
    settled && mode_d == PK_DFT_MODE_EDGE_HI |-> plus_d == minus_d && plus_d > value_s1);

endmodule

bind pk_dft_point pk_dft_point_chk #(
    .VW       (VW),
    .FIXED_MAX(FIXED_MAX),
    .DW       (DW)
) u_pk_dft_point_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_trk_margin(cfg_trk_margin),
    .cfg_trk_floor (cfg_trk_floor),
    .sel           (sel),
    .value_sel     (value_sel),
    .low_sel       (low_sel),
    .high_sel      (high_sel),
    .has_sel       (has_sel),
    .ref_ok        (ref_ok),
    .ref_dist      (ref_dist),
    .dist_s2       (dist_s2),
    .mode_d        (mode_d),
    .by_ref_d      (by_ref_d),
    .value_s1      (value_s1),
    .plus_s3       (plus_s3),
    .minus_s3      (minus_s3),
    .plus_d        (plus_d),
    .minus_d       (minus_d),
    .floor_s4      (floor_s4)
);

// ============================================================================
// Queue of burst tags
// ============================================================================
// Every RDTR of the tracker pushes one tag and its result pops it. The
// queue never holds more than its 16 entries.
module pk_dft_tag_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       take_rd,
    input logic       pat_res_valid,
    input logic [4:0] q_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_tag_bound: assert property (q_count <= 5'd16);

  a_tag_room: assert property (take_rd && q_count == 5'd16 |-> pat_res_valid);

endmodule

bind pk_dft_tag pk_dft_tag_chk u_pk_dft_tag_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .take_rd      (take_rd),
    .pat_res_valid(pat_res_valid),
    .q_count      (q_count_q)
);
