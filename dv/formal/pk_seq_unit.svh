// ============================================================================
// pk_seq_unit.svh : sequencer instance of the formal wrappers
// ============================================================================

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
