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
  logic        dram_cmd_valid;
  logic [ 2:0] dram_cmd_op;
  logic [31:0] dram_cmd_addr;
  logic        pat_cmd_ready;
  logic        thr_cmd_ready;
  logic        tim_cmd_ready;
  logic        eye_cmd_ready;
  logic        dft_cmd_ready;
  logic        seq_iss_valid;
  logic [ 2:0] seq_iss_op;
  logic        seq_txpat_req;
  logic [ 2:0] seq_owner;
  logic        seq_init_complete;
  logic        seq_train_active;
  logic        seq_retrain_done;
  logic [ 3:0] seq_step;
  logic [17:0] seq_lanes;
  logic        seq_abort;
  logic        seq_thr_start;
  logic        seq_tim_start;
  logic        seq_eye_start;
  logic        seq_gap_start;
  logic        seq_gap_active;
  logic [15:0] seq_gap_left;
  logic [17:0] seq_lane_pass;
  logic [17:0] seq_lane_dead;
  logic [71:0] seq_fail_step;
  logic [31:0] seq_train_clocks;
  logic [ 7:0] seq_proto_evt;
  logic        seq_done_evt;
  logic        seq_dead_evt;

  pk_seq u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dfi_cmd_valid     (dfi_cmd_valid),
      .dfi_cmd_op        (dfi_cmd_op),
      .dfi_cmd_addr      (dfi_cmd_addr),
      .dfi_rddata_en     (dfi_rddata_en),
      .dfi_wrdata_en     (dfi_wrdata_en),
      .cfg_cmd_delay     (cfg_cmd_delay),
      .cfg_rl            (cfg_rl),
      .cfg_wl            (cfg_wl),
      .cfg_wcrcl         (cfg_wcrcl),
      .cfg_trefi         (cfg_trefi),
      .cfg_trfc          (cfg_trfc),
      .cfg_ack_latency   (cfg_ack_latency),
      .cfg_step_en       (cfg_step_en),
      .cfg_restart_step  (cfg_restart_step),
      .cfg_retries       (cfg_retries),
      .cfg_trk_en        (cfg_trk_en),
      .reg_train_start   (reg_train_start),
      .reg_restore_start (reg_restore_start),
      .upd_bus_own       (upd_bus_own),
      .upd_retrain_go    (upd_retrain_go),
      .upd_scan_go       (upd_scan_go),
      .pat_cmd_valid     (pat_cmd_valid),
      .pat_cmd_op        (pat_cmd_op),
      .pat_cmd_addr      (pat_cmd_addr),
      .thr_cmd_valid     (thr_cmd_valid),
      .thr_cmd_op        (thr_cmd_op),
      .thr_cmd_addr      (thr_cmd_addr),
      .tim_cmd_valid     (tim_cmd_valid),
      .tim_cmd_op        (tim_cmd_op),
      .tim_cmd_addr      (tim_cmd_addr),
      .eye_cmd_valid     (eye_cmd_valid),
      .eye_cmd_op        (eye_cmd_op),
      .eye_cmd_addr      (eye_cmd_addr),
      .dft_cmd_valid     (dft_cmd_valid),
      .dft_cmd_op        (dft_cmd_op),
      .dft_cmd_addr      (dft_cmd_addr),
      .thr_done          (thr_done),
      .thr_pass          (thr_pass),
      .tim_done          (tim_done),
      .tim_pass          (tim_pass),
      .eye_done          (eye_done),
      .dft_gap_done      (dft_gap_done),
      .aln_busy          (aln_busy),
      .dram_cmd_valid    (dram_cmd_valid),
      .dram_cmd_op       (dram_cmd_op),
      .dram_cmd_addr     (dram_cmd_addr),
      .pat_cmd_ready     (pat_cmd_ready),
      .thr_cmd_ready     (thr_cmd_ready),
      .tim_cmd_ready     (tim_cmd_ready),
      .eye_cmd_ready     (eye_cmd_ready),
      .dft_cmd_ready     (dft_cmd_ready),
      .seq_iss_valid     (seq_iss_valid),
      .seq_iss_op        (seq_iss_op),
      .seq_txpat_req     (seq_txpat_req),
      .seq_owner         (seq_owner),
      .seq_init_complete (seq_init_complete),
      .seq_train_active  (seq_train_active),
      .seq_retrain_done  (seq_retrain_done),
      .seq_step          (seq_step),
      .seq_lanes         (seq_lanes),
      .seq_abort         (seq_abort),
      .seq_thr_start     (seq_thr_start),
      .seq_tim_start     (seq_tim_start),
      .seq_eye_start     (seq_eye_start),
      .seq_gap_start     (seq_gap_start),
      .seq_gap_active    (seq_gap_active),
      .seq_gap_left      (seq_gap_left),
      .seq_lane_pass     (seq_lane_pass),
      .seq_lane_dead     (seq_lane_dead),
      .seq_fail_step     (seq_fail_step),
      .seq_train_clocks  (seq_train_clocks),
      .seq_proto_evt     (seq_proto_evt),
      .seq_done_evt      (seq_done_evt),
      .seq_dead_evt      (seq_dead_evt)
  );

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
