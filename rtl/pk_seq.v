// ============================================================================
// pk_seq.v : training sequencer and command path
// ============================================================================

module pk_seq (
    input wire clk,
    input wire rst_n,

    // Controller
    input wire        dfi_cmd_valid,
    input wire [ 2:0] dfi_cmd_op,
    input wire [31:0] dfi_cmd_addr,
    input wire        dfi_rddata_en,
    input wire        dfi_wrdata_en,

    // DRAM port
    output wire        dram_cmd_valid,
    output wire [ 2:0] dram_cmd_op,
    output wire [31:0] dram_cmd_addr,

    // Configuration
    input wire [ 3:0] cfg_cmd_delay,
    input wire [ 4:0] cfg_rl,
    input wire [ 3:0] cfg_wl,
    input wire [ 3:0] cfg_wcrcl,
    input wire [15:0] cfg_trefi,
    input wire [15:0] cfg_trfc,
    input wire [ 3:0] cfg_ack_latency,
    input wire [ 8:1] cfg_step_en,
    input wire [ 3:0] cfg_restart_step,
    input wire [ 3:0] cfg_retries,
    input wire        cfg_trk_en,

    // Requests
    input wire reg_train_start,
    input wire reg_restore_start,
    input wire upd_bus_own,
    input wire upd_retrain_go,
    input wire upd_scan_go,

    // Command sources
    input  wire        pat_cmd_valid,
    input  wire [ 2:0] pat_cmd_op,
    input  wire [31:0] pat_cmd_addr,
    output wire        pat_cmd_ready,
    input  wire        thr_cmd_valid,
    input  wire [ 2:0] thr_cmd_op,
    input  wire [31:0] thr_cmd_addr,
    output wire        thr_cmd_ready,
    input  wire        tim_cmd_valid,
    input  wire [ 2:0] tim_cmd_op,
    input  wire [31:0] tim_cmd_addr,
    output wire        tim_cmd_ready,
    input  wire        eye_cmd_valid,
    input  wire [ 2:0] eye_cmd_op,
    input  wire [31:0] eye_cmd_addr,
    output wire        eye_cmd_ready,
    input  wire        dft_cmd_valid,
    input  wire [ 2:0] dft_cmd_op,
    input  wire [31:0] dft_cmd_addr,
    output wire        dft_cmd_ready,

    // Engine completion
    input wire        thr_done,
    input wire [17:0] thr_pass,
    input wire        tim_done,
    input wire [17:0] tim_pass,
    input wire        eye_done,
    input wire        dft_gap_done,
    input wire [17:0] aln_busy,

    // Issue clock and WRTR data
    output wire       seq_iss_valid,
    output wire [2:0] seq_iss_op,
    output wire       seq_txpat_req,

    // Step control
    output wire [ 2:0] seq_owner,
    output reg         seq_init_complete,
    output wire        seq_train_active,
    output reg         seq_retrain_done,
    output reg  [ 3:0] seq_step,
    output reg  [17:0] seq_lanes,
    output reg         seq_abort,
    output reg         seq_thr_start,
    output reg         seq_tim_start,
    output reg         seq_eye_start,

    // Refresh gaps
    output reg        seq_gap_start,
    output reg        seq_gap_active,
    output reg [15:0] seq_gap_left,

    // Results and events
    output reg  [17:0] seq_lane_pass,
    output reg  [17:0] seq_lane_dead,
    output reg  [71:0] seq_fail_step,
    output reg  [31:0] seq_train_clocks,
    output wire [ 7:0] seq_proto_evt,
    output reg         seq_done_evt,
    output reg         seq_dead_evt
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer EDL = PK_EDC_LANES;

  localparam [RXL-1:0] ALL_LANES = {RXL{1'b1}};
  localparam [RXL-1:0] DQ_LANES = {{EDL{1'b0}}, {DQL{1'b1}}};

  // Quiet time after an abandoned step before it restarts. It covers the
  // pattern checker's result latency after the last burst is framed.
  localparam integer DRAIN_W = 6;
  localparam [DRAIN_W-1:0] DRAIN_CLOCKS = 6'd32;

  localparam integer CLK_W = 32;
  localparam [CLK_W-1:0] CLK_MAX = {CLK_W{1'b1}};

  // ==========================================================================
  // States and jobs
  // ==========================================================================
  localparam integer ST_W = 4;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SELECT = 4'd1;
  localparam [3:0] ST_MRW = 4'd2;
  localparam [3:0] ST_RUN = 4'd3;
  localparam [3:0] ST_CHECK = 4'd4;
  localparam [3:0] ST_DRAIN = 4'd5;
  localparam [3:0] ST_COMMIT = 4'd6;
  localparam [3:0] ST_SCAN = 4'd7;
  localparam [3:0] ST_FINISH = 4'd8;

  localparam [2:0] JOB_NONE = 3'd0;
  localparam [2:0] JOB_TRAIN = 3'd1;
  localparam [2:0] JOB_RETRAIN = 3'd2;
  localparam [2:0] JOB_RESTORE = 3'd3;
  localparam [2:0] JOB_SCAN = 3'd4;

  // Mode registers written by step 1, in order
  localparam [1:0] MR_LAST = 2'd3;

  reg  [    ST_W-1:0] state_q;
  reg  [         2:0] job_q;
  reg  [PK_OWN_W-1:0] owner_q;
  reg                 dft_own_q;
  reg  [         3:0] retry_q;
  reg  [     RXL-1:0] fail_q;
  reg  [         1:0] mr_idx_q;
  reg  [ DRAIN_W-1:0] drain_q;
  reg  [   CLK_W-1:0] clocks_q;
  reg                 retrain_pend_q;
  reg                 scan_pend_q;
  reg                 proto_own_q;
  reg                 ref_tail_q;

  wire                job_active = job_q != JOB_NONE;
  assign seq_train_active = (job_q == JOB_TRAIN) || (job_q == JOB_RETRAIN) ||
      (job_q == JOB_RESTORE);

  assign seq_owner = dft_own_q ? PK_OWN_DFT : owner_q;

  // ==========================================================================
  // Bus ownership
  // ==========================================================================
  // The DFI command reaches this unit through the top's input register, so
  // its legality is judged against the ownership of its DFI clock. A refresh
  // gap is timed from the REF at the head, so it needs no such delay.
  wire own_dfi = !seq_init_complete || upd_bus_own || job_active;
  reg  own_dfi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_dfi_q <= 1'b1;
    end else begin
      own_dfi_q <= own_dfi;
    end
  end

  wire        ctrl_own = own_dfi_q || seq_gap_active;

  // The slice issues at the head only where a controller command would
  // break the rules. This also keeps the acknowledge, which arrives late,
  // off the engines' ready paths.
  wire        slice_own = ctrl_own || job_active;

  // Slice REF from the grant of a retrain or scan, so the clocks before its
  // job starts keep the tREFI spacing too. It waits for tRFC after any REF,
  // and ref_tail_q holds it on for a REF that a hand-back was timed against.
  wire        ref_due;
  wire        ref_trfc_done;
  wire        ref_grant = retrain_pend_q || scan_pend_q || upd_retrain_go || upd_scan_go;
  wire        ref_job = job_active || ref_grant || ref_tail_q;
  wire        ref_en = ref_job && ref_due && ref_trfc_done;

  wire        ctrl_cmd;
  wire        ctrl_ref = ctrl_cmd && (dfi_cmd_op == PK_OP_REF);
  wire        violation = ctrl_cmd && ctrl_own;

  // ==========================================================================
  // Engine command select
  // ==========================================================================
  wire        eng_live = (state_q == ST_RUN) || (state_q == ST_SCAN) || dft_own_q;

  reg         eng_valid;
  reg  [ 2:0] eng_op;
  reg  [31:0] eng_addr;

  always @(*) begin
    eng_valid = 1'b0;
    eng_op    = PK_OP_NOP;
    eng_addr  = {PK_ADDR_W{1'b0}};
    case (seq_owner)
      PK_OWN_THR: begin
        eng_valid = thr_cmd_valid;
        eng_op    = thr_cmd_op;
        eng_addr  = thr_cmd_addr;
      end
      PK_OWN_TIM: begin
        eng_valid = tim_cmd_valid;
        eng_op    = tim_cmd_op;
        eng_addr  = tim_cmd_addr;
      end
      PK_OWN_EYE: begin
        eng_valid = eye_cmd_valid;
        eng_op    = eye_cmd_op;
        eng_addr  = eye_cmd_addr;
      end
      PK_OWN_DFT: begin
        eng_valid = dft_cmd_valid;
        eng_op    = dft_cmd_op;
        eng_addr  = dft_cmd_addr;
      end
      default: begin
        eng_valid = 1'b0;
      end
    endcase
  end

  wire eng_ready;

  assign thr_cmd_ready = eng_ready && (seq_owner == PK_OWN_THR);
  assign tim_cmd_ready = eng_ready && (seq_owner == PK_OWN_TIM);
  assign eye_cmd_ready = eng_ready && (seq_owner == PK_OWN_EYE);
  assign dft_cmd_ready = eng_ready && (seq_owner == PK_OWN_DFT);

  // ==========================================================================
  // Step 1 mode-register writes
  // ==========================================================================
  reg [ 7:0] mr_reg;
  reg [15:0] mr_data;

  always @(*) begin
    case (mr_idx_q)
      2'd0: begin
        mr_reg  = PK_MR_RL;
        mr_data = {11'd0, cfg_rl};
      end
      2'd1: begin
        mr_reg  = PK_MR_WL;
        mr_data = {12'd0, cfg_wl};
      end
      2'd2: begin
        mr_reg  = PK_MR_WCRCL;
        mr_data = {12'd0, cfg_wcrcl};
      end
      default: begin
        mr_reg  = PK_MR_TRAIN;
        mr_data = 16'd0;
      end
    endcase
  end

  wire        mrw_valid = state_q == ST_MRW;
  wire [31:0] mrw_addr = {8'd0, mr_reg, mr_data};
  wire        mrw_ready;

  // ==========================================================================
  // Command path
  // ==========================================================================
  wire        hand_ok;
  wire        hand_ref;
  wire        init_ok;
  wire        init_ref;
  wire        evt_rddata;
  wire        evt_wrdata;

  pk_seq_cmd u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .dfi_cmd_valid  (dfi_cmd_valid),
      .dfi_cmd_op     (dfi_cmd_op),
      .dfi_cmd_addr   (dfi_cmd_addr),
      .dfi_rddata_en  (dfi_rddata_en),
      .dfi_wrdata_en  (dfi_wrdata_en),
      .cfg_cmd_delay  (cfg_cmd_delay),
      .cfg_wl         (cfg_wl),
      .cfg_trefi      (cfg_trefi),
      .cfg_trfc       (cfg_trfc),
      .cfg_ack_latency(cfg_ack_latency),
      .slice_own      (slice_own),
      .ref_en         (ref_en),
      .pat_cmd_valid  (pat_cmd_valid),
      .pat_cmd_op     (pat_cmd_op),
      .pat_cmd_addr   (pat_cmd_addr),
      .pat_cmd_ready  (pat_cmd_ready),
      .mrw_valid      (mrw_valid),
      .mrw_addr       (mrw_addr),
      .mrw_ready      (mrw_ready),
      .eng_valid      (eng_valid && eng_live),
      .eng_op         (eng_op),
      .eng_addr       (eng_addr),
      .eng_ready      (eng_ready),
      .iss_valid      (seq_iss_valid),
      .iss_op         (seq_iss_op),
      .ctrl_cmd       (ctrl_cmd),
      .dram_cmd_valid (dram_cmd_valid),
      .dram_cmd_op    (dram_cmd_op),
      .dram_cmd_addr  (dram_cmd_addr),
      .txpat_req      (seq_txpat_req),
      .ref_due        (ref_due),
      .ref_trfc_done  (ref_trfc_done),
      .hand_ok        (hand_ok),
      .hand_ref       (hand_ref),
      .init_ok        (init_ok),
      .init_ref       (init_ref),
      .evt_rddata     (evt_rddata),
      .evt_wrdata     (evt_wrdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_own_q <= 1'b0;
    end else begin
      proto_own_q <= violation;
    end
  end

  assign seq_proto_evt = {5'd0, evt_wrdata, evt_rddata, proto_own_q};

  // ==========================================================================
  // Refresh gaps
  // ==========================================================================
  // Any controller REF after init holds the controller off for tRFC. Only a
  // REF issued while the controller owns the bus opens a gap for the tracker.
  wire        gap_reload = ctrl_ref && seq_init_complete;
  wire        gap_open = gap_reload && !ctrl_own;

  // REFRESH refuses tRFC 0
  wire [15:0] trfc_less_one = cfg_trfc - 16'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_gap_start  <= 1'b0;
      seq_gap_active <= 1'b0;
      seq_gap_left   <= 16'd0;
    end else begin
      seq_gap_start <= gap_open;
      if (gap_reload) begin
        seq_gap_left   <= trfc_less_one;
        seq_gap_active <= trfc_less_one != 16'd0;
      end else if (seq_gap_left != 16'd0) begin
        seq_gap_left   <= seq_gap_left - 16'd1;
        seq_gap_active <= seq_gap_left != 16'd1;
      end
    end
  end

  // Tracker ownership of the gap. A gap of one clock (tRFC 2) is not
  // given to the tracker, whose registered hand-back would come after it.
  wire gap_ends = seq_gap_active && (seq_gap_left == 16'd1) && !gap_reload;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dft_own_q <= 1'b0;
    end else if (gap_open) begin
      dft_own_q <= cfg_trk_en && (trfc_less_one > 16'd1) && !job_active;
    end else if (dft_gap_done || violation || gap_ends) begin
      dft_own_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire [3:0] start_step = (cfg_restart_step == 4'd0) ? PK_STEP_MRINIT :
                          (cfg_restart_step > PK_STEP_COMMIT) ? PK_STEP_COMMIT : cfg_restart_step;

  wire step_is_thr = (seq_step == PK_STEP_OFFSET) || (seq_step == PK_STEP_THR);
  wire [2:0] step_owner = step_is_thr ? PK_OWN_THR : PK_OWN_TIM;
  // Enables indexed by step number over the whole step range
  wire [15:0] step_en_all = {7'd0, cfg_step_en, 1'b0};
  wire step_on = (job_q == JOB_RESTORE) ? (seq_step == PK_STEP_MRINIT) : step_en_all[seq_step];
  wire [RXL-1:0] step_lanes = (seq_step == PK_STEP_WRPH) ? (~seq_lane_dead & DQ_LANES) :
                                                           ~seq_lane_dead;

  wire eng_done = (owner_q == PK_OWN_THR) ? thr_done : tim_done;
  wire [RXL-1:0] eng_pass = (owner_q == PK_OWN_THR) ? thr_pass : tim_pass;

  // A retrain or scan hands back by its request, a training or restore by
  // dfi_init_complete, one clock sooner
  wire hand_job = (job_q == JOB_RETRAIN) || (job_q == JOB_SCAN);
  wire commit_ok = hand_job ? hand_ok : init_ok;
  wire commit_ref = hand_job ? hand_ref : init_ref;
  wire job_ends = ((state_q == ST_COMMIT) || (state_q == ST_FINISH)) && commit_ok;
  wire retry_ok = retry_q < cfg_retries;

  // Retrain and scan grants wait for a tracker that holds a refresh gap
  wire job_free = (state_q == ST_IDLE) && !job_active;
  wire retrain_req = retrain_pend_q || upd_retrain_go;
  wire scan_req = scan_pend_q || upd_scan_go;
  wire go_retrain = job_free && seq_init_complete && retrain_req && !dft_own_q;
  wire go_scan = job_free && seq_init_complete && scan_req && !dft_own_q && !retrain_req;
  wire go_train = job_free && !seq_init_complete && reg_train_start;
  wire go_restore = job_free && !seq_init_complete && reg_restore_start && !reg_train_start;
  wire go_steps = go_train || go_retrain;

  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_pend_q <= 1'b0;
      scan_pend_q    <= 1'b0;
    end else begin
      if (go_retrain) begin
        retrain_pend_q <= 1'b0;
      end else if (upd_retrain_go && seq_init_complete && !job_active) begin
        retrain_pend_q <= 1'b1;
      end
      if (go_scan) begin
        scan_pend_q <= 1'b0;
      end else if (upd_scan_go && seq_init_complete && !job_active) begin
        scan_pend_q <= 1'b1;
      end
    end
  end

  // The REF in the clock after a job ends, where its hand-back needs it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tail_q <= 1'b0;
    end else begin
      ref_tail_q <= job_ends && commit_ref;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_IDLE;
      job_q             <= JOB_NONE;
      owner_q           <= PK_OWN_NONE;
      retry_q           <= 4'd0;
      fail_q            <= {RXL{1'b0}};
      mr_idx_q          <= 2'd0;
      drain_q           <= {DRAIN_W{1'b0}};
      clocks_q          <= {CLK_W{1'b0}};
      seq_init_complete <= 1'b0;
      seq_retrain_done  <= 1'b0;
      seq_step          <= PK_STEP_IDLE;
      seq_lanes         <= {RXL{1'b0}};
      seq_abort         <= 1'b0;
      seq_thr_start     <= 1'b0;
      seq_tim_start     <= 1'b0;
      seq_eye_start     <= 1'b0;
      seq_lane_pass     <= {RXL{1'b0}};
      seq_lane_dead     <= {RXL{1'b0}};
      seq_fail_step     <= {RXL * PK_STEP_W{1'b0}};
      seq_train_clocks  <= {CLK_W{1'b0}};
      seq_done_evt      <= 1'b0;
      seq_dead_evt      <= 1'b0;
    end else begin
      seq_retrain_done <= 1'b0;
      seq_abort        <= 1'b0;
      seq_thr_start    <= 1'b0;
      seq_tim_start    <= 1'b0;
      seq_eye_start    <= 1'b0;
      seq_done_evt     <= 1'b0;
      seq_dead_evt     <= 1'b0;

      if (job_active && clocks_q != CLK_MAX) begin
        clocks_q <= clocks_q + 1'b1;
      end

      // Abandon a tracker gap on a controller command
      if (dft_own_q && violation) begin
        seq_abort <= 1'b1;
      end

      case (state_q)

        // --------------------------------------------------------------------
        // Job start
        // --------------------------------------------------------------------
        ST_IDLE: begin
          if (go_steps) begin
            job_q    <= go_train ? JOB_TRAIN : JOB_RETRAIN;
            seq_step <= start_step;
            clocks_q <= {CLK_W{1'b0}};
            owner_q  <= PK_OWN_SEQ;
            state_q  <= ST_SELECT;
            if (start_step == PK_STEP_MRINIT) begin
              seq_lane_dead <= {RXL{1'b0}};
              seq_fail_step <= {RXL * PK_STEP_W{1'b0}};
              seq_lane_pass <= ALL_LANES;
            end else begin
              seq_lane_pass <= ~seq_lane_dead;
            end
          end else if (go_restore) begin
            job_q         <= JOB_RESTORE;
            seq_step      <= PK_STEP_MRINIT;
            clocks_q      <= {CLK_W{1'b0}};
            owner_q       <= PK_OWN_SEQ;
            seq_lane_pass <= ~seq_lane_dead;
            state_q       <= ST_SELECT;
          end else if (go_scan) begin
            job_q         <= JOB_SCAN;
            owner_q       <= PK_OWN_EYE;
            seq_eye_start <= 1'b1;
            state_q       <= ST_SCAN;
          end
        end

        // --------------------------------------------------------------------
        // Next enabled step
        // --------------------------------------------------------------------
        ST_SELECT: begin
          retry_q <= 4'd0;
          if (seq_step >= PK_STEP_COMMIT) begin
            owner_q <= PK_OWN_SEQ;
            state_q <= ST_COMMIT;
          end else if (!step_on) begin
            seq_step <= seq_step + 4'd1;
          end else if (seq_step == PK_STEP_MRINIT) begin
            owner_q  <= PK_OWN_SEQ;
            mr_idx_q <= 2'd0;
            state_q  <= ST_MRW;
          end else if (step_lanes == {RXL{1'b0}}) begin
            seq_step <= seq_step + 4'd1;
          end else begin
            seq_lanes     <= step_lanes;
            owner_q       <= step_owner;
            seq_thr_start <= step_is_thr;
            seq_tim_start <= !step_is_thr;
            state_q       <= ST_RUN;
          end
        end

        // --------------------------------------------------------------------
        // Step 1
        // --------------------------------------------------------------------
        // A controller command cannot corrupt an MRW, but the sequence is
        // still restarted so that step 1 is one unbroken run like the others.
        ST_MRW: begin
          if (violation) begin
            mr_idx_q <= 2'd0;
          end else if (mrw_ready) begin
            mr_idx_q <= mr_idx_q + 2'd1;
            if (mr_idx_q == MR_LAST) begin
              seq_step <= seq_step + 4'd1;
              state_q  <= ST_SELECT;
            end
          end
        end

        // --------------------------------------------------------------------
        // Engine steps
        // --------------------------------------------------------------------
        ST_RUN: begin
          if (eng_done) begin
            fail_q  <= seq_lanes & ~eng_pass;
            state_q <= ST_CHECK;
          end else if (violation) begin
            seq_abort <= 1'b1;
            drain_q   <= {DRAIN_W{1'b0}};
            state_q   <= ST_DRAIN;
          end
        end

        ST_CHECK: begin
          if (fail_q != {RXL{1'b0}} && retry_ok) begin
            retry_q       <= retry_q + 4'd1;
            seq_lanes     <= fail_q;
            seq_thr_start <= owner_q == PK_OWN_THR;
            seq_tim_start <= owner_q == PK_OWN_TIM;
            state_q       <= ST_RUN;
          end else begin
            seq_lane_dead <= seq_lane_dead | fail_q;
            seq_lane_pass <= seq_lane_pass & ~fail_q;
            seq_dead_evt  <= fail_q != {RXL{1'b0}};
            for (l = 0; l < RXL; l = l + 1) begin
              if (fail_q[l]) begin
                seq_fail_step[l*PK_STEP_W+:PK_STEP_W] <= seq_step;
              end
            end
            owner_q  <= PK_OWN_SEQ;
            seq_step <= seq_step + 4'd1;
            state_q  <= ST_SELECT;
          end
        end

        // Wait for the abandoned step's bursts and results to clear
        ST_DRAIN: begin
          if (aln_busy != {RXL{1'b0}}) begin
            drain_q <= {DRAIN_W{1'b0}};
          end else if (drain_q != DRAIN_CLOCKS) begin
            drain_q <= drain_q + 1'b1;
          end else if (job_q == JOB_SCAN) begin
            seq_eye_start <= 1'b1;
            state_q       <= ST_SCAN;
          end else begin
            seq_thr_start <= owner_q == PK_OWN_THR;
            seq_tim_start <= owner_q == PK_OWN_TIM;
            state_q       <= ST_RUN;
          end
        end

        // --------------------------------------------------------------------
        // Step 8
        // --------------------------------------------------------------------
        ST_COMMIT: begin
          if (commit_ok) begin
            if (job_q == JOB_RETRAIN) begin
              seq_retrain_done <= 1'b1;
            end else begin
              seq_init_complete <= 1'b1;
            end
            seq_done_evt     <= 1'b1;
            seq_train_clocks <= clocks_q;
            seq_step         <= PK_STEP_IDLE;
            job_q            <= JOB_NONE;
            owner_q          <= PK_OWN_NONE;
            state_q          <= ST_IDLE;
          end
        end

        // --------------------------------------------------------------------
        // Eye scan
        // --------------------------------------------------------------------
        ST_SCAN: begin
          if (eye_done) begin
            owner_q <= PK_OWN_NONE;
            state_q <= ST_FINISH;
          end else if (violation) begin
            seq_abort <= 1'b1;
            drain_q   <= {DRAIN_W{1'b0}};
            state_q   <= ST_DRAIN;
          end
        end

        ST_FINISH: begin
          if (commit_ok) begin
            seq_retrain_done <= 1'b1;
            job_q            <= JOB_NONE;
            state_q          <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
