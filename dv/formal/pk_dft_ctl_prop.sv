// ============================================================================
// pk_dft_ctl_prop.sv : formal wrapper of the tracker gap sequencer
// ============================================================================

module pk_dft_ctl_prop (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input logic [15:0] cfg_trfc,
    input logic        own,
    input logic        seq_gap_start,
    input logic        seq_gap_active,
    input logic [15:0] seq_gap_left,
    input logic        seq_abort,

    // Configuration
    input logic       cfg_trk_en,
    input logic [3:0] cfg_settle,
    input logic [3:0] cfg_cmd_delay,
    input logic [4:0] cfg_rl,
    input logic [3:0] cfg_wl,
    input logic [3:0] cfg_wcrcl,

    // Lanes, results and the settings store
    input logic [17:0] aln_busy,
    input logic        pat_mode_done,
    input logic        pat_res_valid,
    input logic        upd_trk_hold,
    input logic        upd_swap_evt,
    input logic        upd_retrain_go,
    input logic        retune,
    input logic        tx_changed,
    input logic        rolled_back,
    input logic        dft_cmd_ready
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
  // Sequencer's gap count and tracker ownership
  // ==========================================================================
  // The gap inputs follow the rules that the sequencer's own proof asserts
  // on its outputs.
  logic dft_gap_done;

  pk_seq_gap_rules #(
      .ASSUME(1'b1)
  ) u_rules (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_trfc      (cfg_trfc),
      .own           (own),
      .seq_gap_start (seq_gap_start),
      .seq_gap_active(seq_gap_active),
      .seq_gap_left  (seq_gap_left),
      .seq_abort     (seq_abort),
      .dft_gap_done  (dft_gap_done)
  );

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic        dft_cmd_valid;
  logic [ 2:0] dft_cmd_op;
  logic [31:0] dft_cmd_addr;
  logic        dft_pat_valid;
  logic [ 1:0] dft_pat_mode;
  logic [ 1:0] sel;
  logic        gap_clear;
  logic        set_plus;
  logic        set_minus;
  logic        restore;
  logic        drop;
  logic        forget;
  logic        revote;
  logic        add_centre;
  logic        add_loop;
  logic        add_plus;
  logic        add_minus;
  logic        verify_go;
  logic        verify_on;
  logic        base_update;
  logic        centre_meas;
  logic        loop_meas;
  logic        decide;
  logic        post;

  pk_dft_ctl u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .own            (own),
      .seq_gap_start  (seq_gap_start),
      .seq_gap_active (seq_gap_active),
      .seq_gap_left   (seq_gap_left),
      .seq_abort      (seq_abort),
      .dft_gap_done   (dft_gap_done),
      .cfg_trk_en     (cfg_trk_en),
      .cfg_settle     (cfg_settle),
      .cfg_cmd_delay  (cfg_cmd_delay),
      .cfg_rl         (cfg_rl),
      .cfg_wl         (cfg_wl),
      .cfg_wcrcl      (cfg_wcrcl),
      .aln_busy       (aln_busy),
      .pat_mode_done  (pat_mode_done),
      .pat_res_valid  (pat_res_valid),
      .upd_trk_hold   (upd_trk_hold),
      .upd_swap_evt   (upd_swap_evt),
      .upd_retrain_go (upd_retrain_go),
      .retune         (retune),
      .tx_changed     (tx_changed),
      .rolled_back    (rolled_back),
      .dft_cmd_valid  (dft_cmd_valid),
      .dft_cmd_op     (dft_cmd_op),
      .dft_cmd_addr   (dft_cmd_addr),
      .dft_cmd_ready  (dft_cmd_ready),
      .dft_pat_valid  (dft_pat_valid),
      .dft_pat_mode   (dft_pat_mode),
      .sel            (sel),
      .gap_clear      (gap_clear),
      .set_plus       (set_plus),
      .set_minus      (set_minus),
      .restore        (restore),
      .drop           (drop),
      .forget         (forget),
      .revote         (revote),
      .add_centre     (add_centre),
      .add_loop       (add_loop),
      .add_plus       (add_plus),
      .add_minus      (add_minus),
      .verify_go      (verify_go),
      .verify_on      (verify_on),
      .base_update    (base_update),
      .centre_meas    (centre_meas),
      .loop_meas      (loop_meas),
      .decide         (decide),
      .post           (post)
  );

  // ==========================================================================
  // Steps pending in the lanes
  // ==========================================================================
  // A lane decides one and two clocks after the decide strobe, unless the
  // gap is dropped first, and keeps a step until a post or a drop.
  logic decided_1;
  logic decided_2;
  logic pending;
  logic retrained;
  logic retuned;
  logic disabled;
  logic unswapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_1 <= 1'b0;
      decided_2 <= 1'b0;
      pending   <= 1'b0;
    end else begin
      decided_1 <= decide && !drop;
      decided_2 <= decided_1 && !drop;
      if (post || drop) begin
        pending <= 1'b0;
      end else if (decided_1 || decided_2) begin
        pending <= 1'b1;
      end
    end
  end

  // Ownership and hand-back of the clock before
  logic own_q;
  logic done_q;

  always_ff @(posedge clk) begin
    own_q  <= own;
    done_q <= dft_gap_done;
  end

  // From a retrain grant up to the next tracked gap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retrained <= 1'b0;
    end else if (upd_retrain_go) begin
      retrained <= 1'b1;
    end else if (gap_clear) begin
      retrained <= 1'b0;
    end
  end

  // From a TRACK change, and from a clock with tracking disabled, up to the
  // next tracked gap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retuned   <= 1'b0;
      disabled  <= 1'b0;
      unswapped <= 1'b1;
    end else begin
      if (retune) begin
        retuned <= 1'b1;
      end else if (gap_clear) begin
        retuned <= 1'b0;
      end
      if (!cfg_trk_en) begin
        disabled <= 1'b1;
      end else if (gap_clear) begin
        disabled <= 1'b0;
      end
      // No swap made with tracking enabled since the last disable or
      // retrain grant
      if (!cfg_trk_en || upd_retrain_go) begin
        unswapped <= 1'b1;
      end else if (upd_swap_evt) begin
        unswapped <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // The tracker hands every gap it owns back by the gap's last clock,
      // with seq_gap_left at 1 or more, so the sequencer never has to take
      // the bus from it.
      a_release : assert (!(own && seq_gap_left == 16'd1 && !dft_gap_done));

      // No command from the clock of the hand-back on. One may still be
      // offered in the clock in which the bus is taken away.
      a_cmd_owned : assert (!dft_cmd_valid || (own_q && !done_q && !dft_gap_done));

      // No step measured before a retrain grant is posted after it, and
      // the first gap after the grant starts with nothing pending
      a_retrain_post : assert (!((retrained || upd_retrain_go) && post));
      a_retrain_drop : assert (!(retrained && gap_clear && pending));
      a_retrain_forget : assert (!retrained || forget);

      // Nothing decided under other TRACK settings is posted, the lanes
      // count their votes afresh, and the next gap starts with nothing
      // pending. Steps held by a gap that ended in the clock of the change
      // are dropped in the next clock, which may be the next gap's first.
      a_retune_post : assert (!(retuned && post));
      a_retune_drop : assert (!(retuned && gap_clear && pending && !drop));
      a_retune_revote : assert (!retuned || revote);

      // Disabled tracking posts nothing afterwards and keeps nothing for the
      // next tracked gap. A verify is due only for a swap made since.
      a_disable_post : assert (!(disabled && post));
      a_disable_verify : assert (!(unswapped && verify_go && verify_on));
      a_disable_drop : assert (!(disabled && gap_clear && pending && !drop));
      a_disable_forget : assert (!disabled || forget);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_release_last : cover (own && seq_gap_left == 16'd1 && dft_gap_done);
      c_release_early : cover (own && dft_gap_done && seq_gap_left > 16'd8);
      c_burst : cover (own && dft_cmd_valid && dft_cmd_ready);
      c_probe : cover (own && (set_plus || set_minus));
      c_retune_probe : cover (retune && own && (set_plus || set_minus));
    end
  end

endmodule
