// ============================================================================
// pk_pat.vh : training patterns, PRBS seeds and queue depth
// ============================================================================

// ----------------------------------------------------------------------------
// Framing pattern
// ----------------------------------------------------------------------------
// Forty symbols at levels -1 and +1 only, symbol j in bits [2j+1:2j]. With no
// middle-level symbol inside the burst, the idle level marks both ends of a
// burst. Any two shifts of the burst against idle, and any two rotations of
// back-to-back bursts, differ in at least 18 symbols. Runs are at most three.
localparam [79:0] PK_PAT_FRAME = 80'hCFCC_3CF0_CC33_033C_0C3F;

// ----------------------------------------------------------------------------
// PRBS seeds
// ----------------------------------------------------------------------------
// Seed bits [2i+1:2i] hold trit s(i). The seeds are states of one sequence
// spread over its 6,560-trit period, so no two generators run close together.
localparam [18*16-1:0] PK_PAT_SEED_RX = {
  16'hA590,
  16'h5655,
  16'h5498,
  16'h2921,
  16'h8206,
  16'h940A,
  16'h848A,
  16'h2449,
  16'h9288,
  16'h065A,
  16'h15A9,
  16'h12A8,
  16'h1416,
  16'h5941,
  16'h1068,
  16'h5448,
  16'h0918,
  16'h5061
};

localparam [15:0] PK_PAT_SEED_AGG = 16'h0449;

// Own TX generators of the DQ lanes, used for WRTR data
localparam [16*16-1:0] PK_PAT_SEED_TX = {
  16'h0864,
  16'hAA68,
  16'h1AA8,
  16'h6524,
  16'h2188,
  16'h4544,
  16'h2920,
  16'h20A0,
  16'h0498,
  16'h5594,
  16'h2554,
  16'h9A18,
  16'h1244,
  16'h8A88,
  16'h1610,
  16'h1050
};

// ----------------------------------------------------------------------------
// Queue and checker
// ----------------------------------------------------------------------------
// Sent WRTR bursts awaiting their RDTR, as deep as the DRAM's training FIFO
localparam integer PK_PAT_FIFO_DEPTH = 8;

// A framed TRAIN burst in clock f gives pat_res_valid in clock f + PK_PAT_RES_LAT
localparam integer PK_PAT_RES_LAT    = 3;
