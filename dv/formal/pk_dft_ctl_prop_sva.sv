// ============================================================================
// pk_dft_ctl_prop_sva.sv : tracker gap release assertions
// ============================================================================

module pk_dft_ctl_prop_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        own,
    input logic        seq_gap_active,
    input logic [15:0] seq_gap_left,
    input logic        dft_gap_done,
    input logic        dft_cmd_valid
);

  // The tracker hands every gap it owns back by the gap's last clock, with
  // seq_gap_left at 1 or more. A gap that a controller REF restarts in its
  // last clock does not end there, and is left out.
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      own && seq_gap_active && seq_gap_left == 16'd1 && !dft_gap_done |=> seq_gap_left != 16'd0);

  // No command from the clock of the hand-back on. One may still be offered
  // in the clock in which the bus is taken away.
  a_cmd_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dft_cmd_valid |-> !dft_gap_done && $past(own && !dft_gap_done));

endmodule

bind pk_dft_ctl pk_dft_ctl_prop_sva u_pk_dft_ctl_prop_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .own            (own),
    .seq_gap_active (seq_gap_active),
    .seq_gap_left   (seq_gap_left),
    .dft_gap_done   (dft_gap_done),
    .dft_cmd_valid  (dft_cmd_valid)
);
