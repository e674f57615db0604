// ============================================================================
// pk_dft_ctl_prop.sv : formal wrapper of the tracker gap sequencer
// ============================================================================

module pk_dft_ctl_prop #(
    parameter int TRFC_MIN = 5,
    parameter int TRFC_MAX = 65535
) (
    input logic clk,
    input logic rst_n,

    // Controller and sequencer
    input logic        ctrl_cmd,
    input logic        ctrl_ref,
    input logic        own_dfi_q,
    input logic        job_active,
    input logic [15:0] cfg_trfc,

    // Configuration
    input logic       cfg_trk_en,
    input logic [3:0] cfg_settle,

    // Lanes, results and the settings store
    input logic [17:0] aln_busy,
    input logic        pat_mode_done,
    input logic        pat_res_valid,
    input logic        upd_trk_hold,
    input logic        upd_swap_evt,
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

  // tRFC takes any value of the range at the start and holds it
  always_ff @(posedge clk) begin
    if (!init) assume (cfg_trfc == $past(cfg_trfc));
  end

  always_comb begin
    assume (cfg_trfc >= 16'(TRFC_MIN) && cfg_trfc <= 16'(TRFC_MAX));
    if (ctrl_ref) assume (ctrl_cmd);
  end

  // ==========================================================================
  // Sequencer's gap count and tracker ownership
  // ==========================================================================
  // A REF of the controller while the bus is its own opens a gap. Any REF
  // restarts the count, and a command while the slice owns the bus takes
  // the gap back from the tracker and aborts the tracker or a job.
  logic        seq_gap_start;
  logic        seq_gap_active;
  logic [15:0] seq_gap_left;
  logic        own;
  logic        seq_abort;
  logic        dft_gap_done;

  wire         ctrl_own = own_dfi_q || seq_gap_active;
  wire         violation = ctrl_cmd && ctrl_own;
  wire         gap_open = ctrl_ref && !ctrl_own;
  wire  [15:0] trfc_less_one = cfg_trfc - 16'd1;
  wire         gap_ends = seq_gap_active && (seq_gap_left == 16'd1) && !ctrl_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_gap_start  <= 1'b0;
      seq_gap_active <= 1'b0;
      seq_gap_left   <= 16'd0;
      own            <= 1'b0;
      seq_abort      <= 1'b0;
    end else begin
      seq_gap_start <= gap_open;
      seq_abort     <= violation && (own || job_active);
      if (ctrl_ref) begin
        seq_gap_left   <= trfc_less_one;
        seq_gap_active <= 1'b1;
      end else if (seq_gap_left != 16'd0) begin
        seq_gap_left   <= seq_gap_left - 16'd1;
        seq_gap_active <= seq_gap_left != 16'd1;
      end

      if (gap_open) own <= cfg_trk_en && !job_active;
      else if (dft_gap_done || violation || gap_ends) own <= 1'b0;
    end
  end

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
      .aln_busy       (aln_busy),
      .pat_mode_done  (pat_mode_done),
      .pat_res_valid  (pat_res_valid),
      .upd_trk_hold   (upd_trk_hold),
      .upd_swap_evt   (upd_swap_evt),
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
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // The tracker hands every gap it owns back by the gap's last clock,
      // with seq_gap_left at 1 or more and so within tRFC - 2 clocks of the
      // gap start. The sequencer never has to take the bus from it.
      a_release : assert (!(own && gap_ends && !dft_gap_done));

      // No command once the gap is handed back
      a_cmd_owned : assert (!dft_cmd_valid || own);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_release_last : cover (own && gap_ends && dft_gap_done);
      c_release_early : cover (own && dft_gap_done && seq_gap_left > 16'd8);
      c_burst : cover (own && dft_cmd_valid && dft_cmd_ready);
      c_probe : cover (own && (set_plus || set_minus));
    end
  end

endmodule
