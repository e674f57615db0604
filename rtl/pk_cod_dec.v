// ============================================================================
// pk_cod_dec.v : pair decoder and illegal flags for one lane word
// ============================================================================

module pk_cod_dec #(
    parameter integer PAIRS = 20
) (
    input  wire [4*PAIRS-1:0] sym,
    output wire [3*PAIRS-1:0] bits,
    output wire [  PAIRS-1:0] ill
);

  `include "pk_defs.vh"
  `include "pk_code.vh"

  localparam [3:0] VALUES = 4'd8;

  // Table lookup, zero when no entry matches
  function [2:0] pair_value;
    input [3:0] pair;
    reg [3:0] value;
    begin
      pair_value = 3'd0;
      for (value = 0; value < VALUES; value = value + 1) begin
        if (pair == PK_PAIR_TABLE[{value[2:0], 2'b00}+:4]) begin
          pair_value = value[2:0];
        end
      end
    end
  endfunction

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      wire [3:0] pair = sym[4*p+:4];
      wire       bubble = (pair[1:0] == PK_SYM_BUBBLE) || (pair[3:2] == PK_SYM_BUBBLE);

      assign ill[p]       = bubble || (pair == PK_PAIR_ILLEGAL);
      assign bits[3*p+:3] = ill[p] ? 3'd0 : pair_value(pair);
    end
  endgenerate

endmodule
