// ============================================================================
// pk_reg_read.v : APB read select
// ============================================================================

module pk_reg_read #(
    parameter integer PK_EYESCAN_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // APB3
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    // Register words
    input wire [31:0] train_cfg_q,
    input wire [31:0] timing_q,
    input wire [31:0] refresh_q,
    input wire [31:0] phyupd_q,
    input wire [31:0] phyupd_time_q,
    input wire [31:0] term_q,
    input wire [31:0] retrain_q,
    input wire [31:0] sweep_q,
    input wire [31:0] span_q,
    input wire [31:0] pattern_q,
    input wire [31:0] victim_q,
    input wire [31:0] restore_gate_q,
    input wire [31:0] track_q,
    input wire [31:0] verify_q,
    input wire [31:0] mon_cfg_q,
    input wire [31:0] lane_alarm_q,
    input wire [31:0] slice_alarm_q,
    input wire [31:0] eye_cfg_q,
    input wire [31:0] irq_enable_q,
    input wire [10:0] irq_status_q,
    input wire [ 4:0] proto_q,
    input wire [31:0] status_word,
    input wire [31:0] latency_word,

    // Restore values
    input wire [233:0] reg_rs_rxph,
    input wire [125:0] reg_rs_thu,
    input wire [125:0] reg_rs_thl,
    input wire [159:0] reg_rs_txph,

    // Eye RAM window
    output wire        reg_eye_rd,
    output wire [10:0] reg_eye_addr,
    input  wire [31:0] eye_rd_data,
    input  wire        eye_busy,
    input  wire [15:0] eye_status,

    // Status
    input wire [ 17:0] seq_lane_pass,
    input wire [ 17:0] seq_lane_dead,
    input wire [ 71:0] seq_fail_step,
    input wire [ 31:0] seq_train_clocks,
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
    input wire [ 17:0] dft_clamp,
    input wire [ 17:0] dft_limit
);

  `include "pk_defs.vh"
  `include "pk_reg_map.vh"

  localparam [31:0] ID_VALUE = 32'h504B_0100;

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;

  // ==========================================================================
  // APB phases and read decode
  // ==========================================================================
  wire setup_ph = psel & ~penable;
  wire access_ph = psel & penable & pready;

  // Address decode
  wire [4:0] lane_block = paddr[10:6];
  wire       in_lanes   = (paddr[15:11] == 5'd0) &&
                          (lane_block >= PK_LANE_BLOCK_FIRST) &&
                          (lane_block <= PK_LANE_BLOCK_LAST);
  wire [5:0] lane_off = paddr[5:0];
  wire in_eye = (paddr[15:13] == 3'b100) && (paddr[1:0] == 2'b00);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The global word is selected in the setup phase and registered
  reg [31:0] glb_rdata;
  reg glb_hit;

  always @(*) begin
    glb_hit = 1'b1;
    case (paddr)
      PK_REG_ID:           glb_rdata = ID_VALUE;
      PK_REG_CTRL:         glb_rdata = 32'd0;
      PK_REG_TRAIN_CFG:    glb_rdata = train_cfg_q;
      PK_REG_STATUS:       glb_rdata = status_word;
      PK_REG_IRQ_STATUS:   glb_rdata = {{(32 - PK_IRQ_W) {1'b0}}, irq_status_q};
      PK_REG_IRQ_ENABLE:   glb_rdata = irq_enable_q;
      PK_REG_LATENCY:      glb_rdata = latency_word;
      PK_REG_PROTO:        glb_rdata = {{(32 - PK_PROTO_W) {1'b0}}, proto_q};
      PK_REG_TIMING:       glb_rdata = timing_q;
      PK_REG_REFRESH:      glb_rdata = refresh_q;
      PK_REG_PHYUPD:       glb_rdata = phyupd_q;
      PK_REG_PHYUPD_TIME:  glb_rdata = phyupd_time_q;
      PK_REG_TERM:         glb_rdata = term_q;
      PK_REG_RETRAIN:      glb_rdata = retrain_q;
      PK_REG_SWEEP:        glb_rdata = sweep_q;
      PK_REG_SPAN:         glb_rdata = span_q;
      PK_REG_PATTERN:      glb_rdata = pattern_q;
      PK_REG_VICTIM:       glb_rdata = victim_q;
      PK_REG_TRAIN_CLOCKS: glb_rdata = seq_train_clocks;
      PK_REG_RESTORE_GATE: glb_rdata = restore_gate_q;
      PK_REG_TRACK:        glb_rdata = track_q;
      PK_REG_VERIFY:       glb_rdata = verify_q;
      PK_REG_MON_CFG:      glb_rdata = mon_cfg_q;
      PK_REG_LANE_ALARM:   glb_rdata = lane_alarm_q;
      PK_REG_SLICE_ALARM:  glb_rdata = slice_alarm_q;
      PK_REG_ALARMS:       glb_rdata = {13'd0, mon_alarm};
      PK_REG_SLICE_WINDOW: glb_rdata = {16'd0, mon_win_slice};
      PK_REG_CRC_RD0:      glb_rdata = mon_crc_rd_total0;
      PK_REG_CRC_RD1:      glb_rdata = mon_crc_rd_total1;
      PK_REG_CRC_WR0:      glb_rdata = mon_crc_wr_total0;
      PK_REG_CRC_WR1:      glb_rdata = mon_crc_wr_total1;
      PK_REG_EYE_CFG:      glb_rdata = eye_cfg_q;
      PK_REG_EYE_STATUS:   glb_rdata = {16'd0, eye_status};
      PK_REG_LANE_PASS:    glb_rdata = {14'd0, seq_lane_pass};
      PK_REG_LANE_DEAD:    glb_rdata = {14'd0, seq_lane_dead};
      PK_REG_LANE_CLAMP:   glb_rdata = {14'd0, dft_clamp};
      PK_REG_LANE_LIMIT:   glb_rdata = {14'd0, dft_limit};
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
    PK_LN_WINDOW,
    PK_LN_ILLEGAL,
    PK_LN_LANE_STAT,
    PK_LN_OFFSET,
    PK_LN_EDGE_TX,
    PK_LN_EDGE_THR,
    PK_LN_EDGE_RX,
    PK_LN_RESTORE_TX,
    PK_LN_RESTORE_RX,
    PK_LN_PREV_TX,
    PK_LN_PREV_RX,
    PK_LN_SHADOW_TX,
    PK_LN_SHADOW_RX,
    PK_LN_LIVE_TX,
    PK_LN_LIVE_RX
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

  genvar gf, gl, gb;
  generate
    for (gf = 0; gf < LANE_FIELDS; gf = gf + 1) begin : g_rd_field
      assign rd_field[gf] = (lane_off == FIELD_OFFSET[gf*6+:6]);
    end

    for (gl = 0; gl < RXL; gl = gl + 1) begin : g_lane_hit
      assign lane_hit[gl] = (lane_block == PK_LANE_BLOCK_FIRST + gl);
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

  // Lane word capture. Only the bits that hold a field are flops. They load
  // in every clock with no enable, which keeps the APB inputs off their
  // enables. The access phase always follows its setup phase in the next
  // clock, so it reads the word of its setup clock.
  wire [LANE_W-1:0] ln_words_q;

  generate
    for (gb = 0; gb < LANE_W; gb = gb + 1) begin : g_ln_bit
      if (FIELD_MASK[gb]) begin : g_flop
        reg bit_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bit_q <= 1'b0;
          end else begin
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
