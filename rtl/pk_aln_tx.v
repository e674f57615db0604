// ============================================================================
// pk_aln_tx.v : TX pattern mux and per-lane symbol delay
// ============================================================================

module pk_aln_tx (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          cod_tx_valid,
    input  wire [1279:0] cod_tx_sym,
    input  wire          pat_tx_valid,
    input  wire [1279:0] pat_tx_sym,
    input  wire [  63:0] upd_tx_dly,
    output wire [1279:0] afe_tx_sym,
    output wire          afe_tx_en,
    output wire          tx_active
);

  `include "pk_defs.vh"

  localparam integer DQL = PK_DQ_LANES;
  localparam integer WW = PK_WORD_W;
  localparam integer SW = PK_SYM_W;
  localparam integer DW = PK_DLY_W;
  localparam integer NS = PK_SYMS;

  // A delay of up to 15 symbols spills that many into the next word
  localparam integer SPILL_SYMS = (1 << DW) - 1;
  localparam integer SPILL_BITS = SPILL_SYMS * SW;
  localparam integer EXT_BITS = WW + SPILL_BITS;

  localparam [WW-1:0] IDLE_WORD = {NS{PK_SYM_ZERO}};

  // ==========================================================================
  // Pattern mux register
  // ==========================================================================
  // The codec wins if both sources are valid, which the checker forbids.
  reg              mux_valid_s1;
  reg [DQL*WW-1:0] mux_sym_s1;
  reg [DQL*DW-1:0] mux_dly_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_valid_s1 <= 1'b0;
      mux_dly_s1   <= {DQL * DW{1'b0}};
    end else begin
      mux_valid_s1 <= cod_tx_valid || pat_tx_valid;
      mux_dly_s1   <= upd_tx_dly;
    end
  end

  always @(posedge clk) begin
    if (cod_tx_valid) begin
      mux_sym_s1 <= cod_tx_sym;
    end else if (pat_tx_valid) begin
      mux_sym_s1 <= pat_tx_sym;
    end
  end

  // ==========================================================================
  // Symbol delay and output register
  // ==========================================================================
  reg  [        DQL*WW-1:0] tx_sym_s2;
  reg                       tx_en_s2;
  reg                       tx_en_s3;
  reg  [DQL*SPILL_BITS-1:0] spill_sym_s2;
  reg  [        DQL*DW-1:0] spill_dly_s2;
  reg  [           DQL-1:0] spill_on_s2;

  wire [        DQL*WW-1:0] tx_sym_d;
  wire [DQL*SPILL_BITS-1:0] spill_sym_d;
  wire [           DQL-1:0] spill_on_d;

  genvar l;
  genvar k;

  generate
    for (l = 0; l < DQL; l = l + 1) begin : g_lane
      wire [        DW-1:0] dly = mux_dly_s1[l*DW+:DW];
      wire [        DW-1:0] spill_dly = spill_dly_s2[l*DW+:DW];
      wire [  EXT_BITS-1:0] shifted;
      wire [        NS-1:0] burst_mask;
      wire [SPILL_SYMS-1:0] spill_mask;

      // Burst symbol j lands at j + dly of a 55-symbol span
      assign shifted    = {{SPILL_BITS{1'b0}}, mux_sym_s1[l*WW+:WW]} << (dly * SW);
      assign burst_mask = {NS{mux_valid_s1}} << dly;
      assign spill_mask = ~({SPILL_SYMS{1'b1}} << spill_dly) & {SPILL_SYMS{spill_on_s2[l]}};

      for (k = 0; k < NS; k = k + 1) begin : g_sym
        wire          burst_here = burst_mask[k];
        wire          spill_here;
        wire [SW-1:0] spill_sym;

        if (k < SPILL_SYMS) begin : g_spill
          assign spill_here = spill_mask[k];
          assign spill_sym  = spill_sym_s2[l*SPILL_BITS+k*SW+:SW];
        end else begin : g_no_spill
          assign spill_here = 1'b0;
          assign spill_sym  = PK_SYM_ZERO;
        end

        assign tx_sym_d[l*WW+k*SW+:SW] = burst_here ? shifted[k*SW+:SW] :
                                         spill_here ? spill_sym : PK_SYM_ZERO;
      end

      assign spill_sym_d[l*SPILL_BITS+:SPILL_BITS] = shifted[EXT_BITS-1:WW];
      assign spill_on_d[l]                         = mux_valid_s1 && (dly != {DW{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_sym_s2    <= {DQL{IDLE_WORD}};
      tx_en_s2     <= 1'b0;
      tx_en_s3     <= 1'b0;
      spill_on_s2  <= {DQL{1'b0}};
      spill_dly_s2 <= {DQL * DW{1'b0}};
    end else begin
      tx_sym_s2    <= tx_sym_d;
      tx_en_s2     <= mux_valid_s1 || (|spill_on_s2);
      tx_en_s3     <= tx_en_s2;
      spill_on_s2  <= spill_on_d;
      spill_dly_s2 <= mux_dly_s1;
    end
  end

  always @(posedge clk) begin
    spill_sym_s2 <= spill_sym_d;
  end

  assign afe_tx_sym = tx_sym_s2;
  assign afe_tx_en  = tx_en_s2;

  // The serializer still holds the last word for one clock
  assign tx_active  = mux_valid_s1 || tx_en_s2 || tx_en_s3;

endmodule
