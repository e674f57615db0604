// ============================================================================
// pk_dft.vh : drift tracker burst counts and tags
// ============================================================================

// Bursts per centre measurement and per dither point. Four bursts a point
// keep the vote's count noise below one step at the edges, and a write pair
// still fits the DRAM's training FIFO.
localparam integer PK_DFT_BURSTS       = 2;
localparam integer PK_DFT_POINT_BURSTS = 4;

// Burst tags, in issue order
localparam integer PK_DFT_TAG_W      = 3;
localparam [2:0]   PK_DFT_TAG_IGNORE = 3'd0;
localparam [2:0]   PK_DFT_TAG_CENTRE = 3'd1;
localparam [2:0]   PK_DFT_TAG_LOOP   = 3'd2;
localparam [2:0]   PK_DFT_TAG_PLUS   = 3'd3;
localparam [2:0]   PK_DFT_TAG_MINUS  = 3'd4;
