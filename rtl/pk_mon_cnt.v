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

  // A clear restarts the count at the events of its own clock.
  wire [WIDTH:0] sum = {1'b0, count} + {{WIDTH + 1 - INC_W{1'b0}}, inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {WIDTH{1'b0}};
    end else if (clear) begin
      count <= {{WIDTH - INC_W{1'b0}}, inc};
    end else if (sum[WIDTH]) begin
      count <= {WIDTH{1'b1}};
    end else begin
      count <= sum[WIDTH-1:0];
    end
  end

endmodule
