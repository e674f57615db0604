// ============================================================================
// pk_tim.v : timing training, read gate, read and write phase
// ============================================================================

module pk_tim (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          own,
    input  wire          seq_start,
    input  wire [   3:0] seq_step,
    input  wire [  17:0] seq_lanes,
    input  wire          seq_abort,
    output reg           tim_done,
    output reg  [  17:0] tim_pass,
    input  wire [   3:0] cfg_settle,
    input  wire [   3:0] cfg_bursts_pp,
    input  wire [   7:0] cfg_pass_tol,
    input  wire [   7:0] cfg_min_width,
    input  wire [   9:0] cfg_rd_span,
    input  wire [   9:0] cfg_wr_span,
    input  wire [   4:0] cfg_rl,
    input  wire [   3:0] cfg_wl,
    input  wire [   3:0] cfg_cmd_delay,
    input  wire [  17:0] aln_busy,
    input  wire          aln_rx_valid,
    input  wire [   1:0] aln_rx_tag,
    input  wire [1439:0] aln_rx_sym,
    input  wire          pat_mode_done,
    input  wire          pat_res_valid,
    input  wire [ 107:0] pat_res_sym_err,
    // Slicer-bit counts, the live write phase and the live gate are not
    // needed here: every sweep counts symbol errors and starts afresh.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 107:0] pat_res_up_err,
    input  wire [ 107:0] pat_res_lo_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 233:0] upd_live_rxph,
    input  wire [ 125:0] upd_live_thu,
    input  wire [ 125:0] upd_live_thl,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 159:0] upd_live_txph,
    input  wire [   5:0] upd_gate,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg           tim_cmd_valid,
    output reg  [   2:0] tim_cmd_op,
    output wire [  31:0] tim_cmd_addr,
    input  wire          tim_cmd_ready,
    output reg           tim_pat_valid,
    output reg  [   1:0] tim_pat_mode,
    output wire [ 233:0] tim_prb_rxph,
    output reg  [  17:0] tim_prb_rxph_en,
    output wire [ 125:0] tim_prb_thu,
    output wire [  17:0] tim_prb_thu_en,
    output wire [ 125:0] tim_prb_thl,
    output wire [  17:0] tim_prb_thl_en,
    output wire [ 159:0] tim_prb_txph,
    output reg  [  15:0] tim_prb_txph_en,
    output reg  [   5:0] tim_prb_gate,
    output reg           tim_prb_gate_en,
    output reg           tim_ld,
    output reg  [ 233:0] tim_edge_rx_lo,
    output reg  [ 233:0] tim_edge_rx_hi,
    output reg  [ 159:0] tim_edge_tx_lo,
    output reg  [ 159:0] tim_edge_tx_hi
);

  `include "pk_defs.vh"
  `include "pk_pat.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer PH_W = PK_RXPH_W;
  localparam integer IDX_W = 10;
  localparam integer BURST_W = 4;
  localparam integer WAIT_W = 7;

  // --------------------------------------------------------------------------
  // Fixed timing choices
  // --------------------------------------------------------------------------
  // Framing at start 40 sees a lane delayed by up to 39 symbols either way.
  // Frames read window intervals f-6 to f-4, so with the gate at RL + 5 an
  // unskewed lane starts at position 40.
  localparam integer DETECT_POS = PK_POS_MAX / 2;
  localparam integer GATE_OFFSET = PK_LAT_FRAME + 2 - DETECT_POS / PK_SYMS;

  // Coarse RX PI codes tried in turn until a lane reads the framing cleanly
  localparam [23:0] COARSE_PI = {6'd48, 6'd16, 6'd32, 6'd0};
  localparam [1:0] COARSE_LAST = 2'd3;

  // Write phase is first found by a coarse sweep of the whole range
  localparam integer COARSE_TX_LOG2 = 4;
  localparam integer COARSE_TX_COUNT = (PK_TXPH_MAX + 1) >> COARSE_TX_LOG2;
  localparam [IDX_W-1:0] COARSE_TX_POINTS = COARSE_TX_COUNT[IDX_W-1:0];
  localparam [PH_W-1:0] COARSE_TX_STEP = 1 << COARSE_TX_LOG2;

  // A burst must reach the pins this many clocks after a code change beyond
  // SETTLE: one for the settings store register, one for a lane that runs
  // early by up to a symbol, one spare.
  localparam integer SETTLE_MARGIN = 3;
  // Busy bits can follow the issue clock by this much
  localparam integer BUSY_LAG = 3;
  // Point results reach the pass flags and the error-free runs in this time
  localparam integer TRACK_LAG = 4;
  // Idle clocks before a step starts, longer than the results pipeline
  localparam [3:0] QUIET_LAST = 4'd7;

  localparam [BURST_W-1:0] FIFO_BURSTS = PK_PAT_FIFO_DEPTH[BURST_W-1:0];
  localparam [PK_GATE_W-1:0] GATE_ADD = GATE_OFFSET[PK_GATE_W-1:0];
  localparam [6:0] MARGIN_ADD = SETTLE_MARGIN[6:0];

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_QUIET = 4'd1;
  localparam [3:0] ST_MODE = 4'd2;
  localparam [3:0] ST_INIT = 4'd3;
  localparam [3:0] ST_WAIT = 4'd4;
  localparam [3:0] ST_WRITE = 4'd5;
  localparam [3:0] ST_WR_DRAIN = 4'd6;
  localparam [3:0] ST_READ = 4'd7;
  localparam [3:0] ST_RESULT = 4'd8;
  localparam [3:0] ST_TRACK = 4'd9;
  localparam [3:0] ST_END = 4'd10;
  localparam [3:0] ST_FINISH = 4'd11;
  localparam [3:0] ST_LOAD = 4'd12;

  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_GATE = 2'd1;
  localparam [1:0] KIND_READ = 2'd2;
  localparam [1:0] KIND_WRITE = 2'd3;

  localparam [2:0] STG_DETECT = 3'd0;
  localparam [2:0] STG_VERIFY = 3'd1;
  localparam [2:0] STG_READ = 3'd2;
  localparam [2:0] STG_COARSE = 3'd3;
  localparam [2:0] STG_FINE = 3'd4;
  localparam [2:0] STG_FLUSH = 3'd5;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic [PH_W-1:0] sat_add;
    input [PH_W-1:0] base;
    input [PH_W-1:0] offset;
    input [PH_W-1:0] limit;
    reg [PH_W:0] sum;
    begin
      sum     = {1'b0, base} + {1'b0, offset};
      sat_add = (sum > {1'b0, limit}) ? limit : sum[PH_W-1:0];
    end
  endfunction

  function automatic [PH_W-1:0] sat_sub;
    input [PH_W-1:0] base;
    input [PH_W-1:0] offset;
    begin
      sat_sub = (base > offset) ? base - offset : {PH_W{1'b0}};
    end
  endfunction

  function automatic [PH_W-1:0] widen;
    input [IDX_W-1:0] value;
    begin
      widen = {{(PH_W - IDX_W) {1'b0}}, value};
    end
  endfunction

  // ==========================================================================
  // Control state
  // ==========================================================================
  reg [3:0] state;
  reg [2:0] stage;
  reg [1:0] kind;
  reg [RXL-1:0] lanes;
  reg [RXL-1:0] found;
  reg [1:0] coarse_sel;
  reg [IDX_W-1:0] point_idx;
  reg [IDX_W-1:0] points;
  reg [PH_W-1:0] half_span;
  reg [WAIT_W-1:0] wait_cnt;
  reg [WAIT_W-1:0] settle_rd;
  reg [WAIT_W-1:0] settle_wr;
  reg [BURST_W-1:0] bursts;
  reg [BURST_W-1:0] cmd_left;
  reg [BURST_W-1:0] res_count;
  reg [BURST_W-1:0] res_expect;
  reg [3:0] quiet_cnt;
  reg frame_arm;
  reg cand_ready;

  reg [RXL*PH_W-1:0] phase;
  reg [RXL*PH_W-1:0] sweep_lo;

  wire take = tim_cmd_valid && tim_cmd_ready;
  wire quit = seq_abort || !own;
  wire tx_stage = (stage == STG_COARSE) || (stage == STG_FINE);
  wire [PH_W-1:0] phase_max = tx_stage ? PK_TXPH_MAX[PH_W-1:0] : PK_RXPH_MAX[PH_W-1:0];
  wire [PH_W-1:0] phase_step = (stage == STG_COARSE) ? COARSE_TX_STEP : {{(PH_W - 1) {1'b0}}, 1'b1};
  wire [1:0] coarse_next = coarse_sel + 1'b1;
  wire [5:0] coarse_pi = COARSE_PI[6*coarse_sel+:6];
  wire [5:0] coarse_pi_next = COARSE_PI[6*coarse_next+:6];
  wire lanes_idle = (aln_busy & lanes) == {RXL{1'b0}};
  wire [BURST_W-1:0] tx_bursts = (bursts > FIFO_BURSTS) ? FIFO_BURSTS : bursts;
  wire [BURST_W-1:0] read_bursts = (stage == STG_DETECT) ? {{(BURST_W - 1) {1'b0}}, 1'b1} :
      (stage == STG_FLUSH) ? FIFO_BURSTS : tx_stage ? tx_bursts : bursts;

  // Crossing level, one eighth of the symbols of a point. It is registered
  // because it reaches every lane's compares, and a stage's first results
  // come long after the stage changes.
  wire [BURST_W-1:0] level_bursts = tx_stage ? tx_bursts : bursts;
  reg [7:0] cross_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_level <= 8'd0;
    end else begin
      cross_level <= {2'd0, level_bursts, 2'b00} + {4'd0, level_bursts};
    end
  end

  // Clocks from a code change to the next command
  wire [6:0] settle_sum = {3'd0, cfg_settle} + MARGIN_ADD;
  wire [6:0] rd_path = {3'd0, cfg_cmd_delay} + {2'd0, cfg_rl};
  wire [6:0] wr_path = {3'd0, cfg_cmd_delay} + {3'd0, cfg_wl};
  wire [6:0] rd_wait = (settle_sum > rd_path) ? settle_sum - rd_path : 7'd0;
  wire [6:0] wr_wait = (settle_sum > wr_path) ? settle_sum - wr_path : 7'd0;

  // ==========================================================================
  // Lane results
  // ==========================================================================
  wire [RXL-1:0] settled;
  reg settled_all;

  // A sweep ends once its last point has passed every lane's pipeline. The
  // flag is registered to keep the lanes' AND off the clear and phase paths.
  // Its lag of one clock is safe because the last point's results enter the
  // lane pipelines several clocks before the step reaches ST_END.
  wire end_go = (state == ST_END) && settled_all;
  wire lane_clear = (state == ST_INIT) || (end_go && stage == STG_COARSE) ||
      (state == ST_TRACK && stage == STG_FLUSH);
  wire res_take = pat_res_valid && (state == ST_READ || state == ST_RESULT);
  wire res_last = (res_count == res_expect - 1'b1);
  wire [RXL-1:0] point_pass;
  wire [RXL*IDX_W-1:0] best_len;
  wire [RXL*IDX_W-1:0] mid_idx;
  wire [RXL*PH_W-1:0] centre;
  wire [RXL*PH_W-1:0] edge_lo;
  wire [RXL*PH_W-1:0] edge_hi;
  wire [RXL-1:0] run_seen;
  wire [RXL-1:0] run_wide;

  genvar l;
  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_lane
      pk_tim_lane u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear      (lane_clear),
          .res_valid  (res_take),
          .res_last   (res_last),
          .res_err    (pat_res_sym_err[PK_ERRCNT_W*l+:PK_ERRCNT_W]),
          .pass_tol   (cfg_pass_tol),
          .cross_level(cross_level),
          .point_idx  (point_idx),
          .sweep_lo   (sweep_lo[PH_W*l+:PH_W]),
          .phase_max  (phase_max),
          .point_pass (point_pass[l]),
          .best_len   (best_len[IDX_W*l+:IDX_W]),
          .mid_idx    (mid_idx[IDX_W*l+:IDX_W]),
          .settled    (settled[l]),
          .centre     (centre[PH_W*l+:PH_W]),
          .edge_lo    (edge_lo[PH_W*l+:PH_W]),
          .edge_hi    (edge_hi[PH_W*l+:PH_W])
      );

      assign run_seen[l] = (best_len[IDX_W*l+:IDX_W] != {IDX_W{1'b0}});
      assign run_wide[l] = run_seen[l] &&
          (best_len[IDX_W*l+:IDX_W] >= {{(IDX_W - 8) {1'b0}}, cfg_min_width});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_all <= 1'b0;
    end else begin
      settled_all <= (settled == {RXL{1'b1}});
    end
  end

  // ==========================================================================
  // Burst start search
  // ==========================================================================
  wire                    cand_valid;
  wire [         RXL-1:0] cand_seen;
  wire [RXL*PK_POS_W-1:0] cand_pos;

  pk_tim_frame u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm         (frame_arm),
      .aln_rx_valid(aln_rx_valid),
      .aln_rx_tag  (aln_rx_tag),
      .aln_rx_sym  (aln_rx_sym),
      .cand_valid  (cand_valid),
      .cand_seen   (cand_seen),
      .cand_pos    (cand_pos)
  );

  // Lanes still searching that saw the burst
  wire [RXL-1:0] verify_lanes = lanes & ~found & cand_seen;
  wire [RXL-1:0] found_next = found | (verify_lanes & point_pass);
  wire           gate_more = ((lanes & ~found_next) != {RXL{1'b0}}) && (coarse_sel != COARSE_LAST);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      stage           <= STG_DETECT;
      kind            <= KIND_NONE;
      lanes           <= {RXL{1'b0}};
      found           <= {RXL{1'b0}};
      coarse_sel      <= 2'd0;
      point_idx       <= {IDX_W{1'b0}};
      points          <= {IDX_W{1'b0}};
      half_span       <= {PH_W{1'b0}};
      wait_cnt        <= {WAIT_W{1'b0}};
      settle_rd       <= {WAIT_W{1'b0}};
      settle_wr       <= {WAIT_W{1'b0}};
      bursts          <= {BURST_W{1'b0}};
      cmd_left        <= {BURST_W{1'b0}};
      res_count       <= {BURST_W{1'b0}};
      res_expect      <= {BURST_W{1'b0}};
      quiet_cnt       <= 4'd0;
      frame_arm       <= 1'b0;
      cand_ready      <= 1'b0;
      tim_cmd_valid   <= 1'b0;
      tim_cmd_op      <= PK_OP_NOP;
      tim_pat_valid   <= 1'b0;
      tim_pat_mode    <= PK_PM_PRBS;
      tim_prb_rxph_en <= {RXL{1'b0}};
      tim_prb_txph_en <= {DQL{1'b0}};
      tim_prb_gate    <= {PK_GATE_W{1'b0}};
      tim_prb_gate_en <= 1'b0;
      tim_ld          <= 1'b0;
      tim_done        <= 1'b0;
      tim_pass        <= {RXL{1'b0}};
    end else if (quit && state != ST_IDLE) begin
      // Abort drops every probe at once and gives no done
      state           <= ST_IDLE;
      tim_cmd_valid   <= 1'b0;
      tim_pat_valid   <= 1'b0;
      tim_prb_rxph_en <= {RXL{1'b0}};
      tim_prb_txph_en <= {DQL{1'b0}};
      tim_prb_gate_en <= 1'b0;
      tim_ld          <= 1'b0;
      tim_done        <= 1'b0;
      frame_arm       <= 1'b0;
      cmd_left        <= {BURST_W{1'b0}};
    end else begin
      tim_done  <= 1'b0;
      tim_ld    <= 1'b0;
      frame_arm <= 1'b0;

      // Command offer, held until taken
      if (take) begin
        cmd_left      <= cmd_left - 1'b1;
        tim_cmd_valid <= (cmd_left != {{(BURST_W - 1) {1'b0}}, 1'b1});
      end

      // Results of the point in flight
      if (res_take) begin
        res_count <= res_count + 1'b1;
      end
      if (frame_arm) begin
        cand_ready <= 1'b0;
      end else if (cand_valid) begin
        cand_ready <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (seq_start && own) begin
            state <= ST_QUIET;
            quiet_cnt <= 4'd0;
            lanes <= seq_lanes;
            found <= {RXL{1'b0}};
            bursts    <= (cfg_bursts_pp == {BURST_W{1'b0}}) ?
                {{(BURST_W - 1) {1'b0}}, 1'b1} : cfg_bursts_pp;
            settle_rd <= rd_wait;
            settle_wr <= wr_wait;
            case (seq_step)
              PK_STEP_GATE: begin
                kind         <= KIND_GATE;
                tim_pat_mode <= PK_PM_FRAME;
              end
              PK_STEP_RDPH, PK_STEP_RDPH2: begin
                kind         <= KIND_READ;
                tim_pat_mode <= PK_PM_PRBS;
                half_span    <= {{(PH_W - IDX_W) {1'b0}}, cfg_rd_span >> 1};
              end
              PK_STEP_WRPH: begin
                kind         <= KIND_WRITE;
                tim_pat_mode <= PK_PM_LOOP;
                half_span    <= {{(PH_W - IDX_W) {1'b0}}, cfg_wr_span >> 1};
                lanes        <= seq_lanes & {{(RXL - DQL) {1'b0}}, {DQL{1'b1}}};
              end
              default: begin
                kind <= KIND_NONE;
              end
            endcase
          end
        end

        // No burst of an earlier owner may still be on its way
        ST_QUIET: begin
          if (aln_busy != {RXL{1'b0}} || pat_res_valid) begin
            quiet_cnt <= 4'd0;
          end else if (quiet_cnt == QUIET_LAST) begin
            if (kind == KIND_NONE) begin
              state    <= ST_IDLE;
              tim_pass <= {RXL{1'b0}};
              tim_done <= 1'b1;
            end else begin
              state         <= ST_MODE;
              tim_pat_valid <= 1'b1;
            end
          end else begin
            quiet_cnt <= quiet_cnt + 1'b1;
          end
        end

        ST_MODE: begin
          if (pat_mode_done) begin
            tim_pat_valid <= 1'b0;
            state         <= ST_INIT;
          end
        end

        // First probes of the step
        ST_INIT: begin
          state      <= ST_WAIT;
          point_idx  <= {IDX_W{1'b0}};
          coarse_sel <= 2'd0;
          case (kind)
            KIND_GATE: begin
              stage           <= STG_DETECT;
              wait_cnt        <= settle_rd;
              tim_prb_gate    <= {1'b0, cfg_rl} + GATE_ADD;
              tim_prb_gate_en <= 1'b1;
              tim_prb_rxph_en <= lanes;
            end
            KIND_READ: begin
              stage           <= STG_READ;
              wait_cnt        <= settle_rd;
              points          <= (cfg_rd_span == 10'd0) ? 10'd1 : cfg_rd_span;
              tim_prb_rxph_en <= lanes;
            end
            // Bursts that an aborted step left in the DRAM's training FIFO
            // are read out first, so every point reads its own writes.
            default: begin
              stage           <= STG_FLUSH;
              wait_cnt        <= {WAIT_W{1'b0}};
              points          <= COARSE_TX_POINTS;
              tim_prb_txph_en <= lanes[DQL-1:0];
            end
          endcase
        end

        ST_WAIT: begin
          if (wait_cnt != {WAIT_W{1'b0}}) begin
            wait_cnt <= wait_cnt - 1'b1;
          end else if (tx_stage) begin
            state         <= ST_WRITE;
            cmd_left      <= tx_bursts;
            tim_cmd_valid <= 1'b1;
            tim_cmd_op    <= PK_OP_WRTR;
          end else begin
            state         <= ST_READ;
            cmd_left      <= read_bursts;
            tim_cmd_valid <= 1'b1;
            tim_cmd_op    <= PK_OP_RDTR;
            res_count     <= {BURST_W{1'b0}};
            res_expect    <= read_bursts;
            frame_arm     <= (stage == STG_DETECT);
          end
        end

        // WRTRs back to back, then their bursts leave the pins
        ST_WRITE: begin
          if (!tim_cmd_valid) begin
            state    <= ST_WR_DRAIN;
            wait_cnt <= BUSY_LAG[WAIT_W-1:0];
          end
        end

        ST_WR_DRAIN: begin
          if (wait_cnt != {WAIT_W{1'b0}}) begin
            wait_cnt <= wait_cnt - 1'b1;
          end else if (lanes_idle) begin
            state         <= ST_READ;
            cmd_left      <= read_bursts;
            tim_cmd_valid <= 1'b1;
            tim_cmd_op    <= PK_OP_RDTR;
            res_count     <= {BURST_W{1'b0}};
            res_expect    <= read_bursts;
          end
        end

        ST_READ: begin
          if (!tim_cmd_valid) begin
            state <= ST_RESULT;
          end
        end

        ST_RESULT: begin
          if (res_count == res_expect && lanes_idle) begin
            state    <= ST_TRACK;
            wait_cnt <= TRACK_LAG[WAIT_W-1:0];
          end
        end

        ST_TRACK: begin
          if (wait_cnt != {WAIT_W{1'b0}}) begin
            wait_cnt <= wait_cnt - 1'b1;
          end else if (stage == STG_DETECT) begin
            if (cand_ready) begin
              state    <= ST_WAIT;
              stage    <= STG_VERIFY;
              wait_cnt <= settle_rd;
            end
          end else if (stage == STG_FLUSH) begin
            state    <= ST_WAIT;
            stage    <= STG_COARSE;
            wait_cnt <= settle_wr;
          end else if (stage == STG_VERIFY) begin
            found <= found_next;
            if (!gate_more) begin
              state <= ST_FINISH;
            end else begin
              state      <= ST_WAIT;
              stage      <= STG_DETECT;
              wait_cnt   <= settle_rd;
              coarse_sel <= coarse_next;
            end
          end else if (point_idx == points - 1'b1) begin
            state <= ST_END;
          end else begin
            state     <= ST_WAIT;
            point_idx <= point_idx + 1'b1;
            wait_cnt  <= tx_stage ? settle_wr : settle_rd;
          end
        end

        ST_END: begin
          if (end_go) begin
            if (stage == STG_COARSE) begin
              state           <= ST_WAIT;
              stage           <= STG_FINE;
              wait_cnt        <= settle_wr;
              point_idx       <= {IDX_W{1'b0}};
              points          <= (cfg_wr_span == 10'd0) ? 10'd1 : cfg_wr_span;
              lanes           <= lanes & run_seen;
              tim_prb_txph_en <= lanes[DQL-1:0] & run_seen[DQL-1:0];
            end else begin
              state <= ST_FINISH;
              found <= lanes & run_wide;
            end
          end
        end

        // Failing lanes return to live before the load
        ST_FINISH: begin
          state    <= ST_LOAD;
          tim_ld   <= 1'b1;
          tim_pass <= found & lanes;
          if (kind == KIND_WRITE) begin
            tim_prb_txph_en <= found[DQL-1:0] & lanes[DQL-1:0];
          end else begin
            tim_prb_rxph_en <= found & lanes;
          end
        end

        ST_LOAD: begin
          state           <= ST_IDLE;
          tim_done        <= 1'b1;
          tim_prb_rxph_en <= {RXL{1'b0}};
          tim_prb_txph_en <= {DQL{1'b0}};
          tim_prb_gate_en <= 1'b0;
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Lane phases
  // ==========================================================================
  // Every write below happens in a state that follows a busy check of the
  // lanes, so a probe never moves under a burst. An abort is not decoded
  // here, to keep the abort input off the enables of every phase register.
  // The probes are dropped in the clock of the abort, and every step sets
  // its phases afresh.
  integer p;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase    <= {RXL{PK_RXPH_RESET}};
      sweep_lo <= {RXL * PH_W{1'b0}};
    end else begin
      for (p = 0; p < RXL; p = p + 1) begin
        case (state)
          // The read sweep's start is taken from the live phase while the
          // pattern mode is set, to keep the subtracter off the path from the
          // live phase input to the phase. Live settings hold between steps.
          ST_MODE: begin
            if (kind == KIND_READ) begin
              sweep_lo[PH_W*p+:PH_W] <= sat_sub(upd_live_rxph[PH_W*p+:PH_W], half_span);
            end
          end
          ST_INIT: begin
            if (kind == KIND_GATE) begin
              phase[PH_W*p+:PH_W] <= {DETECT_POS[PK_POS_W-1:0], COARSE_PI[5:0]};
            end else if (kind == KIND_READ) begin
              phase[PH_W*p+:PH_W] <= sweep_lo[PH_W*p+:PH_W];
            end else begin
              phase[PH_W*p+:PH_W]    <= {PH_W{1'b0}};
              sweep_lo[PH_W*p+:PH_W] <= {PH_W{1'b0}};
            end
          end
          ST_TRACK: begin
            if (wait_cnt == {WAIT_W{1'b0}}) begin
              if (stage == STG_DETECT) begin
                if (cand_ready && verify_lanes[p]) begin
                  phase[PH_W*p+:PH_W] <= {cand_pos[PK_POS_W*p+:PK_POS_W], coarse_pi};
                end
              end else if (stage == STG_VERIFY) begin
                if (gate_more && lanes[p] && !found_next[p]) begin
                  phase[PH_W*p+:PH_W] <= {DETECT_POS[PK_POS_W-1:0], coarse_pi_next};
                end
              end else if (stage != STG_FLUSH && point_idx != points - 1'b1) begin
                phase[PH_W*p+:PH_W] <= sat_add(phase[PH_W*p+:PH_W], phase_step, phase_max);
              end
            end
          end
          ST_END: begin
            if (end_go && stage == STG_COARSE) begin
              phase[PH_W*p+:PH_W] <= sat_sub(
                  widen(mid_idx[IDX_W*p+:IDX_W]) << COARSE_TX_LOG2, half_span
              );
              sweep_lo[PH_W*p+:PH_W] <= sat_sub(
                  widen(mid_idx[IDX_W*p+:IDX_W]) << COARSE_TX_LOG2, half_span
              );
            end else if (end_go && run_wide[p]) begin
              phase[PH_W*p+:PH_W] <= centre[PH_W*p+:PH_W];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Eye edges
  // ==========================================================================
  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_edge_rx_lo <= {RXL * PH_W{1'b0}};
      tim_edge_rx_hi <= {RXL * PH_W{1'b0}};
      tim_edge_tx_lo <= {DQL * PK_TXPH_W{1'b0}};
      tim_edge_tx_hi <= {DQL * PK_TXPH_W{1'b0}};
    end else if (end_go && !quit) begin
      for (q = 0; q < RXL; q = q + 1) begin
        if (lanes[q] && stage == STG_READ) begin
          tim_edge_rx_lo[PH_W*q+:PH_W] <= run_seen[q] ? edge_lo[PH_W*q+:PH_W] : {PH_W{1'b0}};
          tim_edge_rx_hi[PH_W*q+:PH_W] <= run_seen[q] ? edge_hi[PH_W*q+:PH_W] : {PH_W{1'b0}};
        end
      end
      for (q = 0; q < DQL; q = q + 1) begin
        if (lanes[q] && stage == STG_FINE) begin
          tim_edge_tx_lo[PK_TXPH_W*q+:PK_TXPH_W] <= run_seen[q] ?
              edge_lo[PH_W*q+:PK_TXPH_W] : {PK_TXPH_W{1'b0}};
          tim_edge_tx_hi[PK_TXPH_W*q+:PK_TXPH_W] <= run_seen[q] ?
              edge_hi[PH_W*q+:PK_TXPH_W] : {PK_TXPH_W{1'b0}};
        end
      end
    end
  end

  // ==========================================================================
  // Probe outputs
  // ==========================================================================
  genvar t;
  generate
    for (t = 0; t < DQL; t = t + 1) begin : g_tx_probe
      assign tim_prb_txph[PK_TXPH_W*t+:PK_TXPH_W] = phase[PH_W*t+:PK_TXPH_W];
    end
  endgenerate

  assign tim_prb_rxph   = phase;
  assign tim_prb_thu    = upd_live_thu;
  assign tim_prb_thu_en = {RXL{1'b0}};
  assign tim_prb_thl    = upd_live_thl;
  assign tim_prb_thl_en = {RXL{1'b0}};
  assign tim_cmd_addr   = {PK_ADDR_W{1'b0}};

endmodule
