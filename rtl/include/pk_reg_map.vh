// ============================================================================
// pk_reg_map.vh : register addresses and lane offsets
// ============================================================================

// ----------------------------------------------------------------------------
// Global registers
// ----------------------------------------------------------------------------
localparam [15:0] PK_REG_ID           = 16'h0000;
localparam [15:0] PK_REG_CTRL         = 16'h0004;
localparam [15:0] PK_REG_TRAIN_CFG    = 16'h0008;
localparam [15:0] PK_REG_STATUS       = 16'h000C;
localparam [15:0] PK_REG_IRQ_STATUS   = 16'h0010;
localparam [15:0] PK_REG_IRQ_ENABLE   = 16'h0014;
localparam [15:0] PK_REG_LATENCY      = 16'h0018;
localparam [15:0] PK_REG_PROTO        = 16'h001C;
localparam [15:0] PK_REG_TIMING       = 16'h0020;
localparam [15:0] PK_REG_REFRESH      = 16'h0024;
localparam [15:0] PK_REG_PHYUPD       = 16'h0028;
localparam [15:0] PK_REG_PHYUPD_TIME  = 16'h002C;
localparam [15:0] PK_REG_TERM         = 16'h0030;
localparam [15:0] PK_REG_RETRAIN      = 16'h0034;
localparam [15:0] PK_REG_SWEEP        = 16'h0040;
localparam [15:0] PK_REG_SPAN         = 16'h0044;
localparam [15:0] PK_REG_PATTERN      = 16'h0048;
localparam [15:0] PK_REG_VICTIM       = 16'h004C;
localparam [15:0] PK_REG_TRAIN_CLOCKS = 16'h0050;
localparam [15:0] PK_REG_RESTORE_GATE = 16'h0054;
localparam [15:0] PK_REG_TRACK        = 16'h0060;
localparam [15:0] PK_REG_VERIFY       = 16'h0064;
localparam [15:0] PK_REG_MON_CFG      = 16'h0080;
localparam [15:0] PK_REG_LANE_ALARM   = 16'h0084;
localparam [15:0] PK_REG_SLICE_ALARM  = 16'h0088;
localparam [15:0] PK_REG_ALARMS       = 16'h008C;
localparam [15:0] PK_REG_SLICE_WINDOW = 16'h0090;
localparam [15:0] PK_REG_CRC_RD0      = 16'h0094;
localparam [15:0] PK_REG_CRC_RD1      = 16'h0098;
localparam [15:0] PK_REG_CRC_WR0      = 16'h009C;
localparam [15:0] PK_REG_CRC_WR1      = 16'h00A0;
localparam [15:0] PK_REG_EYE_CFG      = 16'h00C0;
localparam [15:0] PK_REG_EYE_STATUS   = 16'h00C4;
localparam [15:0] PK_REG_LANE_PASS    = 16'h00E0;
localparam [15:0] PK_REG_LANE_DEAD    = 16'h00E4;
localparam [15:0] PK_REG_LANE_CLAMP   = 16'h00E8;
localparam [15:0] PK_REG_LANE_LIMIT   = 16'h00EC;

// ----------------------------------------------------------------------------
// Per-lane block, 0x100 + 0x40 * lane
// ----------------------------------------------------------------------------
localparam [5:0] PK_LN_LIVE_RX    = 6'h00;
localparam [5:0] PK_LN_LIVE_TX    = 6'h04;
localparam [5:0] PK_LN_SHADOW_RX  = 6'h08;
localparam [5:0] PK_LN_SHADOW_TX  = 6'h0C;
localparam [5:0] PK_LN_PREV_RX    = 6'h10;
localparam [5:0] PK_LN_PREV_TX    = 6'h14;
localparam [5:0] PK_LN_RESTORE_RX = 6'h18;
localparam [5:0] PK_LN_RESTORE_TX = 6'h1C;
localparam [5:0] PK_LN_EDGE_RX    = 6'h20;
localparam [5:0] PK_LN_EDGE_THR   = 6'h24;
localparam [5:0] PK_LN_EDGE_TX    = 6'h28;
localparam [5:0] PK_LN_OFFSET     = 6'h2C;
localparam [5:0] PK_LN_LANE_STAT  = 6'h30;
localparam [5:0] PK_LN_ILLEGAL    = 6'h34;
localparam [5:0] PK_LN_WINDOW     = 6'h38;

localparam [4:0] PK_LANE_BLOCK_FIRST = 5'd4;  // paddr[10:6] of lane 0
localparam [4:0] PK_LANE_BLOCK_LAST  = 5'd21; // paddr[10:6] of lane 17

// ----------------------------------------------------------------------------
// Event registers
// ----------------------------------------------------------------------------
localparam integer PK_IRQ_W   = 11;  // IRQ_STATUS and IRQ_ENABLE
localparam integer PK_PROTO_W = 5;   // PROTO
