// ============================================================================
// pk_mon_cnt.v : exact saturating event counter
// ============================================================================

module pk_mon_cnt #(
    parameter integer WIDTH = 32,
    parameter integer INC_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [INC_W-1:0] inc,
    output reg  [WIDTH-1:0] count
);

  // The increment is added to a short low part, and its carry selects the
  // high part or its increment, so no carry ripples through the whole count.
  localparam integer LOW_W = INC_W + 3;
  localparam integer HIGH_W = WIDTH - LOW_W;

  wire [   LOW_W:0] low_sum = {1'b0, count[LOW_W-1:0]} + {{LOW_W + 1 - INC_W{1'b0}}, inc};
  wire              carry = low_sum[LOW_W];
  wire [HIGH_W-1:0] high = count[WIDTH-1:LOW_W];
  wire [HIGH_W-1:0] high_inc;

  // Increment with every carry from a prefix AND
  genvar bit_index;
  generate
    assign high_inc[0] = ~high[0];
    for (bit_index = 1; bit_index < HIGH_W; bit_index = bit_index + 1) begin : g_inc
      assign high_inc[bit_index] = high[bit_index] ^ (&high[bit_index-1:0]);
    end
  endgenerate

  wire full = carry && (&high);

  // A clear restarts the count at the events of its own clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {WIDTH{1'b0}};
    end else if (clear) begin
      count <= {{WIDTH - INC_W{1'b0}}, inc};
    end else if (full) begin
      count <= {WIDTH{1'b1}};
    end else begin
      count <= {carry ? high_inc : high, low_sum[LOW_W-1:0]};
    end
  end

endmodule
