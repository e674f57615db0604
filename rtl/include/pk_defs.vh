// ============================================================================
// pk_defs.vh : slice sizes, encodings and fixed latencies
// ============================================================================

// ----------------------------------------------------------------------------
// Lanes and words
// ----------------------------------------------------------------------------
localparam integer PK_DQ_LANES   = 16;
localparam integer PK_EDC_LANES  = 2;
localparam integer PK_RX_LANES   = 18;  // DQ 0..15, EDC 16..17
localparam integer PK_GROUPS     = 2;   // byte groups, EDC lane 16 + g
localparam integer PK_GROUP_DQ   = 8;
localparam integer PK_SYMS       = 40;  // symbols per lane per clock
localparam integer PK_PAIRS      = 20;
localparam integer PK_SYM_W      = 2;
localparam integer PK_WORD_W     = 80;  // PK_SYMS * PK_SYM_W
localparam integer PK_LANE_BITS  = 60;
localparam integer PK_GROUP_BITS = 480;
localparam integer PK_DATA_W     = 960;
localparam integer PK_WIN_SYMS   = 120; // three words per RX lane

// ----------------------------------------------------------------------------
// Symbol levels, thermometer form {upper slicer, lower slicer}
// ----------------------------------------------------------------------------
localparam [1:0] PK_SYM_NEG    = 2'b00;
localparam [1:0] PK_SYM_ZERO   = 2'b01;
localparam [1:0] PK_SYM_POS    = 2'b11;
localparam [1:0] PK_SYM_BUBBLE = 2'b10;

// ----------------------------------------------------------------------------
// Lane settings
// ----------------------------------------------------------------------------
// Read phase  = {position 0..80, RX PI 0..63}, in PI steps
// Write phase = {TX symbol delay 0..15, TX PI 0..63}, in PI steps
localparam integer PK_PI_W      = 6;
localparam integer PK_POS_W     = 7;
localparam integer PK_DLY_W     = 4;
localparam integer PK_RXPH_W    = 13;
localparam integer PK_TXPH_W    = 10;
localparam integer PK_DAC_W     = 7;
localparam integer PK_POS_MAX   = 80;
localparam integer PK_RXPH_MAX  = 5183; // 80 * 64 + 63
localparam integer PK_TXPH_MAX  = 1023;
localparam integer PK_DAC_MAX   = 127;

// Reset and pre-training values
localparam [12:0] PK_RXPH_RESET = 13'd2560; // position 40, PI 0
localparam [9:0]  PK_TXPH_RESET = 10'd512;  // delay 8, PI 0
localparam [6:0]  PK_THU_RESET  = 7'd88;
localparam [6:0]  PK_THL_RESET  = 7'd40;

// ----------------------------------------------------------------------------
// Commands, on the DFI and on the DRAM command port
// ----------------------------------------------------------------------------
localparam integer PK_OP_W    = 3;
localparam integer PK_ADDR_W  = 32;
localparam [2:0]   PK_OP_NOP  = 3'd0;
localparam [2:0]   PK_OP_RD   = 3'd1;
localparam [2:0]   PK_OP_WR   = 3'd2;
localparam [2:0]   PK_OP_REF  = 3'd3;
localparam [2:0]   PK_OP_MRW  = 3'd4;
localparam [2:0]   PK_OP_RDTR = 3'd5;
localparam [2:0]   PK_OP_WRTR = 3'd6;

// MRW payload: address [23:16], data [15:0]
localparam integer PK_MRW_ADDR_LSB = 16;

// ----------------------------------------------------------------------------
// DRAM mode and training registers
// ----------------------------------------------------------------------------
localparam [7:0] PK_MR_RL       = 8'd0;
localparam [7:0] PK_MR_WL       = 8'd1;
localparam [7:0] PK_MR_WCRCL    = 8'd2;
localparam [7:0] PK_MR_TRAIN    = 8'd3;   // [0] RDTR returns the FIFO
localparam [7:0] PK_MR_FIXED0   = 8'd4;   // 4..8, fixed pattern symbols 8k..8k+7
localparam [7:0] PK_MR_AGGSEED  = 8'd9;
localparam [7:0] PK_MR_SRC0     = 8'd16;  // 16..33, lane source
localparam [7:0] PK_MR_SEED0    = 8'd48;  // 48..65, lane PRBS seed

localparam [1:0] PK_SRC_PRBS    = 2'd0;
localparam [1:0] PK_SRC_AGG     = 2'd1;
localparam [1:0] PK_SRC_FIXED   = 2'd2;
localparam [1:0] PK_SRC_CONST   = 2'd3;

// Ternary PRBS: s[t] = s[t-3] + s[t-8] mod 3 (x^8 + 2x^5 + 2, primitive)
localparam integer PK_PRBS_N    = 8;
localparam integer PK_PRBS_TAP  = 3;

// ----------------------------------------------------------------------------
// DFI update types
// ----------------------------------------------------------------------------
localparam [1:0] PK_UPD_TRACK   = 2'd0;
localparam [1:0] PK_UPD_RETRAIN = 2'd1;
localparam [1:0] PK_UPD_SCAN    = 2'd2;

// ----------------------------------------------------------------------------
// Internal encodings
// ----------------------------------------------------------------------------
// Framed burst tags
localparam [1:0] PK_TAG_NONE  = 2'd0;
localparam [1:0] PK_TAG_DATA  = 2'd1;
localparam [1:0] PK_TAG_TRAIN = 2'd2;
localparam [1:0] PK_TAG_WCRC  = 2'd3;

// Bus and settings owners
localparam integer PK_OWN_W    = 3;
localparam [2:0]   PK_OWN_NONE = 3'd0;
localparam [2:0]   PK_OWN_SEQ  = 3'd1;
localparam [2:0]   PK_OWN_THR  = 3'd2;
localparam [2:0]   PK_OWN_TIM  = 3'd3;
localparam [2:0]   PK_OWN_EYE  = 3'd4;
localparam [2:0]   PK_OWN_DFT  = 3'd5;

// Pattern modes an engine asks of the pattern engine
localparam integer PK_PM_W     = 2;
localparam [1:0]   PK_PM_PRBS  = 2'd0;  // every lane its own DRAM PRBS
localparam [1:0]   PK_PM_FRAME = 2'd1;  // fixed framing pattern on every lane
localparam [1:0]   PK_PM_LOOP  = 2'd2;  // RDTR returns what WRTR wrote
localparam [1:0]   PK_PM_AGG   = 2'd3;  // victims own PRBS, others aggressor PRBS

// Training steps
localparam integer PK_STEP_W       = 4;
localparam [3:0]   PK_STEP_IDLE    = 4'd0;
localparam [3:0]   PK_STEP_MRINIT  = 4'd1;
localparam [3:0]   PK_STEP_OFFSET  = 4'd2;
localparam [3:0]   PK_STEP_GATE    = 4'd3;
localparam [3:0]   PK_STEP_RDPH    = 4'd4;
localparam [3:0]   PK_STEP_THR     = 4'd5;
localparam [3:0]   PK_STEP_RDPH2   = 4'd6;
localparam [3:0]   PK_STEP_WRPH    = 4'd7;
localparam [3:0]   PK_STEP_COMMIT  = 4'd8;

// ----------------------------------------------------------------------------
// Fixed pipeline latencies, in clocks
// ----------------------------------------------------------------------------
// dfi_wrdata_en in clock t puts the burst on afe_tx_sym in clock
// t + PK_LAT_WR_AFE, so it leaves the pins in the interval of clock
// t + PK_LAT_WR_AFE + 1. With the DFI input register in the command path,
// the controller write latency is cmd_delay + WL - PK_LAT_WR_AFE.
localparam integer PK_LAT_WR_AFE = 5;
localparam integer PK_LAT_ENC    = 2;
localparam integer PK_LAT_DEC    = 2;

// The samples of pin interval x form the newest word of the window that
// is framed in clock x + PK_LAT_FRAME.
localparam integer PK_LAT_FRAME  = 4;

// A framed controller burst in clock f gives dfi_rddata_valid in clock
// f + PK_LAT_RDOUT. The read latency seen by the controller is
// cmd_delay + gate delay + PK_LAT_RDOUT + 1.
localparam integer PK_LAT_RDOUT  = 5;

// Widths of the slice gate delay and of per-burst error counts
localparam integer PK_GATE_W     = 6;
localparam integer PK_ERRCNT_W   = 6;

// Drift tracker probe modes
localparam [2:0] PK_DFT_MODE_NONE    = 3'd0;
localparam [2:0] PK_DFT_MODE_LIMIT   = 3'd1;
localparam [2:0] PK_DFT_MODE_PAIR    = 3'd2;
localparam [2:0] PK_DFT_MODE_EDGE_LO = 3'd3;
localparam [2:0] PK_DFT_MODE_EDGE_HI = 3'd4;
