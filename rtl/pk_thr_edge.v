// ============================================================================
// pk_thr_edge.v : level-crossing run of one slicer with half-code edges
// ============================================================================

module pk_thr_edge #(
    parameter integer SUM_W   = 10,
    parameter integer LEVEL_W = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               update,
    input  wire [        6:0] code,
    input  wire               pass,
    input  wire [  SUM_W-1:0] err,
    input  wire [LEVEL_W-1:0] level,
    output reg  [        6:0] best_lo,
    output reg  [        6:0] best_hi,
    output reg  [        7:0] best_len,
    output reg                best_top,
    output reg                lo_half,
    output reg                hi_half,
    output reg                lo_heavier
);

  localparam [SUM_W-1:0] ERR_MAX = {SUM_W{1'b1}};
  localparam integer WIDE_W = SUM_W + 1;

  // ==========================================================================
  // Current run
  // ==========================================================================
  // An edge lies between a failing and a passing code. Its crossing is in
  // the half nearer the passing code when the two counts add up to more than
  // twice the crossing level, with the error curve taken as straight between
  // them. The level input is twice the crossing level rounded down, which
  // gives the same answer for a whole sum.
  reg  [       6:0] run_lo_q;
  reg  [       7:0] run_len_q;
  reg  [ SUM_W-1:0] prev_err_q;
  reg               run_half_q;
  reg  [   SUM_W:0] run_sum_q;

  wire              run_start = (run_len_q == 8'd0);
  wire [       6:0] run_lo_d = run_start ? code : run_lo_q;
  wire [       7:0] run_len_d = run_len_q + 8'd1;
  wire [   SUM_W:0] start_sum = {1'b0, prev_err_q} + {1'b0, err};
  wire [WIDE_W-1:0] level_wide = {{(WIDE_W - LEVEL_W) {1'b0}}, level};
  wire              start_half = start_sum > level_wide;
  wire              run_half_d = run_start ? start_half : run_half_q;
  wire [   SUM_W:0] run_sum_d = run_start ? start_sum : run_sum_q;

  // The first of several equally long runs is kept
  wire              longer = run_len_d > best_len;

  // ==========================================================================
  // Longest run
  // ==========================================================================
  // A code outside the sweep counts as the largest error
  reg  [   SUM_W:0] best_lo_sum_q;
  reg  [ SUM_W-1:0] best_hi_err_q;
  reg  [ SUM_W-1:0] best_out_err_q;
  reg               best_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_lo_q       <= 7'd0;
      run_len_q      <= 8'd0;
      prev_err_q     <= ERR_MAX;
      run_half_q     <= 1'b0;
      run_sum_q      <= {(SUM_W + 1) {1'b0}};
      best_lo        <= 7'd0;
      best_hi        <= 7'd0;
      best_len       <= 8'd0;
      best_top       <= 1'b0;
      lo_half        <= 1'b0;
      best_lo_sum_q  <= {(SUM_W + 1) {1'b0}};
      best_hi_err_q  <= {SUM_W{1'b0}};
      best_out_err_q <= ERR_MAX;
      best_open_q    <= 1'b0;
    end else if (clear) begin
      run_lo_q       <= 7'd0;
      run_len_q      <= 8'd0;
      prev_err_q     <= ERR_MAX;
      run_half_q     <= 1'b0;
      run_sum_q      <= {(SUM_W + 1) {1'b0}};
      best_lo        <= 7'd0;
      best_hi        <= 7'd0;
      best_len       <= 8'd0;
      best_top       <= 1'b0;
      lo_half        <= 1'b0;
      best_lo_sum_q  <= {(SUM_W + 1) {1'b0}};
      best_hi_err_q  <= {SUM_W{1'b0}};
      best_out_err_q <= ERR_MAX;
      best_open_q    <= 1'b0;
    end else if (update) begin
      prev_err_q <= err;
      if (pass) begin
        run_lo_q   <= run_lo_d;
        run_len_q  <= run_len_d;
        run_half_q <= run_half_d;
        run_sum_q  <= run_sum_d;
        if (longer) begin
          best_lo        <= run_lo_d;
          best_hi        <= code;
          best_len       <= run_len_d;
          best_top       <= (code == 7'd127);
          lo_half        <= run_half_d;
          best_lo_sum_q  <= run_sum_d;
          best_hi_err_q  <= err;
          best_out_err_q <= ERR_MAX;
          best_open_q    <= 1'b1;
        end else begin
          best_open_q <= 1'b0;
        end
      end else begin
        run_len_q   <= 8'd0;
        best_open_q <= 1'b0;
        if (best_open_q) begin
          best_out_err_q <= err;
        end
      end
    end
  end

  // ==========================================================================
  // High edge
  // ==========================================================================
  wire [SUM_W:0] best_hi_sum = {1'b0, best_hi_err_q} + {1'b0, best_out_err_q};

  // With error curves of equal slope at both edges, the low edge's crossing
  // lies further toward the passing codes when its sum is the larger. This
  // settles a midpoint that falls exactly between two codes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_half    <= 1'b0;
      lo_heavier <= 1'b0;
    end else begin
      hi_half    <= best_hi_sum > level_wide;
      lo_heavier <= best_lo_sum_q > best_hi_sum;
    end
  end

endmodule
