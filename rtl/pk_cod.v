// ============================================================================
// pk_cod.v : lane codec, burst CRC and read output
// ============================================================================

module pk_cod (
    input wire clk,
    input wire rst_n,

    // Write data
    input  wire          dfi_wrdata_en,
    input  wire [ 959:0] dfi_wrdata,
    output reg           cod_tx_valid,
    output reg  [1279:0] cod_tx_sym,

    // Framed bursts
    input wire          aln_rx_valid,
    input wire [   1:0] aln_rx_tag,
    input wire [1439:0] aln_rx_sym,
    input wire          aln_tag_err,
    input wire [  17:0] aln_busy,

    // Read data
    output reg         dfi_rddata_valid,
    output reg [959:0] dfi_rddata,
    output reg         dfi_rddata_err,

    // Error reports
    output reg        cod_ill_valid,
    output reg [89:0] cod_ill_cnt,
    output reg        cod_crc_valid,
    output reg        cod_crc_write,
    output reg [ 1:0] cod_crc_fail,
    output reg        cod_wq_err
);

  `include "pk_defs.vh"
  `include "pk_code.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer DQL = PK_DQ_LANES;
  localparam integer RXL = PK_RX_LANES;
  localparam integer GRP = PK_GROUPS;
  localparam integer CRC_W = PK_CRC_W;
  localparam integer LANE_W = PK_LANE_BITS;
  localparam integer CNT_W = 5;
  localparam integer QUADS = PK_PAIRS / 4;
  localparam integer HOLD_W = LANE_W - CRC_W;
  localparam [HOLD_W-1:0] HOLD = PK_EDC_HOLD[LANE_W-1:CRC_W];

  // Write CRC queue. An entry is pushed at the end of clock t+3 for
  // dfi_wrdata_en in clock t and popped by its WCRC frame, which the
  // alignment unit delivers PK_LAT_WR_AFE + 1 + WCRCL - RL + GATE clocks
  // after t. WL and the command delay cancel out of that span because the
  // controller's write latency holds both. With WCRCL 8, GATE 63 and RL taken
  // as 0, back-to-back writes keep at most 74 entries in the queue.
  localparam integer WQ_PUSH_LAT = 3;
  localparam integer WQ_WCRCL_MAX = 8;
  localparam integer WQ_GATE_MAX = (1 << PK_GATE_W) - 1;
  localparam integer WQ_LIFE = PK_LAT_WR_AFE + 1 + WQ_WCRCL_MAX + WQ_GATE_MAX - WQ_PUSH_LAT;
  localparam integer WQ_DEPTH = 1 << $clog2(WQ_LIFE);
  localparam integer PEND_W = $clog2(WQ_DEPTH) + 1;

  // ==========================================================================
  // Pair table check
  // ==========================================================================
  // Every entry must be a distinct pair without a bubble and differ from the
  // illegal pair, or decoding is ambiguous. A bad table stops elaboration.
  // The check runs only at elaboration, so it is kept out of line coverage.
  /* verilator coverage_off */
  function table_ok;
    input [31:0] table_bits;
    input [3:0] illegal;
    reg [3:0] first;
    reg [3:0] second;
    reg [3:0] entry;
    begin
      table_ok = (illegal[1:0] != PK_SYM_BUBBLE) && (illegal[3:2] != PK_SYM_BUBBLE);
      for (first = 0; first < 8; first = first + 1) begin
        entry = table_bits[{first[2:0], 2'b00}+:4];
        if ((entry[1:0] == PK_SYM_BUBBLE) || (entry[3:2] == PK_SYM_BUBBLE)) begin
          table_ok = 1'b0;
        end
        if (entry == illegal) begin
          table_ok = 1'b0;
        end
        for (second = first + 1; second < 8; second = second + 1) begin
          if (entry == table_bits[{second[2:0], 2'b00}+:4]) begin
            table_ok = 1'b0;
          end
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  generate
    if (!table_ok(PK_PAIR_TABLE, PK_PAIR_ILLEGAL)) begin : g_bad_table
      pk_cod_bad_pair_table u_bad_table ();
    end
  endgenerate

  // ==========================================================================
  // Write path
  // ==========================================================================

  // --------------------------------------------------------------------------
  // DFI input register
  // --------------------------------------------------------------------------
  reg                     wr_valid_s1;
  reg [    PK_DATA_W-1:0] wr_data_s1;
  reg                     wr_valid_s2;
  reg [DQL*PK_WORD_W-1:0] wr_sym_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1  <= 1'b0;
      wr_valid_s2  <= 1'b0;
      cod_tx_valid <= 1'b0;
    end else begin
      wr_valid_s1  <= dfi_wrdata_en;
      wr_valid_s2  <= wr_valid_s1;
      cod_tx_valid <= wr_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (dfi_wrdata_en) begin
      wr_data_s1 <= dfi_wrdata;
    end
  end

  // --------------------------------------------------------------------------
  // Encoder, table lookup then output register
  // --------------------------------------------------------------------------
  wire [DQL*PK_WORD_W-1:0] enc_sym;

  genvar lane;
  generate
    for (lane = 0; lane < DQL; lane = lane + 1) begin : g_enc
      pk_cod_enc #(
          .PAIRS(PK_PAIRS)
      ) u_enc (
          .bits(wr_data_s1[lane*LANE_W+:LANE_W]),
          .sym (enc_sym[lane*PK_WORD_W+:PK_WORD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (wr_valid_s1) begin
      wr_sym_s2 <= enc_sym;
    end
    if (wr_valid_s2) begin
      cod_tx_sym <= wr_sym_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Write CRC, ready beside cod_tx_valid
  // --------------------------------------------------------------------------
  wire [GRP*CRC_W-1:0] wr_crc;

  genvar group;
  generate
    for (group = 0; group < GRP; group = group + 1) begin : g_wr_crc
      pk_cod_crc #(
          .WIDTH(CRC_W),
          .POLY (PK_CRC_POLY),
          .INIT (PK_CRC_INIT),
          .BITS (PK_GROUP_BITS),
          .CHUNK(LANE_W)
      ) u_crc (
          .clk      (clk),
          .load_part(wr_valid_s1),
          .load_crc (wr_valid_s2),
          .data     (wr_data_s1[group*PK_GROUP_BITS+:PK_GROUP_BITS]),
          .crc      (wr_crc[group*CRC_W+:CRC_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Write CRC queue
  // ==========================================================================
  // A write CRC that met a read burst was framed as that read (aln_tag_err),
  // so its entry is popped there and counted as failed.
  wire                 rx_data = aln_rx_valid && (aln_rx_tag == PK_TAG_DATA);
  wire                 rx_wcrc = aln_rx_valid && (aln_rx_tag == PK_TAG_WCRC);
  wire                 rx_coll = aln_rx_valid && aln_tag_err && (aln_rx_tag != PK_TAG_WCRC);
  wire                 wq_pop = rx_wcrc || rx_coll;
  wire [GRP*CRC_W-1:0] wq_head;
  wire                 wq_empty;
  wire                 wq_overflow;
  wire                 wq_underflow;

  // Stale entries
  // Every legal entry is pushed while a WR holds the EDC lanes busy, and is
  // popped in the clock its WCRC frame clears them. An entry left over after
  // the EDC lanes have been idle for WQ_STALE clocks came from write data
  // without a WR, so the queue is flushed to resynchronize it.
  localparam [2:0] WQ_STALE = 3'd4;

  reg  [2:0] edc_idle_q;
  wire       edc_idle = ~|aln_busy[PK_RX_LANES-1:PK_DQ_LANES];

  // Only the EDC lanes' busy bits are read here
  wire       unused_dq_busy = |aln_busy[PK_DQ_LANES-1:0];
  wire       wq_flush = (edc_idle_q == WQ_STALE) && !wq_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edc_idle_q <= 3'd0;
    end else if (!edc_idle) begin
      edc_idle_q <= 3'd0;
    end else if (edc_idle_q != WQ_STALE) begin
      edc_idle_q <= edc_idle_q + 3'd1;
    end
  end

  pk_cod_wq #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(CRC_W),
      .BANKS(GRP)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cod_tx_valid),
      .push_data(wr_crc),
      .pop      (wq_pop),
      .flush    (wq_flush),
      .head     (wq_head),
      .empty    (wq_empty),
      .overflow (wq_overflow),
      .underflow(wq_underflow)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cod_wq_err <= 1'b0;
    end else begin
      cod_wq_err <= wq_overflow || wq_underflow || wq_flush;
    end
  end

  // ==========================================================================
  // Read path
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Decoder
  // --------------------------------------------------------------------------
  wire [  RXL*LANE_W-1:0] dec_bits;
  wire [RXL*PK_PAIRS-1:0] dec_ill;

  generate
    for (lane = 0; lane < RXL; lane = lane + 1) begin : g_dec
      pk_cod_dec #(
          .PAIRS(PK_PAIRS)
      ) u_dec (
          .sym (aln_rx_sym[lane*PK_WORD_W+:PK_WORD_W]),
          .bits(dec_bits[lane*LANE_W+:LANE_W]),
          .ill (dec_ill[lane*PK_PAIRS+:PK_PAIRS])
      );
    end
  endgenerate

  // DQ lanes of a WCRC burst carry nothing and count no illegal pairs.
  wire [RXL*PK_PAIRS-1:0] ill_mask = {{PK_EDC_LANES * PK_PAIRS{1'b1}}, {DQL * PK_PAIRS{rx_data}}};

  // --------------------------------------------------------------------------
  // Stage controls
  // --------------------------------------------------------------------------
  reg                     rd_s1;
  reg                     rd_s2;
  reg                     rd_s3;
  reg                     rd_s4;
  reg                     wc_s1;
  reg                     wc_s2;
  reg                     wc_s3;
  reg                     wc_s4;
  reg                     coll_s1;
  reg                     coll_s2;
  reg                     coll_s3;
  reg                     coll_s4;
  reg                     head_ok_s1;
  reg                     head_ok_s2;
  reg                     head_ok_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1      <= 1'b0;
      rd_s2      <= 1'b0;
      rd_s3      <= 1'b0;
      rd_s4      <= 1'b0;
      wc_s1      <= 1'b0;
      wc_s2      <= 1'b0;
      wc_s3      <= 1'b0;
      wc_s4      <= 1'b0;
      coll_s1    <= 1'b0;
      coll_s2    <= 1'b0;
      coll_s3    <= 1'b0;
      coll_s4    <= 1'b0;
      head_ok_s1 <= 1'b0;
      head_ok_s2 <= 1'b0;
      head_ok_s3 <= 1'b0;
    end else begin
      rd_s1      <= rx_data;
      rd_s2      <= rd_s1;
      rd_s3      <= rd_s2;
      rd_s4      <= rd_s3;
      wc_s1      <= rx_wcrc;
      wc_s2      <= wc_s1;
      wc_s3      <= wc_s2;
      wc_s4      <= wc_s3;
      coll_s1    <= rx_coll;
      coll_s2    <= coll_s1;
      coll_s3    <= coll_s2;
      coll_s4    <= coll_s3;
      head_ok_s1 <= !wq_empty;
      head_ok_s2 <= head_ok_s1;
      head_ok_s3 <= head_ok_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: decoded words and flags
  // --------------------------------------------------------------------------
  reg [  RXL*LANE_W-1:0] bits_s1;
  reg [RXL*PK_PAIRS-1:0] ill_s1;
  reg [   GRP*CRC_W-1:0] head_s1;

  always @(posedge clk) begin
    if (rx_data || rx_wcrc) begin
      bits_s1 <= dec_bits;
      ill_s1  <= dec_ill & ill_mask;
    end
    if (wq_pop) begin
      head_s1 <= wq_head;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: illegal counts, CRC partials
  // --------------------------------------------------------------------------
  wire [RXL*CNT_W-1:0] ill_count;

  generate
    for (lane = 0; lane < RXL; lane = lane + 1) begin : g_count
      wire    [QUADS*3-1:0] quad;
      reg     [  CNT_W-1:0] sum;
      integer               index;

      genvar q;
      for (q = 0; q < QUADS; q = q + 1) begin : g_quad
        wire [3:0] flags = ill_s1[lane*PK_PAIRS+4*q+:4];
        assign quad[3*q+:3] = ({2'b00, flags[0]} + {2'b00, flags[1]}) +
                              ({2'b00, flags[2]} + {2'b00, flags[3]});
      end

      always @(*) begin
        sum = {CNT_W{1'b0}};
        for (index = 0; index < QUADS; index = index + 1) begin
          sum = sum + {{CNT_W - 3{1'b0}}, quad[3*index+:3]};
        end
      end

      assign ill_count[lane*CNT_W+:CNT_W] = sum;
    end
  endgenerate

  reg [ PK_DATA_W-1:0] bits_s2;
  reg [GRP*LANE_W-1:0] edc_s2;
  reg                  dq_ill_s2;
  reg [ GRP*CRC_W-1:0] head_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cod_ill_valid <= 1'b0;
    end else begin
      cod_ill_valid <= rd_s1 || wc_s1;
    end
  end

  always @(posedge clk) begin
    if (rd_s1 || wc_s1) begin
      cod_ill_cnt <= ill_count;
      edc_s2      <= bits_s1[DQL*LANE_W+:GRP*LANE_W];
    end
    if (rd_s1) begin
      bits_s2   <= bits_s1[0+:PK_DATA_W];
      dq_ill_s2 <= |ill_s1[0+:DQL*PK_PAIRS];
    end
    if (wc_s1 || coll_s1) begin
      head_s2 <= head_s1;
    end
  end

  wire [GRP*CRC_W-1:0] rd_crc;

  generate
    for (group = 0; group < GRP; group = group + 1) begin : g_rd_crc
      pk_cod_crc #(
          .WIDTH(CRC_W),
          .POLY (PK_CRC_POLY),
          .INIT (PK_CRC_INIT),
          .BITS (PK_GROUP_BITS),
          .CHUNK(LANE_W)
      ) u_crc (
          .clk      (clk),
          .load_part(rd_s1),
          .load_crc (rd_s2),
          .data     (bits_s1[group*PK_GROUP_BITS+:PK_GROUP_BITS]),
          .crc      (rd_crc[group*CRC_W+:CRC_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 3: read CRC ready
  // --------------------------------------------------------------------------
  reg [ PK_DATA_W-1:0] bits_s3;
  reg [GRP*LANE_W-1:0] edc_s3;
  reg                  dq_ill_s3;
  reg [ GRP*CRC_W-1:0] head_s3;

  always @(posedge clk) begin
    if (rd_s2 || wc_s2) begin
      edc_s3 <= edc_s2;
    end
    if (rd_s2) begin
      bits_s3   <= bits_s2;
      dq_ill_s3 <= dq_ill_s2;
    end
    if (wc_s2 || coll_s2) begin
      head_s3 <= head_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: EDC compare
  // --------------------------------------------------------------------------
  // The expected word is the hold pattern over the computed CRC for a read
  // and over the queue head for a write. A write CRC with no queue entry
  // fails in both groups.
  reg  [PK_DATA_W-1:0] bits_s4;
  reg                  dq_ill_s4;
  reg  [      GRP-1:0] fail_s4;
  wire [      GRP-1:0] mismatch;

  generate
    for (group = 0; group < GRP; group = group + 1) begin : g_cmp
      wire [CRC_W-1:0] head = head_s3[group*CRC_W+:CRC_W];
      wire [CRC_W-1:0] expect_crc = wc_s3 ? head : rd_crc[group*CRC_W+:CRC_W];
      assign mismatch[group] = (edc_s3[group*LANE_W+:LANE_W] != {HOLD, expect_crc});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_s4 <= {GRP{1'b0}};
    end else if (rd_s3 || wc_s3) begin
      fail_s4 <= (wc_s3 && !head_ok_s3) ? {GRP{1'b1}} : mismatch;
    end
  end

  always @(posedge clk) begin
    if (rd_s3) begin
      bits_s4   <= bits_s3;
      dq_ill_s4 <= dq_ill_s3;
    end
  end

  // --------------------------------------------------------------------------
  // Read output register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_rddata_valid <= 1'b0;
      dfi_rddata_err   <= 1'b0;
    end else begin
      dfi_rddata_valid <= rd_s4;
      dfi_rddata_err   <= rd_s4 && (dq_ill_s4 || (|fail_s4));
    end
  end

  always @(posedge clk) begin
    if (rd_s4) begin
      dfi_rddata <= bits_s4;
    end
  end

  // ==========================================================================
  // CRC results
  // ==========================================================================
  // One result leaves per clock. A collision on a DATA burst owes a failed
  // write result besides its read result, so it waits in a counter and leaves
  // in the next clock that carries no other result.
  wire              main_valid = rd_s4 || wc_s4 || coll_s4;
  wire              owe_write = rd_s4 && coll_s4;
  reg  [PEND_W-1:0] pend_q;
  wire              pend_any = (pend_q != {PEND_W{1'b0}});
  wire              pend_take = !main_valid && pend_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q        <= {PEND_W{1'b0}};
      cod_crc_valid <= 1'b0;
      cod_crc_write <= 1'b0;
      cod_crc_fail  <= {GRP{1'b0}};
    end else begin
      if (owe_write && !pend_take) begin
        pend_q <= pend_q + 1'b1;
      end else if (pend_take && !owe_write) begin
        pend_q <= pend_q - 1'b1;
      end

      cod_crc_valid <= main_valid || pend_any;
      if (rd_s4 || wc_s4) begin
        cod_crc_write <= wc_s4;
        cod_crc_fail  <= fail_s4;
      end else if (coll_s4 || pend_any) begin
        cod_crc_write <= 1'b1;
        cod_crc_fail  <= {GRP{1'b1}};
      end else begin
        cod_crc_write <= 1'b0;
        cod_crc_fail  <= {GRP{1'b0}};
      end
    end
  end

endmodule
