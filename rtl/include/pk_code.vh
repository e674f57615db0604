// ============================================================================
// pk_code.vh : house pair table, CRC and EDC word layout
// ============================================================================
// The file is replaceable as a whole. Logic reads only the names below, so a
// new table, polynomial or CRC width needs no change anywhere else.

// ----------------------------------------------------------------------------
// Symbol pair table
// ----------------------------------------------------------------------------
// Entry v holds the pair that carries the three bits v, as {second, first}
// in the two-bit symbol form of pk_defs.vh (first is the earlier symbol).
localparam [3:0] PK_PAIR_V0 = {2'b00, 2'b00};  // -1 -1
localparam [3:0] PK_PAIR_V1 = {2'b01, 2'b00};  // -1  0
localparam [3:0] PK_PAIR_V2 = {2'b11, 2'b00};  // -1 +1
localparam [3:0] PK_PAIR_V3 = {2'b00, 2'b01};  //  0 -1
localparam [3:0] PK_PAIR_V4 = {2'b11, 2'b01};  //  0 +1
localparam [3:0] PK_PAIR_V5 = {2'b00, 2'b11};  // +1 -1
localparam [3:0] PK_PAIR_V6 = {2'b01, 2'b11};  // +1  0
localparam [3:0] PK_PAIR_V7 = {2'b11, 2'b11};  // +1 +1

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
localparam [3:0] PK_PAIR_ILLEGAL = {2'b01, 2'b01};  //  0  0

// ----------------------------------------------------------------------------
// Burst CRC
// ----------------------------------------------------------------------------
// Shifted MSB first, one data bit a step, bit 0 of the byte group first.
// No reflection and no final inversion.
localparam integer PK_CRC_W    = 16;
localparam [15:0]  PK_CRC_POLY = 16'h1021;
localparam [15:0]  PK_CRC_INIT = 16'hFFFF;

// ----------------------------------------------------------------------------
// EDC word
// ----------------------------------------------------------------------------
// Sixty bits on the group's EDC lane: CRC in [PK_CRC_W-1:0], the hold
// pattern's upper bits above it. The low PK_CRC_W bits of the hold word are
// ignored.
localparam [59:0] PK_EDC_HOLD = 60'hA5C_3A5C_3A5C_0000;
