// ============================================================================
// pk_reg.v : APB register file, configuration and interrupts
// ============================================================================

module pk_reg #(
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
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,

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

    // Eye RAM window
    output wire        reg_eye_rd,
    output wire [10:0] reg_eye_addr,
    input  wire [31:0] eye_rd_data,
    input  wire        eye_busy,
    input  wire        eye_done,
    input  wire [15:0] eye_status,

    // Status
    input wire         seq_init_complete,
    input wire         seq_train_active,
    input wire [  3:0] seq_step,
    input wire [ 17:0] seq_lane_pass,
    input wire [ 17:0] seq_lane_dead,
    input wire [ 71:0] seq_fail_step,
    input wire [ 31:0] seq_train_clocks,
    input wire [  7:0] seq_proto_evt,
    input wire         seq_done_evt,
    input wire         seq_dead_evt,
    input wire         aln_tag_err,
    input wire         cod_wq_err,
    input wire [  5:0] upd_gate,
    input wire [233:0] upd_live_rxph,
    input wire [125:0] upd_live_thu,
    input wire [125:0] upd_live_thl,
    input wire [159:0] upd_live_txph,
    input wire [233:0] upd_shadow_rxph,
    input wire [125:0] upd_shadow_thu,
    input wire [125:0] upd_shadow_thl,
    input wire [159:0] upd_shadow_txph,
    input wire [233:0] upd_prev_rxph,
    input wire [125:0] upd_prev_thu,
    input wire [125:0] upd_prev_thl,
    input wire [159:0] upd_prev_txph,
    input wire         upd_window_active,
    input wire [  1:0] upd_retrain_state,
    input wire [  7:0] upd_evt,
    input wire [125:0] thr_off_up,
    input wire [125:0] thr_off_lo,
    input wire [125:0] thr_edge_up_lo,
    input wire [125:0] thr_edge_up_hi,
    input wire [125:0] thr_edge_lo_lo,
    input wire [125:0] thr_edge_lo_hi,
    input wire [233:0] tim_edge_rx_lo,
    input wire [233:0] tim_edge_rx_hi,
    input wire [159:0] tim_edge_tx_lo,
    input wire [159:0] tim_edge_tx_hi,
    input wire [575:0] mon_ill_total,
    input wire [ 31:0] mon_crc_rd_total0,
    input wire [ 31:0] mon_crc_rd_total1,
    input wire [ 31:0] mon_crc_wr_total0,
    input wire [ 31:0] mon_crc_wr_total1,
    input wire [287:0] mon_win_lane,
    input wire [ 15:0] mon_win_slice,
    input wire [ 18:0] mon_alarm,
    input wire         mon_alarm_evt,
    input wire [ 17:0] dft_clamp,
    input wire [ 17:0] dft_limit,
    input wire         dft_clamp_evt,
    input wire         dft_limit_evt,
    input wire         dft_rollback_evt
);

  `include "pk_defs.vh"

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_CTRL = 16'h0004;
  localparam [15:0] A_TRAIN_CFG = 16'h0008;
  localparam [15:0] A_STATUS = 16'h000C;
  localparam [15:0] A_IRQ_STATUS = 16'h0010;
  localparam [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam [15:0] A_LATENCY = 16'h0018;
  localparam [15:0] A_PROTO = 16'h001C;
  localparam [15:0] A_TIMING = 16'h0020;
  localparam [15:0] A_REFRESH = 16'h0024;
  localparam [15:0] A_PHYUPD = 16'h0028;
  localparam [15:0] A_PHYUPD_TIME = 16'h002C;
  localparam [15:0] A_TERM = 16'h0030;
  localparam [15:0] A_RETRAIN = 16'h0034;
  localparam [15:0] A_SWEEP = 16'h0040;
  localparam [15:0] A_SPAN = 16'h0044;
  localparam [15:0] A_PATTERN = 16'h0048;
  localparam [15:0] A_VICTIM = 16'h004C;
  localparam [15:0] A_TRAIN_CLOCKS = 16'h0050;
  localparam [15:0] A_RESTORE_GATE = 16'h0054;
  localparam [15:0] A_TRACK = 16'h0060;
  localparam [15:0] A_VERIFY = 16'h0064;
  localparam [15:0] A_MON_CFG = 16'h0080;
  localparam [15:0] A_LANE_ALARM = 16'h0084;
  localparam [15:0] A_SLICE_ALARM = 16'h0088;
  localparam [15:0] A_ALARMS = 16'h008C;
  localparam [15:0] A_SLICE_WINDOW = 16'h0090;
  localparam [15:0] A_CRC_RD0 = 16'h0094;
  localparam [15:0] A_CRC_RD1 = 16'h0098;
  localparam [15:0] A_CRC_WR0 = 16'h009C;
  localparam [15:0] A_CRC_WR1 = 16'h00A0;
  localparam [15:0] A_EYE_CFG = 16'h00C0;
  localparam [15:0] A_EYE_STATUS = 16'h00C4;
  localparam [15:0] A_LANE_PASS = 16'h00E0;
  localparam [15:0] A_LANE_DEAD = 16'h00E4;
  localparam [15:0] A_LANE_CLAMP = 16'h00E8;
  localparam [15:0] A_LANE_LIMIT = 16'h00EC;

  // Per-lane block, 0x100 + 0x40 * lane
  localparam [5:0] L_LIVE_RX = 6'h00;
  localparam [5:0] L_LIVE_TX = 6'h04;
  localparam [5:0] L_SHADOW_RX = 6'h08;
  localparam [5:0] L_SHADOW_TX = 6'h0C;
  localparam [5:0] L_PREV_RX = 6'h10;
  localparam [5:0] L_PREV_TX = 6'h14;
  localparam [5:0] L_RESTORE_RX = 6'h18;
  localparam [5:0] L_RESTORE_TX = 6'h1C;
  localparam [5:0] L_EDGE_RX = 6'h20;
  localparam [5:0] L_EDGE_THR = 6'h24;
  localparam [5:0] L_EDGE_TX = 6'h28;
  localparam [5:0] L_OFFSET = 6'h2C;
  localparam [5:0] L_LANE_STAT = 6'h30;
  localparam [5:0] L_ILLEGAL = 6'h34;
  localparam [5:0] L_WINDOW = 6'h38;

  localparam [4:0] LANE_BLOCK_FIRST = 5'd4;  // paddr[10:6] of lane 0
  localparam [4:0] LANE_BLOCK_LAST = 5'd21;  // paddr[10:6] of lane 17

  localparam [31:0] ID_VALUE = 32'h504B_0100;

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

  // Interrupt causes
  localparam integer IRQ_TRAIN_DONE = 0;
  localparam integer IRQ_DEAD_LANE = 1;
  localparam integer IRQ_PROTO = 2;
  localparam integer IRQ_UPD_TIMEOUT = 3;
  localparam integer IRQ_UPD_DEADLINE = 4;
  localparam integer IRQ_CLAMP = 5;
  localparam integer IRQ_LIMIT = 6;
  localparam integer IRQ_ALARM = 7;
  localparam integer IRQ_ESCALATION = 8;
  localparam integer IRQ_EYE_DONE = 9;
  localparam integer IRQ_ROLLBACK = 10;
  localparam integer IRQ_W = 11;

  // Update controller events
  localparam integer UEVT_TIMEOUT = 0;
  localparam integer UEVT_DEADLINE = 1;
  localparam integer UEVT_ACK_NO_REQ = 2;
  localparam integer UEVT_ESCALATION = 3;

  localparam integer PROTO_W = 5;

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
  localparam [31:0] RDOUT_LAT = PK_LAT_RDOUT + 1;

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

  // Address decode
  wire [4:0] lane_block = paddr[10:6];
  wire       in_lanes   = (paddr[15:11] == 5'd0) &&
                          (lane_block >= LANE_BLOCK_FIRST) &&
                          (lane_block <= LANE_BLOCK_LAST);
  wire [5:0] lane_off = paddr[5:0];
  wire in_eye = (paddr[15:13] == 3'b100) && (paddr[1:0] == 2'b00);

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
                           (wr_block >= LANE_BLOCK_FIRST) &&
                           (wr_block <= LANE_BLOCK_LAST);
  wire [4:0] wr_lane_idx = wr_block - LANE_BLOCK_FIRST;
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
    A_IRQ_ENABLE,
    A_EYE_CFG,
    A_SLICE_ALARM,
    A_LANE_ALARM,
    A_MON_CFG,
    A_VERIFY,
    A_TRACK,
    A_RESTORE_GATE,
    A_VICTIM,
    A_PATTERN,
    A_SPAN,
    A_SWEEP,
    A_RETRAIN,
    A_TERM,
    A_PHYUPD_TIME,
    A_PHYUPD,
    A_REFRESH,
    A_TIMING,
    A_TRAIN_CFG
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

  wire [31:0] train_cfg_q = cfg_word[C_TRAIN_CFG*32+:32];
  wire [31:0] timing_q = cfg_word[C_TIMING*32+:32];
  wire [31:0] refresh_q = cfg_word[C_REFRESH*32+:32];
  wire [31:0] phyupd_q = cfg_word[C_PHYUPD*32+:32];
  wire [31:0] phyupd_time_q = cfg_word[C_PHYUPD_TIME*32+:32];
  wire [31:0] term_q = cfg_word[C_TERM*32+:32];
  wire [31:0] retrain_q = cfg_word[C_RETRAIN*32+:32];
  wire [31:0] sweep_q = cfg_word[C_SWEEP*32+:32];
  wire [31:0] span_q = cfg_word[C_SPAN*32+:32];
  wire [31:0] pattern_q = cfg_word[C_PATTERN*32+:32];
  wire [31:0] victim_q = cfg_word[C_VICTIM*32+:32];
  wire [31:0] restore_gate_q = cfg_word[C_RESTORE_GATE*32+:32];
  wire [31:0] track_q = cfg_word[C_TRACK*32+:32];
  wire [31:0] verify_q = cfg_word[C_VERIFY*32+:32];
  wire [31:0] mon_cfg_q = cfg_word[C_MON_CFG*32+:32];
  wire [31:0] lane_alarm_q = cfg_word[C_LANE_ALARM*32+:32];
  wire [31:0] slice_alarm_q = cfg_word[C_SLICE_ALARM*32+:32];
  wire [31:0] eye_cfg_q = cfg_word[C_EYE_CFG*32+:32];
  wire [31:0] irq_enable_q = cfg_word[C_IRQ_ENABLE*32+:32];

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
  wire ctrl_wr = glb_wr & (wr_addr_q == A_CTRL);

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
  assign reg_ov_we_rx = ln_wr & (wr_lane_off == L_SHADOW_RX);
  assign reg_ov_we_tx = ln_wr & (wr_lane_off == L_SHADOW_TX) & wr_is_tx_lane;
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
        end else if (ln_wr && wr_lane_off == L_RESTORE_RX && wr_lane_idx == gl) begin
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
        end else if (ln_wr && wr_lane_off == L_RESTORE_TX && wr_lane_idx == gl) begin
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
        end else if (ln_wr && wr_lane_off == L_EDGE_RX && wr_lane_idx == gl) begin
          rs_edge_rx_lo_q[gl] <= pwdata[12:0];
          rs_edge_rx_hi_q[gl] <= pwdata[28:16];
        end else if (ln_wr && wr_lane_off == L_EDGE_THR && wr_lane_idx == gl) begin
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
        end else if (ln_wr && wr_lane_off == L_EDGE_TX && wr_lane_idx == gl) begin
          rs_edge_tx_lo_q[gl] <= pwdata[9:0];
          rs_edge_tx_hi_q[gl] <= pwdata[25:16];
        end
      end

      assign reg_rs_edge_tx_lo[gl*10+:10] = rs_edge_tx_lo_q[gl];
      assign reg_rs_edge_tx_hi[gl*10+:10] = rs_edge_tx_hi_q[gl];
    end
  endgenerate

  // ==========================================================================
  // Interrupts and rule violations
  // ==========================================================================
  wire [PROTO_W-1:0] proto_evt = {
    upd_evt[UEVT_ACK_NO_REQ],
    aln_tag_err,
    seq_proto_evt[2] | cod_wq_err,
    seq_proto_evt[1],
    seq_proto_evt[0]
  };

  // Bits 3 and up of the sequencer's event bus are reserved
  wire unused_proto = |seq_proto_evt[7:3];

  wire [IRQ_W-1:0] irq_evt;
  assign irq_evt[IRQ_TRAIN_DONE]   = seq_done_evt;
  assign irq_evt[IRQ_DEAD_LANE]    = seq_dead_evt;
  assign irq_evt[IRQ_PROTO]        = |proto_evt;
  assign irq_evt[IRQ_UPD_TIMEOUT]  = upd_evt[UEVT_TIMEOUT];
  assign irq_evt[IRQ_UPD_DEADLINE] = upd_evt[UEVT_DEADLINE];
  assign irq_evt[IRQ_CLAMP]        = dft_clamp_evt;
  assign irq_evt[IRQ_LIMIT]        = dft_limit_evt;
  assign irq_evt[IRQ_ALARM]        = mon_alarm_evt;
  assign irq_evt[IRQ_ESCALATION]   = upd_evt[UEVT_ESCALATION];
  assign irq_evt[IRQ_EYE_DONE]     = eye_done;
  assign irq_evt[IRQ_ROLLBACK]     = dft_rollback_evt;

  reg [IRQ_W-1:0] irq_status_q;
  reg [PROTO_W-1:0] proto_q;
  reg irq_q;

  wire [IRQ_W-1:0] irq_clr = (glb_wr && wr_addr_q == A_IRQ_STATUS) ? pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [PROTO_W-1:0] proto_clr = (glb_wr && wr_addr_q == A_PROTO) ? pwdata[PROTO_W-1:0] & M_PROTO[PROTO_W-1:0] : {PROTO_W{1'b0}};

  // An event in the clock of its clearing write leaves the bit set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      proto_q      <= {PROTO_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clr) | irq_evt;
      proto_q      <= (proto_q & ~proto_clr) | proto_evt;
      irq_q        <= |(irq_status_q & irq_enable_q[IRQ_W-1:0]);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Published latencies
  // ==========================================================================
  // TIMING refuses a sum below the write path, so the difference is never
  // negative
  wire [ 3:0] wrlat_sum = cfg_cmd_delay + cfg_wl;
  wire [ 3:0] wrlat = wrlat_sum - WR_PATH[3:0];
  wire [ 6:0] rdlat = {3'd0, cfg_cmd_delay} + {1'b0, upd_gate} + RDOUT_LAT[6:0];

  // LATENCY keeps its reset value of zero until dfi_init_complete rises,
  // because GATE and tRDLAT mean nothing before training or a restore.

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The global word is selected in the setup phase and registered
  reg  [31:0] glb_rdata;
  reg         glb_hit;

  always @(*) begin
    glb_hit = 1'b1;
    case (paddr)
      A_ID: glb_rdata = ID_VALUE;
      A_CTRL: glb_rdata = 32'd0;
      A_TRAIN_CFG: glb_rdata = train_cfg_q;
      A_STATUS:
      glb_rdata = {
        20'd0,
        eye_busy,
        upd_retrain_state,
        upd_window_active,
        seq_step,
        2'd0,
        seq_train_active,
        seq_init_complete
      };
      A_IRQ_STATUS: glb_rdata = {{(32 - IRQ_W) {1'b0}}, irq_status_q};
      A_IRQ_ENABLE: glb_rdata = irq_enable_q;
      A_LATENCY: glb_rdata = seq_init_complete ? {9'd0, rdlat, 2'd0, upd_gate, 4'd0, wrlat} : 32'd0;
      A_PROTO: glb_rdata = {{(32 - PROTO_W) {1'b0}}, proto_q};
      A_TIMING: glb_rdata = timing_q;
      A_REFRESH: glb_rdata = refresh_q;
      A_PHYUPD: glb_rdata = phyupd_q;
      A_PHYUPD_TIME: glb_rdata = phyupd_time_q;
      A_TERM: glb_rdata = term_q;
      A_RETRAIN: glb_rdata = retrain_q;
      A_SWEEP: glb_rdata = sweep_q;
      A_SPAN: glb_rdata = span_q;
      A_PATTERN: glb_rdata = pattern_q;
      A_VICTIM: glb_rdata = victim_q;
      A_TRAIN_CLOCKS: glb_rdata = seq_train_clocks;
      A_RESTORE_GATE: glb_rdata = restore_gate_q;
      A_TRACK: glb_rdata = track_q;
      A_VERIFY: glb_rdata = verify_q;
      A_MON_CFG: glb_rdata = mon_cfg_q;
      A_LANE_ALARM: glb_rdata = lane_alarm_q;
      A_SLICE_ALARM: glb_rdata = slice_alarm_q;
      A_ALARMS: glb_rdata = {13'd0, mon_alarm};
      A_SLICE_WINDOW: glb_rdata = {16'd0, mon_win_slice};
      A_CRC_RD0: glb_rdata = mon_crc_rd_total0;
      A_CRC_RD1: glb_rdata = mon_crc_rd_total1;
      A_CRC_WR0: glb_rdata = mon_crc_wr_total0;
      A_CRC_WR1: glb_rdata = mon_crc_wr_total1;
      A_EYE_CFG: glb_rdata = eye_cfg_q;
      A_EYE_STATUS: glb_rdata = {16'd0, eye_status};
      A_LANE_PASS: glb_rdata = {14'd0, seq_lane_pass};
      A_LANE_DEAD: glb_rdata = {14'd0, seq_lane_dead};
      A_LANE_CLAMP: glb_rdata = {14'd0, dft_clamp};
      A_LANE_LIMIT: glb_rdata = {14'd0, dft_limit};
      default: begin
        glb_rdata = 32'd0;
        glb_hit   = 1'b0;
      end
    endcase
  end

  // Lane reads take the words of the addressed lane in the setup phase,
  // with no offset decode on that path, and pick the word from a
  // registered one-hot in the access phase. No lane input then reaches
  // prdata in the same clock, and the wide lane decode of paddr meets only
  // one AND-OR level before its flops.
  localparam integer LANE_FIELDS = 15;
  localparam integer LANE_W = LANE_FIELDS * 32;

  localparam [LANE_FIELDS*6-1:0] FIELD_OFFSET = {
    L_WINDOW,
    L_ILLEGAL,
    L_LANE_STAT,
    L_OFFSET,
    L_EDGE_TX,
    L_EDGE_THR,
    L_EDGE_RX,
    L_RESTORE_TX,
    L_RESTORE_RX,
    L_PREV_TX,
    L_PREV_RX,
    L_SHADOW_TX,
    L_SHADOW_RX,
    L_LIVE_TX,
    L_LIVE_RX
  };

  // Bits of each lane word that hold a field
  localparam [31:0] M_LN_RX = 32'h7F7F_1FFF;
  localparam [31:0] M_LN_TX = 32'h0000_03FF;
  localparam [31:0] M_LN_EDGE_RX = 32'h1FFF_1FFF;
  localparam [31:0] M_LN_EDGE_THR = 32'h7F7F_7F7F;
  localparam [31:0] M_LN_EDGE_TX = 32'h03FF_03FF;
  localparam [31:0] M_LN_OFFSET = 32'h0000_7F7F;
  localparam [31:0] M_LN_STAT = 32'h0000_07F3;
  localparam [31:0] M_LN_ILLEGAL = 32'hFFFF_FFFF;
  localparam [31:0] M_LN_WINDOW = 32'h0000_FFFF;

  localparam [LANE_W-1:0] FIELD_MASK = {
    M_LN_WINDOW,
    M_LN_ILLEGAL,
    M_LN_STAT,
    M_LN_OFFSET,
    M_LN_EDGE_TX,
    M_LN_EDGE_THR,
    M_LN_EDGE_RX,
    M_LN_TX,
    M_LN_RX,
    M_LN_TX,
    M_LN_RX,
    M_LN_TX,
    M_LN_RX,
    M_LN_TX,
    M_LN_RX
  };

  wire [LANE_FIELDS-1:0] rd_field;
  wire [        RXL-1:0] lane_hit;
  reg  [LANE_FIELDS-1:0] rd_field_q;

  genvar gf;
  generate
    for (gf = 0; gf < LANE_FIELDS; gf = gf + 1) begin : g_rd_field
      assign rd_field[gf] = (lane_off == FIELD_OFFSET[gf*6+:6]);
    end

    for (gl = 0; gl < RXL; gl = gl + 1) begin : g_lane_hit
      assign lane_hit[gl] = (lane_block == LANE_BLOCK_FIRST + gl);
    end
  endgenerate

  // Read phase and thresholds of one lane
  function [31:0] rx_word;
    input [12:0] rxph;
    input [6:0] thu;
    input [6:0] thl;
    rx_word = {1'b0, thl, 1'b0, thu, 3'd0, rxph};
  endfunction

  // The EDC lanes read their transmit words as zero
  localparam integer TX_PAD = (RXL - DQL) * 10;

  wire [    RXL*10-1:0] ln_live_txph = {{TX_PAD{1'b0}}, upd_live_txph};
  wire [    RXL*10-1:0] ln_shadow_txph = {{TX_PAD{1'b0}}, upd_shadow_txph};
  wire [    RXL*10-1:0] ln_prev_txph = {{TX_PAD{1'b0}}, upd_prev_txph};
  wire [    RXL*10-1:0] ln_rs_txph = {{TX_PAD{1'b0}}, reg_rs_txph};
  wire [    RXL*10-1:0] ln_edge_tx_lo = {{TX_PAD{1'b0}}, tim_edge_tx_lo};
  wire [    RXL*10-1:0] ln_edge_tx_hi = {{TX_PAD{1'b0}}, tim_edge_tx_hi};

  // Words of every lane, in the order of FIELD_OFFSET
  wire [RXL*LANE_W-1:0] lane_words;

  generate
    for (gl = 0; gl < RXL; gl = gl + 1) begin : g_lane_words
      assign lane_words[gl*LANE_W+:LANE_W] = {
        {16'd0, mon_win_lane[gl*16+:16]},
        mon_ill_total[gl*32+:32],
        {
          21'd0,
          mon_alarm[gl],
          dft_limit[gl],
          dft_clamp[gl],
          seq_fail_step[gl*4+:4],
          2'd0,
          seq_lane_dead[gl],
          seq_lane_pass[gl]
        },
        {17'd0, thr_off_lo[gl*7+:7], 1'b0, thr_off_up[gl*7+:7]},
        {6'd0, ln_edge_tx_hi[gl*10+:10], 6'd0, ln_edge_tx_lo[gl*10+:10]},
        {
          1'b0,
          thr_edge_lo_hi[gl*7+:7],
          1'b0,
          thr_edge_lo_lo[gl*7+:7],
          1'b0,
          thr_edge_up_hi[gl*7+:7],
          1'b0,
          thr_edge_up_lo[gl*7+:7]
        },
        {3'd0, tim_edge_rx_hi[gl*13+:13], 3'd0, tim_edge_rx_lo[gl*13+:13]},
        {22'd0, ln_rs_txph[gl*10+:10]},
        rx_word(reg_rs_rxph[gl*13+:13], reg_rs_thu[gl*7+:7], reg_rs_thl[gl*7+:7]),
        {22'd0, ln_prev_txph[gl*10+:10]},
        rx_word(upd_prev_rxph[gl*13+:13], upd_prev_thu[gl*7+:7], upd_prev_thl[gl*7+:7]),
        {22'd0, ln_shadow_txph[gl*10+:10]},
        rx_word(upd_shadow_rxph[gl*13+:13], upd_shadow_thu[gl*7+:7], upd_shadow_thl[gl*7+:7]),
        {22'd0, ln_live_txph[gl*10+:10]},
        rx_word(upd_live_rxph[gl*13+:13], upd_live_thu[gl*7+:7], upd_live_thl[gl*7+:7])
      };
    end
  endgenerate

  // Words of the addressed lane, AND-OR selected
  reg     [LANE_W-1:0] ln_words;
  integer              li;

  always @(*) begin
    ln_words = {LANE_W{1'b0}};
    for (li = 0; li < RXL; li = li + 1) begin
      ln_words = ln_words | ({LANE_W{lane_hit[li]}} & lane_words[li*LANE_W+:LANE_W]);
    end
  end

  // Setup-phase capture. Only the bits that hold a field are flops.
  wire [LANE_W-1:0] ln_words_q;

  generate
    for (gb = 0; gb < LANE_W; gb = gb + 1) begin : g_ln_bit
      if (FIELD_MASK[gb]) begin : g_flop
        reg bit_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bit_q <= 1'b0;
          end else if (setup_ph) begin
            bit_q <= ln_words[gb];
          end
        end

        assign ln_words_q[gb] = bit_q;
      end else begin : g_zero
        assign ln_words_q[gb] = 1'b0;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_field_q <= {LANE_FIELDS{1'b0}};
    end else if (setup_ph) begin
      rd_field_q <= rd_field & {LANE_FIELDS{in_lanes}};
    end
  end

  // Access-phase word select
  reg     [31:0] ln_rdata;
  integer        fi;

  always @(*) begin
    ln_rdata = 32'd0;
    for (fi = 0; fi < LANE_FIELDS; fi = fi + 1) begin
      ln_rdata = ln_rdata | ({32{rd_field_q[fi]}} & ln_words_q[fi*32+:32]);
    end
  end

  // Setup-phase capture of the global word and the hits
  reg  [31:0] glb_rdata_q;
  reg         glb_hit_q;
  reg         ln_hit_q;
  reg         in_lanes_q;
  reg         in_eye_q;
  reg         eye_ok_q;
  reg         eye_sel_q;

  // Only a read during a scan is an error. A build without the scanner
  // reads the window as zero.
  wire        eye_en = (PK_EYESCAN_EN != 0);
  wire        eye_ok = in_eye & ~(eye_busy & ~pwrite);
  wire        eye_read = in_eye & eye_en & ~eye_busy & ~pwrite;
  wire        ln_hit = |rd_field;

  assign reg_eye_rd   = setup_ph & eye_read;
  assign reg_eye_addr = paddr[12:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_rdata_q <= 32'd0;
      glb_hit_q   <= 1'b0;
      ln_hit_q    <= 1'b0;
      in_lanes_q  <= 1'b0;
      in_eye_q    <= 1'b0;
      eye_ok_q    <= 1'b0;
      eye_sel_q   <= 1'b0;
    end else if (setup_ph) begin
      glb_rdata_q <= glb_rdata;
      glb_hit_q   <= glb_hit;
      ln_hit_q    <= ln_hit;
      in_lanes_q  <= in_lanes;
      in_eye_q    <= in_eye;
      eye_ok_q    <= eye_ok;
      eye_sel_q   <= eye_read;
    end
  end

  // APB holds the access phase of a read in the clock after its setup
  // phase, so a registered read flag gates prdata and no APB input reaches
  // it. The global, lane and eye words are zero outside their own range and
  // are simply ORed.
  reg read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= setup_ph & ~pwrite;
    end
  end

  wire [31:0] rdata = glb_rdata_q | ln_rdata | ({32{eye_sel_q}} & eye_rd_data);
  wire        addr_hit = in_lanes_q ? ln_hit_q : (in_eye_q ? eye_ok_q : glb_hit_q);

  assign prdata  = {32{read_q}} & rdata;
  assign pslverr = access_ph & ~addr_hit;

endmodule
