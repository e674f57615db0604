// ============================================================================
// pk_reg_write.v : APB write decode and register file
// ============================================================================

module pk_reg_write #(
    parameter integer PK_EYESCAN_EN = 1,
    parameter integer PK_TRACKER_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // APB3
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    output wire        pready,

    // Configuration
    output wire [ 3:0] cfg_cmd_delay,
    output wire [ 4:0] cfg_rl,
    output wire [ 3:0] cfg_wl,
    output wire [ 3:0] cfg_wcrcl,
    output wire [ 3:0] cfg_settle,
    output wire [15:0] cfg_trefi,
    output wire [15:0] cfg_trfc,
    output wire [15:0] cfg_resp_timeout,
    output wire [ 7:0] cfg_win_deadline,
    output wire [ 3:0] cfg_ack_latency,
    output wire [15:0] cfg_backoff,
    output wire [15:0] cfg_min_interval,
    output wire [ 3:0] cfg_retrain_limit,
    output wire [17:0] cfg_term_en,
    output wire [ 8:1] cfg_step_en,
    output wire [ 3:0] cfg_restart_step,
    output wire [ 3:0] cfg_bursts_pp,
    output wire [ 7:0] cfg_pass_tol,
    output wire [ 3:0] cfg_retries,
    output wire [ 7:0] cfg_min_width,
    output wire [ 6:0] cfg_half_level,
    output wire [ 9:0] cfg_rd_span,
    output wire [ 9:0] cfg_wr_span,
    output wire        cfg_agg_en,
    output wire [17:0] cfg_victim_mask,
    output wire        cfg_trk_en,
    output wire [ 2:0] cfg_trk_hyst,
    output wire [ 7:0] cfg_trk_margin,
    output wire [ 3:0] cfg_trk_floor,
    output wire [ 7:0] cfg_trk_range,
    output wire [ 7:0] cfg_rb_margin,
    output wire [ 3:0] cfg_bucket_log2,
    output wire        cfg_alarm_en,
    output wire [15:0] cfg_lane_alarm,
    output wire [15:0] cfg_slice_alarm,
    output wire [ 4:0] cfg_eye_lane,
    output wire        cfg_eye_lower,
    output wire [ 3:0] cfg_eye_bursts,

    // Requests
    output reg reg_train_start,
    output reg reg_restore_start,
    output reg reg_update_req,
    output reg reg_eye_start,
    output reg reg_mon_clear,
    output reg reg_eye_abort,

    // Overrides and restore values
    output wire [  4:0] reg_ov_lane,
    output wire         reg_ov_we_rx,
    output wire         reg_ov_we_tx,
    output wire [ 31:0] reg_ov_data,
    output wire [233:0] reg_rs_rxph,
    output wire [125:0] reg_rs_thu,
    output wire [125:0] reg_rs_thl,
    output wire [159:0] reg_rs_txph,
    output wire [  5:0] reg_rs_gate,
    output wire [125:0] reg_rs_edge_up_lo,
    output wire [125:0] reg_rs_edge_up_hi,
    output wire [125:0] reg_rs_edge_lo_lo,
    output wire [125:0] reg_rs_edge_lo_hi,
    output wire [233:0] reg_rs_edge_rx_lo,
    output wire [233:0] reg_rs_edge_rx_hi,
    output wire [159:0] reg_rs_edge_tx_lo,
    output wire [159:0] reg_rs_edge_tx_hi,

    // Register words
    output wire [31:0] train_cfg_q,
    output wire [31:0] timing_q,
    output wire [31:0] refresh_q,
    output wire [31:0] phyupd_q,
    output wire [31:0] phyupd_time_q,
    output wire [31:0] term_q,
    output wire [31:0] retrain_q,
    output wire [31:0] sweep_q,
    output wire [31:0] span_q,
    output wire [31:0] pattern_q,
    output wire [31:0] victim_q,
    output wire [31:0] restore_gate_q,
    output wire [31:0] track_q,
    output wire [31:0] verify_q,
    output wire [31:0] mon_cfg_q,
    output wire [31:0] lane_alarm_q,
    output wire [31:0] slice_alarm_q,
    output wire [31:0] eye_cfg_q,
    output wire [31:0] irq_enable_q,

    // Event clears
    output wire [10:0] irq_clr,
    output wire [ 4:0] proto_clr
);

  `include "pk_defs.vh"
  `include "pk_reg_map.vh"

  // Reset values
  localparam [31:0] RST_TRAIN_CFG = 32'h0002_11FE;
  localparam [31:0] RST_TIMING = 32'h0404_2084;
  localparam [31:0] RST_REFRESH = 32'h00A0_0400;
  localparam [31:0] RST_PHYUPD = 32'h0440_0100;
  localparam [31:0] RST_PHYUPD_TIME = 32'h0400_0400;
  localparam [31:0] RST_TERM = 32'h0003_FFFF;
  localparam [31:0] RST_RETRAIN = 32'h0000_0003;
  localparam [31:0] RST_SWEEP = 32'h0180_800F;
  localparam [31:0] RST_SPAN = 32'h0080_0080;
  localparam [31:0] RST_TRACK = 32'h0040_2035;
  localparam [31:0] RST_VERIFY = 32'h0000_0002;
  localparam [31:0] RST_MON_CFG = 32'h0000_010A;
  localparam [31:0] RST_LANE_ALARM = 32'h0000_0040;
  localparam [31:0] RST_SLICE_ALARM = 32'h0000_0100;

  // Writable bits of each RW register
  localparam [31:0] M_TRAIN_CFG = 32'h000F_F1FE;
  localparam [31:0] M_TIMING = 32'h0F0F_F1FF;
  localparam [31:0] M_REFRESH = 32'hFFFF_FFFF;
  localparam [31:0] M_PHYUPD = 32'h0FFF_FFFF;
  localparam [31:0] M_PHYUPD_TIME = 32'hFFFF_FFFF;
  localparam [31:0] M_TERM = 32'h0003_FFFF;
  localparam [31:0] M_RETRAIN = 32'h0000_000F;
  localparam [31:0] M_SWEEP = 32'h07FF_FFFF;
  localparam [31:0] M_SPAN = 32'h03FF_03FF;
  localparam [31:0] M_PATTERN = 32'h0000_0001;
  localparam [31:0] M_VICTIM = 32'h0003_FFFF;
  localparam [31:0] M_GATE = 32'h0000_003F;
  localparam [31:0] M_TRACK = 32'h00FF_FFFF;
  localparam [31:0] M_VERIFY = 32'h0000_00FF;
  localparam [31:0] M_MON_CFG = 32'h0000_010F;
  localparam [31:0] M_ALARM_LEVEL = 32'h0000_FFFF;
  localparam [31:0] M_EYE_CFG = 32'h0000_F11F;
  localparam [31:0] M_IRQ = 32'h0000_07FF;
  localparam [31:0] M_PROTO = 32'h0000_001F;

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;

  localparam [31:0] DQL_LANES = PK_DQ_LANES;

  // TIMING field ranges. WCRCL has the range of WL.
  localparam [3:0] TIMING_DELAY_MIN = 4'd1;
  localparam [3:0] TIMING_DELAY_MAX = 4'd8;
  localparam [4:0] TIMING_RL_MIN = 5'd4;
  localparam [4:0] TIMING_RL_MAX = 5'd16;
  localparam [3:0] TIMING_WL_MIN = 4'd1;
  localparam [3:0] TIMING_WL_MAX = 4'd8;

  // The DFI input register adds one clock to the command path
  localparam [31:0] WR_PATH = PK_LAT_WR_AFE;

  // ==========================================================================
  // APB phases
  // ==========================================================================
  reg  ready_q;
  wire setup_ph = psel & ~penable;
  wire access_ph = psel & penable & ready_q;
  wire wr_en = access_ph & pwrite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;

  // Writes decode the address captured in the setup phase, which APB holds
  // through the access phase, so paddr reaches no write enable directly.
  reg [15:0] wr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= 16'd0;
    end else if (setup_ph) begin
      wr_addr_q <= paddr;
    end
  end

  wire [4:0] wr_block = wr_addr_q[10:6];
  wire       wr_in_lanes = (wr_addr_q[15:11] == 5'd0) &&
                           (wr_block >= PK_LANE_BLOCK_FIRST) &&
                           (wr_block <= PK_LANE_BLOCK_LAST);
  wire [4:0] wr_lane_idx = wr_block - PK_LANE_BLOCK_FIRST;
  wire [5:0] wr_lane_off = wr_addr_q[5:0];
  wire wr_in_eye = (wr_addr_q[15:13] == 3'b100) && (wr_addr_q[1:0] == 2'b00);
  wire wr_is_tx_lane = (wr_lane_idx < DQL_LANES[4:0]);

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  wire glb_wr = wr_en & ~wr_in_lanes & ~wr_in_eye;

  // Timing and refresh writes with a field out of range are refused
  wire [3:0] wr_cmd_delay = pwdata[3:0];
  wire [4:0] wr_rl = pwdata[8:4];
  wire [3:0] wr_wl = pwdata[15:12];
  wire [3:0] wr_wcrcl = pwdata[19:16];
  wire [4:0] wr_wrlat_sum = {1'b0, wr_cmd_delay} + {1'b0, wr_wl};

  wire timing_ok = (wr_cmd_delay >= TIMING_DELAY_MIN) && (wr_cmd_delay <= TIMING_DELAY_MAX) &&
                   (wr_rl >= TIMING_RL_MIN) && (wr_rl <= TIMING_RL_MAX) &&
                   (wr_wl >= TIMING_WL_MIN) && (wr_wl <= TIMING_WL_MAX) &&
                   (wr_wcrcl >= TIMING_WL_MIN) && (wr_wcrcl <= TIMING_WL_MAX) &&
                   (wr_wrlat_sum >= WR_PATH[4:0]);
  wire refresh_ok = (pwdata[15:0] != 16'd0) && (pwdata[31:16] != 16'd0);

  // Only the writable bits are flops, so no register holds a constant. The
  // words are listed from the last to the first.
  localparam integer CFG_N = 19;
  localparam integer C_TRAIN_CFG = 0;
  localparam integer C_TIMING = 1;
  localparam integer C_REFRESH = 2;
  localparam integer C_PHYUPD = 3;
  localparam integer C_PHYUPD_TIME = 4;
  localparam integer C_TERM = 5;
  localparam integer C_RETRAIN = 6;
  localparam integer C_SWEEP = 7;
  localparam integer C_SPAN = 8;
  localparam integer C_PATTERN = 9;
  localparam integer C_VICTIM = 10;
  localparam integer C_RESTORE_GATE = 11;
  localparam integer C_TRACK = 12;
  localparam integer C_VERIFY = 13;
  localparam integer C_MON_CFG = 14;
  localparam integer C_LANE_ALARM = 15;
  localparam integer C_SLICE_ALARM = 16;
  localparam integer C_EYE_CFG = 17;
  localparam integer C_IRQ_ENABLE = 18;

  localparam [CFG_N*16-1:0] CFG_ADDR = {
    PK_REG_IRQ_ENABLE,
    PK_REG_EYE_CFG,
    PK_REG_SLICE_ALARM,
    PK_REG_LANE_ALARM,
    PK_REG_MON_CFG,
    PK_REG_VERIFY,
    PK_REG_TRACK,
    PK_REG_RESTORE_GATE,
    PK_REG_VICTIM,
    PK_REG_PATTERN,
    PK_REG_SPAN,
    PK_REG_SWEEP,
    PK_REG_RETRAIN,
    PK_REG_TERM,
    PK_REG_PHYUPD_TIME,
    PK_REG_PHYUPD,
    PK_REG_REFRESH,
    PK_REG_TIMING,
    PK_REG_TRAIN_CFG
  };

  localparam [CFG_N*32-1:0] CFG_MASK = {
    M_IRQ,
    M_EYE_CFG,
    M_ALARM_LEVEL,
    M_ALARM_LEVEL,
    M_MON_CFG,
    M_VERIFY,
    M_TRACK,
    M_GATE,
    M_VICTIM,
    M_PATTERN,
    M_SPAN,
    M_SWEEP,
    M_RETRAIN,
    M_TERM,
    M_PHYUPD_TIME,
    M_PHYUPD,
    M_REFRESH,
    M_TIMING,
    M_TRAIN_CFG
  };

  localparam [CFG_N*32-1:0] CFG_RESET = {
    32'd0,
    32'd0,
    RST_SLICE_ALARM,
    RST_LANE_ALARM,
    RST_MON_CFG,
    RST_VERIFY,
    RST_TRACK,
    32'd0,
    32'd0,
    32'd0,
    RST_SPAN,
    RST_SWEEP,
    RST_RETRAIN,
    RST_TERM,
    RST_PHYUPD_TIME,
    RST_PHYUPD,
    RST_REFRESH,
    RST_TIMING,
    RST_TRAIN_CFG
  };

  wire [CFG_N*32-1:0] cfg_word;

  genvar gw, gb;
  generate
    for (gw = 0; gw < CFG_N; gw = gw + 1) begin : g_cfg
      wire accept = (gw == C_TIMING) ? timing_ok : (gw == C_REFRESH) ? refresh_ok : 1'b1;
      wire write = glb_wr && (wr_addr_q == CFG_ADDR[gw*16+:16]) && accept;

      for (gb = 0; gb < 32; gb = gb + 1) begin : g_bit
        if (CFG_MASK[gw*32+gb]) begin : g_flop
          reg bit_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              bit_q <= CFG_RESET[gw*32+gb];
            end else if (write) begin
              bit_q <= pwdata[gb];
            end
          end

          assign cfg_word[gw*32+gb] = bit_q;
        end else begin : g_zero
          assign cfg_word[gw*32+gb] = 1'b0;
        end
      end
    end
  endgenerate

  assign train_cfg_q       = cfg_word[C_TRAIN_CFG*32+:32];
  assign timing_q          = cfg_word[C_TIMING*32+:32];
  assign refresh_q         = cfg_word[C_REFRESH*32+:32];
  assign phyupd_q          = cfg_word[C_PHYUPD*32+:32];
  assign phyupd_time_q     = cfg_word[C_PHYUPD_TIME*32+:32];
  assign term_q            = cfg_word[C_TERM*32+:32];
  assign retrain_q         = cfg_word[C_RETRAIN*32+:32];
  assign sweep_q           = cfg_word[C_SWEEP*32+:32];
  assign span_q            = cfg_word[C_SPAN*32+:32];
  assign pattern_q         = cfg_word[C_PATTERN*32+:32];
  assign victim_q          = cfg_word[C_VICTIM*32+:32];
  assign restore_gate_q    = cfg_word[C_RESTORE_GATE*32+:32];
  assign track_q           = cfg_word[C_TRACK*32+:32];
  assign verify_q          = cfg_word[C_VERIFY*32+:32];
  assign mon_cfg_q         = cfg_word[C_MON_CFG*32+:32];
  assign lane_alarm_q      = cfg_word[C_LANE_ALARM*32+:32];
  assign slice_alarm_q     = cfg_word[C_SLICE_ALARM*32+:32];
  assign eye_cfg_q         = cfg_word[C_EYE_CFG*32+:32];
  assign irq_enable_q      = cfg_word[C_IRQ_ENABLE*32+:32];

  // Field outputs
  assign cfg_step_en       = train_cfg_q[8:1];
  assign cfg_restart_step  = train_cfg_q[15:12];
  assign cfg_retries       = train_cfg_q[19:16];
  assign cfg_cmd_delay     = timing_q[3:0];
  assign cfg_rl            = timing_q[8:4];
  assign cfg_wl            = timing_q[15:12];
  assign cfg_wcrcl         = timing_q[19:16];
  assign cfg_settle        = timing_q[27:24];
  assign cfg_trefi         = refresh_q[15:0];
  assign cfg_trfc          = refresh_q[31:16];
  assign cfg_resp_timeout  = phyupd_q[15:0];
  assign cfg_win_deadline  = phyupd_q[23:16];
  assign cfg_ack_latency   = phyupd_q[27:24];
  assign cfg_backoff       = phyupd_time_q[15:0];
  assign cfg_min_interval  = phyupd_time_q[31:16];
  assign cfg_term_en       = term_q[17:0];
  assign cfg_retrain_limit = retrain_q[3:0];
  assign cfg_bursts_pp     = sweep_q[3:0];
  assign cfg_pass_tol      = sweep_q[11:4];
  assign cfg_min_width     = (sweep_q[19:12] == 8'd0) ? 8'd1 : sweep_q[19:12];
  assign cfg_half_level    = sweep_q[26:20];
  assign cfg_rd_span       = span_q[9:0];
  assign cfg_wr_span       = span_q[25:16];
  assign cfg_agg_en        = pattern_q[0];
  assign cfg_victim_mask   = victim_q[17:0];
  assign reg_rs_gate       = restore_gate_q[5:0];
  assign cfg_trk_en        = track_q[0] & (PK_TRACKER_EN != 0);
  assign cfg_trk_hyst      = track_q[3:1];
  assign cfg_trk_margin    = track_q[11:4];
  assign cfg_trk_floor     = track_q[15:12];
  assign cfg_trk_range     = track_q[23:16];
  assign cfg_rb_margin     = verify_q[7:0];
  assign cfg_bucket_log2   = mon_cfg_q[3:0];
  assign cfg_alarm_en      = mon_cfg_q[8];
  assign cfg_lane_alarm    = lane_alarm_q[15:0];
  assign cfg_slice_alarm   = slice_alarm_q[15:0];
  assign cfg_eye_lane      = eye_cfg_q[4:0];
  assign cfg_eye_lower     = eye_cfg_q[8];
  assign cfg_eye_bursts    = eye_cfg_q[15:12];

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire ctrl_wr = glb_wr & (wr_addr_q == PK_REG_CTRL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_train_start   <= 1'b0;
      reg_restore_start <= 1'b0;
      reg_update_req    <= 1'b0;
      reg_eye_start     <= 1'b0;
      reg_mon_clear     <= 1'b0;
      reg_eye_abort     <= 1'b0;
    end else begin
      reg_train_start   <= ctrl_wr & pwdata[0];
      reg_restore_start <= ctrl_wr & pwdata[1];
      reg_update_req    <= ctrl_wr & pwdata[2];
      reg_eye_start     <= ctrl_wr & pwdata[3] & (PK_EYESCAN_EN != 0);
      reg_mon_clear     <= ctrl_wr & pwdata[4];
      reg_eye_abort     <= ctrl_wr & pwdata[5] & (PK_EYESCAN_EN != 0);
    end
  end

  // ==========================================================================
  // Overrides and restore values
  // ==========================================================================
  wire ln_wr = wr_en & wr_in_lanes;

  // A SHADOW write reaches the settings store in its own access phase, so
  // the shadow holds the new value in the setup phase of the next read.
  assign reg_ov_we_rx = ln_wr & (wr_lane_off == PK_LN_SHADOW_RX);
  assign reg_ov_we_tx = ln_wr & (wr_lane_off == PK_LN_SHADOW_TX) & wr_is_tx_lane;
  assign reg_ov_lane  = wr_lane_idx;
  assign reg_ov_data  = pwdata;

  // Restore values keep their fields only
  reg [12:0] rs_rxph_q[0:RXL-1];
  reg [ 6:0] rs_thu_q [0:RXL-1];
  reg [ 6:0] rs_thl_q [0:RXL-1];
  reg [ 9:0] rs_txph_q[0:DQL-1];

  genvar gl;
  generate
    for (gl = 0; gl < RXL; gl = gl + 1) begin : g_rs_rx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rs_rxph_q[gl] <= PK_RXPH_RESET;
          rs_thu_q[gl]  <= PK_THU_RESET;
          rs_thl_q[gl]  <= PK_THL_RESET;
        end else if (ln_wr && wr_lane_off == PK_LN_RESTORE_RX && wr_lane_idx == gl) begin
          rs_rxph_q[gl] <= pwdata[12:0];
          rs_thu_q[gl]  <= pwdata[22:16];
          rs_thl_q[gl]  <= pwdata[30:24];
        end
      end

      assign reg_rs_rxph[gl*13+:13] = rs_rxph_q[gl];
      assign reg_rs_thu[gl*7+:7]    = rs_thu_q[gl];
      assign reg_rs_thl[gl*7+:7]    = rs_thl_q[gl];
    end

    for (gl = 0; gl < DQL; gl = gl + 1) begin : g_rs_tx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rs_txph_q[gl] <= PK_TXPH_RESET;
        end else if (ln_wr && wr_lane_off == PK_LN_RESTORE_TX && wr_lane_idx == gl) begin
          rs_txph_q[gl] <= pwdata[9:0];
        end
      end

      assign reg_rs_txph[gl*10+:10] = rs_txph_q[gl];
    end
  endgenerate

  // Restored eye edges, used by a lane whose training step has not run
  // since reset
  reg [12:0] rs_edge_rx_lo_q[0:RXL-1];
  reg [12:0] rs_edge_rx_hi_q[0:RXL-1];
  reg [27:0] rs_edge_thr_q  [0:RXL-1];
  reg [ 9:0] rs_edge_tx_lo_q[0:DQL-1];
  reg [ 9:0] rs_edge_tx_hi_q[0:DQL-1];

  generate
    for (gl = 0; gl < RXL; gl = gl + 1) begin : g_rs_edge_rx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rs_edge_rx_lo_q[gl] <= 13'd0;
          rs_edge_rx_hi_q[gl] <= 13'd0;
          rs_edge_thr_q[gl]   <= 28'd0;
        end else if (ln_wr && wr_lane_off == PK_LN_EDGE_RX && wr_lane_idx == gl) begin
          rs_edge_rx_lo_q[gl] <= pwdata[12:0];
          rs_edge_rx_hi_q[gl] <= pwdata[28:16];
        end else if (ln_wr && wr_lane_off == PK_LN_EDGE_THR && wr_lane_idx == gl) begin
          rs_edge_thr_q[gl] <= {pwdata[30:24], pwdata[22:16], pwdata[14:8], pwdata[6:0]};
        end
      end

      assign reg_rs_edge_rx_lo[gl*13+:13] = rs_edge_rx_lo_q[gl];
      assign reg_rs_edge_rx_hi[gl*13+:13] = rs_edge_rx_hi_q[gl];
      assign reg_rs_edge_up_lo[gl*7+:7]   = rs_edge_thr_q[gl][6:0];
      assign reg_rs_edge_up_hi[gl*7+:7]   = rs_edge_thr_q[gl][13:7];
      assign reg_rs_edge_lo_lo[gl*7+:7]   = rs_edge_thr_q[gl][20:14];
      assign reg_rs_edge_lo_hi[gl*7+:7]   = rs_edge_thr_q[gl][27:21];
    end

    for (gl = 0; gl < DQL; gl = gl + 1) begin : g_rs_edge_tx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rs_edge_tx_lo_q[gl] <= 10'd0;
          rs_edge_tx_hi_q[gl] <= 10'd0;
        end else if (ln_wr && wr_lane_off == PK_LN_EDGE_TX && wr_lane_idx == gl) begin
          rs_edge_tx_lo_q[gl] <= pwdata[9:0];
          rs_edge_tx_hi_q[gl] <= pwdata[25:16];
        end
      end

      assign reg_rs_edge_tx_lo[gl*10+:10] = rs_edge_tx_lo_q[gl];
      assign reg_rs_edge_tx_hi[gl*10+:10] = rs_edge_tx_hi_q[gl];
    end
  endgenerate

  // ==========================================================================
  // Event clears
  // ==========================================================================
  assign irq_clr = (glb_wr && wr_addr_q == PK_REG_IRQ_STATUS) ? pwdata[PK_IRQ_W-1:0] : {PK_IRQ_W{1'b0}};
  assign proto_clr = (glb_wr && wr_addr_q == PK_REG_PROTO) ? pwdata[PK_PROTO_W-1:0] & M_PROTO[PK_PROTO_W-1:0] : {PK_PROTO_W{1'b0}};

endmodule
