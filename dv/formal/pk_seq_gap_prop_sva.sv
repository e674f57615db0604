// ============================================================================
// pk_seq_gap_prop_sva.sv : refresh gap rules on the sequencer outputs
// ============================================================================

module pk_seq_gap_prop_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_trfc,
    input logic [ 2:0] seq_owner,
    input logic        seq_gap_start,
    input logic        seq_gap_active,
    input logic [15:0] seq_gap_left,
    input logic        seq_abort,
    input logic        dft_gap_done
);

`include "pk_defs.vh"

  wire own = seq_owner == PK_OWN_DFT;

  // Flops that start at a random value reach their reset state at the first
  // edge in reset, so the reset values are checked from the second.
  logic [1:0] reset_clocks;

  initial reset_clocks = 2'd0;

  always @(posedge clk) begin
    if (rst_n) reset_clocks <= 2'd0;
    else if (reset_clocks != 2'd2) reset_clocks <= reset_clocks + 2'd1;
  end

  a_reset :
  assert property (@(posedge clk)
      !rst_n && reset_clocks == 2'd2 |-> !(own || seq_gap_start || seq_gap_active || seq_abort));

  // ==========================================================================
  // Gap count and ownership
  // ==========================================================================
  a_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gap_active == (seq_gap_left != 16'd0));

  a_own_gap :
  assert property (@(posedge clk) disable iff (!rst_n) own |-> seq_gap_active);

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_abort |-> !own);

  // Ownership begins only with a gap, counted from the tRFC of its REF
  a_own_rise :
  assert property (@(posedge clk) disable iff (!rst_n) own && !$past(own) |-> seq_gap_start);

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gap_start && own |-> seq_gap_left == $past(cfg_trfc) - 16'd1);

  // Room for the tracker's registered hand-back
  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gap_start && own |-> seq_gap_left >= 16'd2);

  // An owned gap counts down one a clock
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      own && $past(own) |-> seq_gap_left == $past(seq_gap_left) - 16'd1);

  // A handed-back gap is never owned again
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(dft_gap_done) && own |-> seq_gap_start);

endmodule

bind pk_seq pk_seq_gap_prop_sva u_pk_seq_gap_prop_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_trfc       (cfg_trfc),
    .seq_owner      (seq_owner),
    .seq_gap_start  (seq_gap_start),
    .seq_gap_active (seq_gap_active),
    .seq_gap_left   (seq_gap_left),
    .seq_abort      (seq_abort),
    .dft_gap_done   (dft_gap_done)
);
