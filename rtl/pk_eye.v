// ============================================================================
// pk_eye.v : threshold-by-phase eye scan into the result RAM
// ============================================================================

module pk_eye (
    input wire clk,
    input wire rst_n,

    // Step control
    input  wire own,
    input  wire seq_start,
    input  wire seq_abort,
    output reg  eye_done,
    output wire eye_busy,

    // Software requests and outcome
    input  wire        reg_eye_start,
    input  wire        reg_eye_abort,
    input  wire        seq_init_complete,
    input  wire [17:0] seq_lane_dead,
    input  wire [ 1:0] upd_retrain_state,
    output wire        eye_accept,
    output reg         eye_irq,
    output wire [15:0] eye_status,

    // Configuration
    input wire [3:0] cfg_settle,
    input wire [3:0] cfg_cmd_delay,
    input wire [4:0] cfg_rl,
    input wire [4:0] cfg_eye_lane,
    input wire       cfg_eye_lower,
    input wire [3:0] cfg_eye_bursts,

    // Lane state and burst results
    input wire [ 17:0] aln_busy,
    input wire         pat_mode_done,
    input wire         pat_res_valid,
    input wire [107:0] pat_res_up_err,
    input wire [107:0] pat_res_lo_err,
    input wire [233:0] upd_live_rxph,
    input wire [125:0] upd_live_thu,
    input wire [125:0] upd_live_thl,

    // Commands and pattern mode
    output wire        eye_cmd_valid,
    output wire [ 2:0] eye_cmd_op,
    output wire [31:0] eye_cmd_addr,
    input  wire        eye_cmd_ready,
    output wire        eye_pat_valid,
    output wire [ 1:0] eye_pat_mode,

    // Probes
    output wire [233:0] eye_prb_rxph,
    output wire [ 17:0] eye_prb_rxph_en,
    output wire [125:0] eye_prb_thu,
    output wire [ 17:0] eye_prb_thu_en,
    output wire [125:0] eye_prb_thl,
    output wire [ 17:0] eye_prb_thl_en,

    // Result RAM window
    input  wire        reg_eye_rd,
    input  wire [10:0] reg_eye_addr,
    output wire [31:0] eye_rd_data
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;

  // Scan size: 64 phases around the live phase by 128 codes
  localparam [31:0] PHASES = 64;
  localparam [31:0] HALF_SPAN = 32;
  localparam integer RAM_WORDS = 2048;
  localparam integer RAM_W = 32;
  localparam [7:0] CNT_MAX = 8'd255;

  localparam [31:0] RXPH_MAX32 = PK_RXPH_MAX;

  // A burst reaches the pins CMD_DELAY + RL clocks after its RDTR, so only
  // the part of SETTLE not covered by that flight is waited before the first
  // RDTR of a point. The margin covers the settings store register, a lane
  // that runs early by up to a symbol, and one spare clock.
  localparam [5:0] SETTLE_MARGIN = 6'd3;

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_MODE = 4'd1;
  localparam [3:0] S_SET = 4'd2;
  localparam [3:0] S_SETTLE = 4'd3;
  localparam [3:0] S_ISSUE = 4'd4;
  localparam [3:0] S_WAIT = 4'd5;
  localparam [3:0] S_STORE = 4'd6;
  localparam [3:0] S_DONE = 4'd7;
  localparam [3:0] S_DRAIN = 4'd8;

  // Outcome of the last request
  localparam [1:0] RES_COMPLETE = 2'd1;
  localparam [1:0] RES_ABORTED = 2'd2;
  localparam [1:0] RES_REFUSED = 2'd3;

  localparam [1:0] RETRAIN_WAITING = 2'd1;

  reg     [ 3:0] state_q;
  reg     [ 4:0] lane_q;
  reg            lower_q;
  reg     [ 3:0] bursts_q;
  reg     [12:0] base_q;
  reg     [ 5:0] phase_q;
  reg     [ 6:0] code_q;
  reg     [ 4:0] settle_q;
  reg     [ 3:0] issued_q;
  reg     [ 3:0] seen_q;
  reg     [ 7:0] count_q;
  reg     [23:0] pack_q;
  reg            prb_en_q;
  reg     [12:0] prb_rxph_q;
  reg     [ 6:0] prb_code_q;
  reg            pend_q;
  reg            run_q;
  reg            stop_q;
  reg     [ 1:0] result_q;
  reg     [ 1:0] end_result_q;

  // ==========================================================================
  // Lane selection
  // ==========================================================================
  reg     [12:0] live_rxph_sel;
  reg     [ 5:0] up_err_sel;
  reg     [ 5:0] lo_err_sel;
  reg            busy_sel;
  reg            cfg_dead;
  integer        li;

  always @(*) begin
    live_rxph_sel = PK_RXPH_RESET;
    up_err_sel    = 6'd0;
    lo_err_sel    = 6'd0;
    busy_sel      = 1'b0;
    cfg_dead      = 1'b1;
    for (li = 0; li < RXL; li = li + 1) begin
      if ({27'd0, lane_q} == li) begin
        live_rxph_sel = upd_live_rxph[li*13+:13];
        up_err_sel    = pat_res_up_err[li*6+:6];
        lo_err_sel    = pat_res_lo_err[li*6+:6];
        busy_sel      = aln_busy[li];
      end
      if ({27'd0, cfg_eye_lane} == li) begin
        cfg_dead = seq_lane_dead[li];
      end
    end
  end

  // Phase of the current point, saturated to the valid range
  wire [13:0] phase_sum = {1'b0, base_q} + {8'd0, phase_q};
  wire [13:0] phase_off = HALF_SPAN[13:0];
  wire [13:0] phase_lo = (phase_sum > phase_off) ? phase_sum - phase_off : 14'd0;
  wire [12:0] point_rxph = (phase_lo > RXPH_MAX32[13:0]) ? RXPH_MAX32[12:0] : phase_lo[12:0];

  wire [ 5:0] burst_err = lower_q ? lo_err_sel : up_err_sel;
  wire [ 8:0] count_sum = {1'b0, count_q} + {3'd0, burst_err};
  wire [ 7:0] count_next = count_sum[8] ? CNT_MAX : count_sum[7:0];

  wire [ 5:0] settle_sum = {2'd0, cfg_settle} + SETTLE_MARGIN;
  wire [ 5:0] flight = {2'd0, cfg_cmd_delay} + {1'b0, cfg_rl};
  wire [ 4:0] settle_left = (settle_sum > flight) ? settle_sum[4:0] - flight[4:0] : 5'd0;

  wire        last_code = (code_q == 7'd127);
  wire        last_phase = (phase_q == PHASES[5:0] - 6'd1);

  // ==========================================================================
  // Requests
  // ==========================================================================
  // A request is taken only when none is pending or running, so a second
  // EYE_START never queues a second window.
  wire        start_free = reg_eye_start && !pend_q && !run_q;
  wire        start_ok = seq_init_complete && !cfg_dead;
  wire        refuse_now = start_free && !start_ok;

  assign eye_accept = start_free && start_ok;

  // A retrain waiting for its grant stops the scan, like a software abort
  wire        stop_now = stop_q || (reg_eye_abort && (pend_q || run_q)) ||
      (run_q && upd_retrain_state == RETRAIN_WAITING);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= 1'b0;
      run_q    <= 1'b0;
      stop_q   <= 1'b0;
      result_q <= 2'd0;
      eye_irq  <= 1'b0;
    end else begin
      eye_irq <= refuse_now || (state_q == S_DONE && !seq_abort);

      if (eye_accept) begin
        pend_q <= 1'b1;
      end else if (seq_start) begin
        pend_q <= 1'b0;
      end

      if (seq_start) begin
        run_q <= 1'b1;
      end else if (eye_done) begin
        run_q <= 1'b0;
      end

      if (eye_done) begin
        stop_q <= 1'b0;
      end else begin
        stop_q <= stop_now;
      end

      if (refuse_now) begin
        result_q <= RES_REFUSED;
      end else if (eye_done) begin
        result_q <= end_result_q;
      end
    end
  end

  // An accepted request shows as pending in the clock it is taken, so a read
  // right behind the EYE_START write sees it
  wire pend_now = pend_q || eye_accept;

  assign eye_status = {2'd0, lower_q, lane_q, 3'd0, pend_now, 2'd0, result_q};

  // ==========================================================================
  // Scan control
  // ==========================================================================
  wire        ram_we = (state_q == S_STORE) && (code_q[1:0] == 2'b11);
  wire [10:0] ram_waddr = {phase_q, code_q[6:2]};
  wire [31:0] ram_wdata = {count_q, pack_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= S_IDLE;
      lane_q       <= 5'd0;
      lower_q      <= 1'b0;
      bursts_q     <= 4'd1;
      base_q       <= PK_RXPH_RESET;
      phase_q      <= 6'd0;
      code_q       <= 7'd0;
      settle_q     <= 5'd0;
      issued_q     <= 4'd0;
      seen_q       <= 4'd0;
      count_q      <= 8'd0;
      pack_q       <= 24'd0;
      prb_en_q     <= 1'b0;
      prb_rxph_q   <= PK_RXPH_RESET;
      prb_code_q   <= 7'd0;
      end_result_q <= RES_COMPLETE;
      eye_done     <= 1'b0;
    end else begin
      eye_done <= 1'b0;

      if (seq_abort && state_q != S_IDLE) begin
        state_q  <= S_IDLE;
        prb_en_q <= 1'b0;
      end else begin
        case (state_q)
          S_IDLE: begin
            if (seq_start && own) begin
              lane_q       <= cfg_eye_lane;
              lower_q      <= cfg_eye_lower;
              bursts_q     <= (cfg_eye_bursts == 4'd0) ? 4'd1 : cfg_eye_bursts;
              phase_q      <= 6'd0;
              code_q       <= 7'd0;
              end_result_q <= RES_COMPLETE;
              state_q      <= S_MODE;
              if (stop_now) begin
                end_result_q <= RES_ABORTED;
                state_q      <= S_DONE;
              end else if (!start_ok) begin
                end_result_q <= RES_REFUSED;
                state_q      <= S_DONE;
              end
            end
          end

          // Latch the live phase once the lane is known. The mode request is
          // finished even on a stop, so the pattern engine's writes complete.
          S_MODE: begin
            base_q <= live_rxph_sel;
            if (pat_mode_done) begin
              state_q <= S_SET;
            end
          end

          S_SET: begin
            if (stop_now) begin
              end_result_q <= RES_ABORTED;
              state_q      <= S_DONE;
            end else if (!busy_sel) begin
              prb_en_q   <= 1'b1;
              prb_rxph_q <= point_rxph;
              prb_code_q <= code_q;
              settle_q   <= settle_left;
              issued_q   <= 4'd0;
              seen_q     <= 4'd0;
              count_q    <= 8'd0;
              state_q    <= S_SETTLE;
            end
          end

          S_SETTLE: begin
            if (stop_now) begin
              end_result_q <= RES_ABORTED;
              state_q      <= S_DONE;
            end else if (settle_q == 5'd0) begin
              state_q <= S_ISSUE;
            end else begin
              settle_q <= settle_q - 5'd1;
            end
          end

          S_ISSUE: begin
            if (pat_res_valid) begin
              count_q <= count_next;
              seen_q  <= seen_q + 4'd1;
            end
            if (eye_cmd_valid && eye_cmd_ready) begin
              issued_q <= issued_q + 4'd1;
              if (issued_q + 4'd1 == bursts_q) begin
                state_q <= S_WAIT;
              end
            end else if (stop_q) begin
              end_result_q <= RES_ABORTED;
              state_q      <= S_DRAIN;
            end
          end

          S_WAIT: begin
            if (pat_res_valid) begin
              count_q <= count_next;
              seen_q  <= seen_q + 4'd1;
              if (seen_q + 4'd1 == bursts_q) begin
                state_q <= S_STORE;
              end
            end
          end

          S_STORE: begin
            pack_q <= {count_q, pack_q[23:8]};
            code_q <= code_q + 7'd1;
            if (last_code) begin
              phase_q <= phase_q + 6'd1;
            end
            state_q <= (last_code && last_phase) ? S_DONE : S_SET;
          end

          // Results of the bursts already issued still arrive after a stop
          S_DRAIN: begin
            if (pat_res_valid) begin
              seen_q <= seen_q + 4'd1;
            end
            if (seen_q + {3'd0, pat_res_valid} == issued_q) begin
              state_q <= S_DONE;
            end
          end

          S_DONE: begin
            prb_en_q <= 1'b0;
            eye_done <= 1'b1;
            state_q  <= S_IDLE;
          end

          default: state_q <= S_IDLE;
        endcase
      end
    end
  end

  assign eye_busy      = run_q || (state_q != S_IDLE);

  // ==========================================================================
  // Commands and pattern mode
  // ==========================================================================
  assign eye_cmd_valid = (state_q == S_ISSUE) && own && !stop_q;
  assign eye_cmd_op    = PK_OP_RDTR;
  assign eye_cmd_addr  = 32'd0;
  assign eye_pat_valid = (state_q == S_MODE) && own;
  assign eye_pat_mode  = PK_PM_PRBS;

  // ==========================================================================
  // Probes
  // ==========================================================================
  genvar gl;
  generate
    for (gl = 0; gl < RXL; gl = gl + 1) begin : g_prb
      wire hit = prb_en_q && ({27'd0, lane_q} == gl);

      assign eye_prb_rxph[gl*13+:13] = hit ? prb_rxph_q : upd_live_rxph[gl*13+:13];
      assign eye_prb_thu[gl*7+:7]    = hit ? prb_code_q : upd_live_thu[gl*7+:7];
      assign eye_prb_thl[gl*7+:7]    = hit ? prb_code_q : upd_live_thl[gl*7+:7];
      assign eye_prb_rxph_en[gl]     = hit;
      assign eye_prb_thu_en[gl]      = hit & ~lower_q;
      assign eye_prb_thl_en[gl]      = hit & lower_q;
    end
  endgenerate

  // ==========================================================================
  // Result RAM
  // ==========================================================================
  // The port is shared: the scan writes, and software reads only while no
  // scan runs (the register unit refuses reads during a scan).
  wire        ram_ce = ram_we | (reg_eye_rd & ~eye_busy);
  wire [10:0] ram_addr = ram_we ? ram_waddr : reg_eye_addr;

  pk_ram_sp #(
      .DEPTH(RAM_WORDS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(eye_rd_data)
  );

endmodule
