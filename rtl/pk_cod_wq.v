// ============================================================================
// pk_cod_wq.v : queue of expected write CRCs
// ============================================================================

module pk_cod_wq #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 16,
    parameter integer BANKS = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [BANKS*WIDTH-1:0] push_data,
    input  wire                   pop,
    input  wire                   flush,
    output wire [BANKS*WIDTH-1:0] head,
    output wire                   empty,
    output wire                   overflow,
    output wire                   underflow
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  // The pointers wrap by overflow, so the depth must be a power of two.
  generate
    if ((1 << PTR_W) != DEPTH) begin : g_bad_depth
      pk_cod_wq_depth_not_power_of_two u_bad_depth ();
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Pointers and level
  // --------------------------------------------------------------------------
  reg  [PTR_W-1:0] wr_ptr_q;
  reg  [PTR_W-1:0] rd_ptr_q;
  reg  [CNT_W-1:0] count_q;

  wire             pop_ok = pop && (count_q != {CNT_W{1'b0}});
  wire             push_ok = push && ((count_q != FULL) || pop_ok);

  assign empty     = (count_q == {CNT_W{1'b0}});
  assign underflow = pop && empty;
  assign overflow  = push && !push_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else if (flush) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push_ok) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_ok && !pop_ok) begin
        count_q <= count_q + 1'b1;
      end else if (pop_ok && !push_ok) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage, one array per bank
  // --------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (push_ok) begin
          mem_q[wr_ptr_q] <= push_data[bank*WIDTH+:WIDTH];
        end
      end

      assign head[bank*WIDTH+:WIDTH] = mem_q[rd_ptr_q];
    end
  endgenerate

endmodule
