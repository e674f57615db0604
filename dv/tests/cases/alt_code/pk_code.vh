// ============================================================================
// pk_code.vh : second pair table and CRC-12, for codec tests
// ============================================================================
// Replaces the house file when this folder comes first on the include path.
// It permutes the pairs, makes (+1, -1) the illegal pair and gives (0, 0) a
// value.

// ----------------------------------------------------------------------------
// Symbol pair table
// ----------------------------------------------------------------------------
// Entry v holds the pair that carries the three bits v, as {second, first}
// in the two-bit symbol form of pk_defs.vh (first is the earlier symbol).
localparam [3:0] PK_PAIR_V0 = {2'b01, 2'b01};  //  0  0
localparam [3:0] PK_PAIR_V1 = {2'b11, 2'b11};  // +1 +1
localparam [3:0] PK_PAIR_V2 = {2'b01, 2'b00};  // -1  0
localparam [3:0] PK_PAIR_V3 = {2'b11, 2'b01};  //  0 +1
localparam [3:0] PK_PAIR_V4 = {2'b00, 2'b00};  // -1 -1
localparam [3:0] PK_PAIR_V5 = {2'b01, 2'b11};  // +1  0
localparam [3:0] PK_PAIR_V6 = {2'b00, 2'b01};  //  0 -1
localparam [3:0] PK_PAIR_V7 = {2'b11, 2'b00};  // -1 +1

localparam [31:0] PK_PAIR_TABLE = {
  PK_PAIR_V7,
  PK_PAIR_V6,
  PK_PAIR_V5,
  PK_PAIR_V4,
  PK_PAIR_V3,
  PK_PAIR_V2,
  PK_PAIR_V1,
  PK_PAIR_V0
};

// Ninth pair, never sent
localparam [3:0] PK_PAIR_ILLEGAL = {2'b00, 2'b11};  // +1 -1

// ----------------------------------------------------------------------------
// Burst CRC
// ----------------------------------------------------------------------------
// Shifted MSB first, one data bit a step, bit 0 of the byte group first.
// No reflection and no final inversion.
localparam integer PK_CRC_W    = 12;
localparam [11:0]  PK_CRC_POLY = 12'h80F;
localparam [11:0]  PK_CRC_INIT = 12'hFFF;

// ----------------------------------------------------------------------------
// EDC word
// ----------------------------------------------------------------------------
// Sixty bits on the group's EDC lane: CRC in [PK_CRC_W-1:0], the hold
// pattern's upper bits above it. The low PK_CRC_W bits of the hold word are
// ignored.
localparam [59:0] PK_EDC_HOLD = 60'h3C6_9A5C_3C69_A000;
