// ============================================================================
// pk_ram_sp.v : single-port RAM, flops or PDK macro
// ============================================================================

module pk_ram_sp #(
    parameter integer DEPTH = 2048,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Mapping
  // --------------------------------------------------------------------------
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_DEPTH = 2048;
  localparam integer MACRO_WIDTH = 39;

`ifdef PK_ASAP7_MACROS
  localparam integer MACRO_EN = 1;
`else
  localparam integer MACRO_EN = 0;
`endif

  generate
    if (MACRO_EN != 0 && DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro

      // ----------------------------------------------------------------------
      // fakeram7_2048x39
      // ----------------------------------------------------------------------
      if (DEPTH != MACRO_DEPTH || WIDTH > MACRO_WIDTH) begin : g_no_macro
        // No macro fits this shape, so elaboration stops on a missing module.
        pk_ram_sp_size_has_no_macro u_size_has_no_macro ();
      end

      wire [MACRO_WIDTH-1:0] macro_wdata;
      wire [MACRO_WIDTH-1:0] macro_rdata;

      assign macro_wdata[WIDTH-1:0] = wdata;
      if (WIDTH < MACRO_WIDTH) begin : g_pad
        assign macro_wdata[MACRO_WIDTH-1:WIDTH] = {(MACRO_WIDTH - WIDTH) {1'b0}};
      end

      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );

      assign rdata = macro_rdata[WIDTH-1:0];

    end else begin : g_array

      // ----------------------------------------------------------------------
      // Register array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem_q   [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // Users may read rdata only in the clock after a read, because the
      // macro does not hold it. The array holds it for simulation.
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
