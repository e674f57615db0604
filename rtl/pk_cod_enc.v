// ============================================================================
// pk_cod_enc.v : pair encoder for one lane word
// ============================================================================

module pk_cod_enc #(
    parameter integer PAIRS = 20
) (
    input  wire [3*PAIRS-1:0] bits,
    output wire [4*PAIRS-1:0] sym
);

  `include "pk_code.vh"

  // Entry v of the table is the pair {second, first} that carries value v.
  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      wire [2:0] value = bits[3*p+:3];
      assign sym[4*p+:4] = PK_PAIR_TABLE[{value, 2'b00}+:4];
    end
  endgenerate

endmodule
