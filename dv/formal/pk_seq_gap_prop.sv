// ============================================================================
// pk_seq_gap_prop.sv : formal wrapper of the sequencer's refresh gaps
// ============================================================================

module pk_seq_gap_prop (
    input logic clk,
    input logic rst_n,

    // Controller
    input logic        dfi_cmd_valid,
    input logic [ 2:0] dfi_cmd_op,
    input logic [31:0] dfi_cmd_addr,
    input logic        dfi_rddata_en,
    input logic        dfi_wrdata_en,

    // Configuration
    input logic [ 3:0] cfg_cmd_delay,
    input logic [ 4:0] cfg_rl,
    input logic [ 3:0] cfg_wl,
    input logic [ 3:0] cfg_wcrcl,
    input logic [15:0] cfg_trefi,
    input logic [15:0] cfg_trfc,
    input logic [ 3:0] cfg_ack_latency,
    input logic [ 8:1] cfg_step_en,
    input logic [ 3:0] cfg_restart_step,
    input logic [ 3:0] cfg_retries,
    input logic        cfg_trk_en,

    // Requests
    input logic        reg_train_start,
    input logic        reg_restore_start,
    input logic        upd_bus_own,
    input logic        upd_retrain_go,
    input logic        upd_scan_go,

    // Command sources
    input logic        pat_cmd_valid,
    input logic [ 2:0] pat_cmd_op,
    input logic [31:0] pat_cmd_addr,
    input logic        thr_cmd_valid,
    input logic [ 2:0] thr_cmd_op,
    input logic [31:0] thr_cmd_addr,
    input logic        tim_cmd_valid,
    input logic [ 2:0] tim_cmd_op,
    input logic [31:0] tim_cmd_addr,
    input logic        eye_cmd_valid,
    input logic [ 2:0] eye_cmd_op,
    input logic [31:0] eye_cmd_addr,
    input logic        dft_cmd_valid,
    input logic [ 2:0] dft_cmd_op,
    input logic [31:0] dft_cmd_addr,

    // Engine completion
    input logic        thr_done,
    input logic [17:0] thr_pass,
    input logic        tim_done,
    input logic [17:0] tim_pass,
    input logic        eye_done,
    input logic        dft_gap_done,
    input logic [17:0] aln_busy
);

  `include "pk_defs.vh"

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free, settings included, so the rules hold for any
  // controller, any engine and any register value.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  `include "pk_seq_unit.svh"

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire own = seq_owner == PK_OWN_DFT;

  pk_seq_gap_rules #(
      .ASSUME(1'b0)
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
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_gap_owned : cover (own && seq_gap_start);
      c_gap_ends : cover (own && seq_gap_left == 16'd1);
      c_gap_abort : cover (seq_abort && seq_gap_active);
      c_gap_done : cover (own && dft_gap_done);
    end
  end

endmodule
