// ============================================================================
// pk_glue.v : reset synchronizer, DFI input register, termination
// ============================================================================

module pk_glue (
    input wire pk_clk,
    input wire pk_rst_n,

    // DFI inputs
    input wire        dfi_cmd_valid,
    input wire [ 2:0] dfi_cmd_op,
    input wire [31:0] dfi_cmd_addr,
    input wire        dfi_rddata_en,
    input wire        dfi_wrdata_en,

    // Termination
    input  wire [17:0] afe_term_en_cfg,
    input  wire        thr_term_force,
    output wire [17:0] afe_term_en,

    // Registered outputs
    output wire        rst_n,
    output reg         dfi_cmd_valid_q,
    output reg  [ 2:0] dfi_cmd_op_q,
    output reg  [31:0] dfi_cmd_addr_q,
    output reg         dfi_rddata_en_q,
    output reg         dfi_wrdata_en_q
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;

  // ==========================================================================
  // Reset
  // ==========================================================================
  pk_rst_sync u_rst_sync (
      .clk      (pk_clk),
      .rst_in_n (pk_rst_n),
      .rst_out_n(rst_n)
  );

  // ==========================================================================
  // DFI command input register
  // ==========================================================================
  // Every DFI command and its enables are registered before the command
  // path, so no controller input reaches deep logic in its own clock. The
  // write data keeps its own input register in the codec.
  always @(posedge pk_clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_cmd_valid_q <= 1'b0;
      dfi_cmd_op_q    <= PK_OP_NOP;
      dfi_cmd_addr_q  <= 32'd0;
      dfi_rddata_en_q <= 1'b0;
      dfi_wrdata_en_q <= 1'b0;
    end else begin
      dfi_cmd_valid_q <= dfi_cmd_valid;
      dfi_cmd_op_q    <= dfi_cmd_op;
      dfi_cmd_addr_q  <= dfi_cmd_addr;
      dfi_rddata_en_q <= dfi_rddata_en;
      dfi_wrdata_en_q <= dfi_wrdata_en;
    end
  end

  // ==========================================================================
  // Termination
  // ==========================================================================
  assign afe_term_en = afe_term_en_cfg | {RXL{thr_term_force}};

endmodule
