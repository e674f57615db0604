// ============================================================================
// pk_thr_cnt.v : slicer high counts for offset cancellation
// ============================================================================

module pk_thr_cnt #(
    parameter integer CNT_W = 10
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire                count_en,
    input  wire [   18*80-1:0] raw_sym,
    output reg  [18*CNT_W-1:0] cnt_up,
    output reg  [18*CNT_W-1:0] cnt_lo
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer HALF = PK_SYMS / 2;
  localparam integer HALF_W = 5;

  // --------------------------------------------------------------------------
  // Population counts
  // --------------------------------------------------------------------------
  function automatic [2:0] pop5;
    input [4:0] bits;
    begin
      pop5 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]} +
          {2'b00, bits[4]};
    end
  endfunction

  // Twenty bits as a tree of four groups of five
  function automatic [HALF_W-1:0] pop20;
    input [HALF-1:0] bits;
    reg [3:0] pair0;
    reg [3:0] pair1;
    begin
      pair0 = {1'b0, pop5(bits[4:0])} + {1'b0, pop5(bits[9:5])};
      pair1 = {1'b0, pop5(bits[14:10])} + {1'b0, pop5(bits[19:15])};
      pop20 = {1'b0, pair0} + {1'b0, pair1};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: half-word counts per slicer
  // --------------------------------------------------------------------------
  reg     [ RXL*HALF_W-1:0] up_low_s1;
  reg     [ RXL*HALF_W-1:0] up_high_s1;
  reg     [ RXL*HALF_W-1:0] lo_low_s1;
  reg     [ RXL*HALF_W-1:0] lo_high_s1;
  reg                       en_s1;

  // Slicer bits of every lane, symbol i in bit i
  reg     [RXL*PK_SYMS-1:0] up_bits;
  reg     [RXL*PK_SYMS-1:0] lo_bits;

  integer                   l;
  integer                   i;

  always @(*) begin
    for (l = 0; l < RXL; l = l + 1) begin
      for (i = 0; i < PK_SYMS; i = i + 1) begin
        up_bits[l*PK_SYMS+i] = raw_sym[l*PK_WORD_W+2*i+1];
        lo_bits[l*PK_SYMS+i] = raw_sym[l*PK_WORD_W+2*i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_low_s1  <= {RXL * HALF_W{1'b0}};
      up_high_s1 <= {RXL * HALF_W{1'b0}};
      lo_low_s1  <= {RXL * HALF_W{1'b0}};
      lo_high_s1 <= {RXL * HALF_W{1'b0}};
      en_s1      <= 1'b0;
    end else begin
      en_s1 <= count_en;
      for (l = 0; l < RXL; l = l + 1) begin
        up_low_s1[l*HALF_W+:HALF_W]  <= pop20(up_bits[l*PK_SYMS+:HALF]);
        up_high_s1[l*HALF_W+:HALF_W] <= pop20(up_bits[l*PK_SYMS+HALF+:HALF]);
        lo_low_s1[l*HALF_W+:HALF_W]  <= pop20(lo_bits[l*PK_SYMS+:HALF]);
        lo_high_s1[l*HALF_W+:HALF_W] <= pop20(lo_bits[l*PK_SYMS+HALF+:HALF]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: accumulate over the count window
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_up <= {RXL * CNT_W{1'b0}};
      cnt_lo <= {RXL * CNT_W{1'b0}};
    end else if (clear) begin
      cnt_up <= {RXL * CNT_W{1'b0}};
      cnt_lo <= {RXL * CNT_W{1'b0}};
    end else if (en_s1) begin
      for (l = 0; l < RXL; l = l + 1) begin
        cnt_up[l*CNT_W+:CNT_W] <= cnt_up[l*CNT_W+:CNT_W] +
            {{(CNT_W - HALF_W) {1'b0}}, up_low_s1[l*HALF_W+:HALF_W]} +
            {{(CNT_W - HALF_W) {1'b0}}, up_high_s1[l*HALF_W+:HALF_W]};
        cnt_lo[l*CNT_W+:CNT_W] <= cnt_lo[l*CNT_W+:CNT_W] +
            {{(CNT_W - HALF_W) {1'b0}}, lo_low_s1[l*HALF_W+:HALF_W]} +
            {{(CNT_W - HALF_W) {1'b0}}, lo_high_s1[l*HALF_W+:HALF_W]};
      end
    end
  end

endmodule
