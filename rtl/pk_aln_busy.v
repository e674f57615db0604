// ============================================================================
// pk_aln_busy.v : per-lane busy bits from issued commands
// ============================================================================

module pk_aln_busy (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_iss_valid,
    input  wire [ 2:0] seq_iss_op,
    input  wire [ 3:0] cfg_cmd_delay,
    input  wire [ 4:0] cfg_rl,
    input  wire [ 3:0] cfg_wl,
    input  wire [ 3:0] cfg_wcrcl,
    input  wire        rd_pending,
    input  wire        wcrc_pending,
    input  wire        rd_pos_hold,
    input  wire        wcrc_pos_hold,
    input  wire        tx_active,
    output wire [17:0] aln_busy,
    output wire [17:0] aln_pin_busy
);

  `include "pk_defs.vh"

  localparam integer CD_W = 4;
  localparam integer RL_W = 5;
  localparam integer RD_W = 6;
  localparam integer TX_W = 5;

  // Write data reaches the pattern mux WL - 3 clocks after the DRAM port
  // clock. From there the TX path's own valid bits keep the lanes busy.
  localparam [TX_W-1:0] TX_LEAD = 5'd3;

  // The codes of a read or a write CRC are free two clocks before the end of
  // its late-skew pin interval, because the store's hold register and the
  // AFE register add two clocks to every change.
  localparam [RD_W-1:0] RD_PIN_LEFT = 6'd2;
  localparam [TX_W-1:0] CRC_PIN_LEFT = 5'd2;

  localparam [RD_W-1:0] RD_ONE = {{(RD_W - 1) {1'b0}}, 1'b1};
  localparam [TX_W-1:0] TX_ONE = {{(TX_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Commands at the head of the command path
  // ==========================================================================
  wire iss_rd = seq_iss_valid && ((seq_iss_op == PK_OP_RD) || (seq_iss_op == PK_OP_RDTR));
  wire iss_wr = seq_iss_valid && (seq_iss_op == PK_OP_WR);
  wire iss_tx = seq_iss_valid && ((seq_iss_op == PK_OP_WR) || (seq_iss_op == PK_OP_WRTR));

  // ==========================================================================
  // Count-down of the latest end
  // ==========================================================================
  // One counter per kind holds the clocks left until the youngest command
  // ends, since a later command never ends sooner.
  reg [RD_W-1:0] rd_left_q;
  reg [TX_W-1:0] tx_left_q;
  reg [TX_W-1:0] crc_left_q;

  wire [RD_W-1:0] rd_left_dec = (rd_left_q == {RD_W{1'b0}}) ? rd_left_q : rd_left_q - RD_ONE;
  wire [TX_W-1:0] tx_left_dec = (tx_left_q == {TX_W{1'b0}}) ? tx_left_q : tx_left_q - TX_ONE;
  wire [TX_W-1:0] crc_left_dec = (crc_left_q == {TX_W{1'b0}}) ? crc_left_q : crc_left_q - TX_ONE;

  // A read counts to the interval after its pin interval, which a lane with
  // late skew still samples. An untrained gate frames the burst well before
  // that, and the AFE codes must hold until it has passed the pins.
  wire [RD_W-1:0] rd_span = {{(RD_W - CD_W) {1'b0}}, cfg_cmd_delay} +
                            {{(RD_W - RL_W) {1'b0}}, cfg_rl} + RD_ONE;

  wire [TX_W-1:0] tx_sum = {1'b0, cfg_cmd_delay} + {1'b0, cfg_wl};
  wire [TX_W-1:0] tx_span = (tx_sum > TX_LEAD) ? tx_sum - TX_LEAD : {TX_W{1'b0}};

  // A write CRC counts to the interval after its pin interval in the same
  // way, so an untrained gate never frees the EDC lanes sooner.
  wire [TX_W-1:0] crc_span = tx_sum + {1'b0, cfg_wcrcl} + TX_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_left_q  <= {RD_W{1'b0}};
      tx_left_q  <= {TX_W{1'b0}};
      crc_left_q <= {TX_W{1'b0}};
    end else begin
      if (iss_rd && (rd_span > rd_left_dec)) begin
        rd_left_q <= rd_span;
      end else begin
        rd_left_q <= rd_left_dec;
      end

      if (iss_tx && (tx_span > tx_left_dec)) begin
        tx_left_q <= tx_span;
      end else begin
        tx_left_q <= tx_left_dec;
      end

      if (iss_wr && (crc_span > crc_left_dec)) begin
        crc_left_q <= crc_span;
      end else begin
        crc_left_q <= crc_left_dec;
      end
    end
  end

  // ==========================================================================
  // Lane busy bits
  // ==========================================================================
  wire rx_busy = (rd_left_q != {RD_W{1'b0}}) || rd_pending;
  wire edc_busy = (crc_left_q != {TX_W{1'b0}}) || wcrc_pending;
  wire tx_busy = (tx_left_q != {TX_W{1'b0}}) || tx_active;

  assign aln_busy = {{PK_EDC_LANES{rx_busy || edc_busy}}, {PK_DQ_LANES{rx_busy || tx_busy}}};

  // ==========================================================================
  // Pin busy bits
  // ==========================================================================
  // Clear once no AFE code change two clocks later meets a burst at the
  // pins or at its position clock. The TX part is the same as above.
  wire rx_pin_busy = (rd_left_q > RD_PIN_LEFT) || rd_pos_hold;
  wire edc_pin_busy = (crc_left_q > CRC_PIN_LEFT) || wcrc_pos_hold;

  assign aln_pin_busy = {
    {PK_EDC_LANES{rx_pin_busy || edc_pin_busy}}, {PK_DQ_LANES{rx_pin_busy || tx_busy}}
  };

endmodule
