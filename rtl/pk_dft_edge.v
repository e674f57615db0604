// ============================================================================
// pk_dft_edge.v : eye edges in use, trained or restored
// ============================================================================

module pk_dft_edge (
    // Trained edges
    input wire [125:0] thr_edge_up_lo,
    input wire [125:0] thr_edge_up_hi,
    input wire [125:0] thr_edge_lo_lo,
    input wire [125:0] thr_edge_lo_hi,
    input wire [233:0] tim_edge_rx_lo,
    input wire [233:0] tim_edge_rx_hi,
    input wire [159:0] tim_edge_tx_lo,
    input wire [159:0] tim_edge_tx_hi,

    // Restored edges
    input wire [125:0] reg_rs_edge_up_lo,
    input wire [125:0] reg_rs_edge_up_hi,
    input wire [125:0] reg_rs_edge_lo_lo,
    input wire [125:0] reg_rs_edge_lo_hi,
    input wire [233:0] reg_rs_edge_rx_lo,
    input wire [233:0] reg_rs_edge_rx_hi,
    input wire [159:0] reg_rs_edge_tx_lo,
    input wire [159:0] reg_rs_edge_tx_hi,

    // Edges in use
    output wire [125:0] trk_edge_up_lo,
    output wire [125:0] trk_edge_up_hi,
    output wire [125:0] trk_edge_lo_lo,
    output wire [125:0] trk_edge_lo_hi,
    output wire [233:0] trk_edge_rx_lo,
    output wire [233:0] trk_edge_rx_hi,
    output wire [159:0] trk_edge_tx_lo,
    output wire [159:0] trk_edge_tx_hi
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer PW = PK_RXPH_W;
  localparam integer TW = PK_TXPH_W;
  localparam integer DW = PK_DAC_W;

  // A training step that has not run since reset leaves its upper edge at
  // zero, and then the restored edge of that lane and parameter is used.
  // A retrain that skips a step so keeps the restored edges of that step.
  genvar l;
  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_rx
      wire rx_trained = tim_edge_rx_hi[PW*l+:PW] != {PW{1'b0}};
      wire up_trained = thr_edge_up_hi[DW*l+:DW] != {DW{1'b0}};
      wire lo_trained = thr_edge_lo_hi[DW*l+:DW] != {DW{1'b0}};

      assign trk_edge_rx_lo[PW*l+:PW] = rx_trained ? tim_edge_rx_lo[PW*l+:PW] :
          reg_rs_edge_rx_lo[PW*l+:PW];
      assign trk_edge_rx_hi[PW*l+:PW] = rx_trained ? tim_edge_rx_hi[PW*l+:PW] :
          reg_rs_edge_rx_hi[PW*l+:PW];
      assign trk_edge_up_lo[DW*l+:DW] = up_trained ? thr_edge_up_lo[DW*l+:DW] :
          reg_rs_edge_up_lo[DW*l+:DW];
      assign trk_edge_up_hi[DW*l+:DW] = up_trained ? thr_edge_up_hi[DW*l+:DW] :
          reg_rs_edge_up_hi[DW*l+:DW];
      assign trk_edge_lo_lo[DW*l+:DW] = lo_trained ? thr_edge_lo_lo[DW*l+:DW] :
          reg_rs_edge_lo_lo[DW*l+:DW];
      assign trk_edge_lo_hi[DW*l+:DW] = lo_trained ? thr_edge_lo_hi[DW*l+:DW] :
          reg_rs_edge_lo_hi[DW*l+:DW];
    end

    for (l = 0; l < DQL; l = l + 1) begin : g_tx
      wire tx_trained = tim_edge_tx_hi[TW*l+:TW] != {TW{1'b0}};

      assign trk_edge_tx_lo[TW*l+:TW] = tx_trained ? tim_edge_tx_lo[TW*l+:TW] :
          reg_rs_edge_tx_lo[TW*l+:TW];
      assign trk_edge_tx_hi[TW*l+:TW] = tx_trained ? tim_edge_tx_hi[TW*l+:TW] :
          reg_rs_edge_tx_hi[TW*l+:TW];
    end
  endgenerate

endmodule
