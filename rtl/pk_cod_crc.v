// ============================================================================
// pk_cod_crc.v : two-stage parallel CRC of one byte group
// ============================================================================

module pk_cod_crc #(
    parameter integer             WIDTH = 16,
    parameter         [WIDTH-1:0] POLY  = 16'h1021,
    parameter         [WIDTH-1:0] INIT  = 16'hFFFF,
    parameter integer             BITS  = 480,
    parameter integer             CHUNK = 60
) (
    input  wire             clk,
    input  wire             load_part,
    input  wire             load_crc,
    input  wire [ BITS-1:0] data,
    output reg  [WIDTH-1:0] crc
);

  localparam integer CHUNKS = BITS / CHUNK;

  // --------------------------------------------------------------------------
  // XOR network, built at elaboration
  // --------------------------------------------------------------------------
  // The register shifts MSB first and takes data bit 0 first, so the result
  // is linear in the initial value and in every data bit. These functions run
  // only at elaboration and are kept out of line coverage.
  /* verilator coverage_off */

  // One step with a zero data bit
  function [WIDTH-1:0] zero_step;
    input [WIDTH-1:0] state;
    input [WIDTH-1:0] poly;
    begin
      zero_step = {state[WIDTH-2:0], 1'b0} ^ (state[WIDTH-1] ? poly : {WIDTH{1'b0}});
    end
  endfunction

  // Bit b*BITS+k is set when data bit k flips result bit b. A lone 1 at step
  // k leaves the polynomial in the register, which then runs BITS-1-k zero
  // steps.
  function [WIDTH*BITS-1:0] data_masks;
    input [WIDTH-1:0] poly;
    integer             step;
    integer             bit_index;
    reg     [WIDTH-1:0] column;
    begin
      data_masks = {WIDTH * BITS{1'b0}};
      column     = poly;
      for (step = BITS - 1; step >= 0; step = step - 1) begin
        for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
          data_masks[bit_index*BITS+step] = column[bit_index];
        end
        column = zero_step(column, poly);
      end
    end
  endfunction

  // Initial value run through BITS zero steps
  function [WIDTH-1:0] init_term;
    input [WIDTH-1:0] init;
    input [WIDTH-1:0] poly;
    integer step;
    begin
      init_term = init;
      for (step = 0; step < BITS; step = step + 1) begin
        init_term = zero_step(init_term, poly);
      end
    end
  endfunction

  /* verilator coverage_on */

  localparam [WIDTH*BITS-1:0] MASKS = data_masks(POLY);
  localparam [WIDTH-1:0] INIT_TERM = init_term(INIT, POLY);

  // --------------------------------------------------------------------------
  // Stage 1: one partial result per chunk
  // --------------------------------------------------------------------------
  wire [CHUNKS*WIDTH-1:0] part;
  reg  [CHUNKS*WIDTH-1:0] part_q;

  genvar chunk;
  genvar out_bit;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      for (out_bit = 0; out_bit < WIDTH; out_bit = out_bit + 1) begin : g_bit
        assign part[chunk*WIDTH+out_bit] =
            ^(data[chunk*CHUNK+:CHUNK] & MASKS[out_bit*BITS+chunk*CHUNK+:CHUNK]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load_part) begin
      part_q <= part;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: combine
  // --------------------------------------------------------------------------
  reg     [WIDTH-1:0] total;
  integer             part_index;

  always @(*) begin
    total = INIT_TERM;
    for (part_index = 0; part_index < CHUNKS; part_index = part_index + 1) begin
      total = total ^ part_q[part_index*WIDTH+:WIDTH];
    end
  end

  always @(posedge clk) begin
    if (load_crc) begin
      crc <= total;
    end
  end

endmodule
