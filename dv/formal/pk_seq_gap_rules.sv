// ============================================================================
// pk_seq_gap_rules.sv : refresh gap rules between sequencer and tracker
// ============================================================================

// The sequencer's proof asserts these rules on its outputs, and the
// tracker's proof assumes them in their place (ASSUME = 1), so both proofs
// rest on one text.
module pk_seq_gap_rules #(
    parameter bit ASSUME = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_trfc,
    input logic        own,
    input logic        seq_gap_start,
    input logic        seq_gap_active,
    input logic [15:0] seq_gap_left,
    input logic        seq_abort,
    input logic        dft_gap_done
);

  // ==========================================================================
  // Previous clock
  // ==========================================================================
  logic        past_valid = 1'b0;
  logic        own_q;
  logic        done_q;
  logic [15:0] left_q;
  logic [15:0] trfc_q;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    own_q      <= own;
    done_q     <= dft_gap_done;
    left_q     <= seq_gap_left;
    trfc_q     <= cfg_trfc;
  end

  wire after = past_valid;

  // ==========================================================================
  // Rules
  // ==========================================================================
  // Reset values
  wire r_reset = rst_n || !(own || seq_gap_start || seq_gap_active || seq_abort);

  wire r_flag = seq_gap_active == (seq_gap_left != 16'd0);
  wire r_own_gap = !own || seq_gap_active;
  wire r_abort = !seq_abort || !own;

  // Ownership begins only with a gap, counted from the tRFC of its REF and
  // with room for a registered hand-back
  wire r_own_rise = !after || own_q || !own || seq_gap_start;
  wire r_start_count = !after || !(seq_gap_start && own) || (seq_gap_left == trfc_q - 16'd1);
  wire r_start_room = !(seq_gap_start && own) || (seq_gap_left >= 16'd2);

  // An owned gap counts down one a clock
  wire r_count = !after || !(own_q && own) || (seq_gap_left == left_q - 16'd1);

  // A handed-back gap is never owned again
  wire r_done = !after || !done_q || !own || seq_gap_start;

  generate
    if (ASSUME) begin : g_assume
      always_comb begin
        r_reset_a : assume (r_reset);
        if (rst_n) begin
          r_flag_a : assume (r_flag);
          r_own_gap_a : assume (r_own_gap);
          r_abort_a : assume (r_abort);
          r_own_rise_a : assume (r_own_rise);
          r_start_count_a : assume (r_start_count);
          r_start_room_a : assume (r_start_room);
          r_count_a : assume (r_count);
          r_done_a : assume (r_done);
        end
      end
    end else begin : g_assert
      always_comb begin
        a_reset : assert (r_reset);
        if (rst_n) begin
          a_flag : assert (r_flag);
          a_own_gap : assert (r_own_gap);
          a_abort : assert (r_abort);
          a_own_rise : assert (r_own_rise);
          a_start_count : assert (r_start_count);
          a_start_room : assert (r_start_room);
          a_count : assert (r_count);
          a_done : assert (r_done);
        end
      end
    end
  endgenerate

endmodule
