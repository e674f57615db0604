// ============================================================================
// pk_tim_lane.v : per-lane sweep runs, crossing centre and edges
// ============================================================================

module pk_tim_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        res_valid,
    input  wire        res_last,
    input  wire [ 5:0] res_err,
    input  wire [ 7:0] pass_tol,
    input  wire [ 7:0] cross_level,
    input  wire [ 9:0] point_idx,
    input  wire [12:0] sweep_lo,
    input  wire [12:0] phase_max,
    output reg         point_pass,
    output reg  [ 9:0] best_len,
    output reg  [ 9:0] mid_idx,
    output wire        settled,
    output reg  [12:0] centre,
    output reg  [12:0] edge_lo,
    output reg  [12:0] edge_hi
);

  `include "pk_defs.vh"

  localparam integer ACC_W = 10;
  localparam integer IDX_W = 10;
  localparam integer PH_W = 13;
  localparam integer LAG = 5;

  localparam [ACC_W-1:0] ERR_MAX = {ACC_W{1'b1}};

  // --------------------------------------------------------------------------
  // Errors of one point
  // --------------------------------------------------------------------------
  reg  [ACC_W-1:0] acc;
  reg  [ACC_W-1:0] point_err;
  reg              point_end;
  wire [ACC_W-1:0] sum = acc + {{(ACC_W - PK_ERRCNT_W) {1'b0}}, res_err};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc        <= {ACC_W{1'b0}};
      point_err  <= {ACC_W{1'b0}};
      point_end  <= 1'b0;
      point_pass <= 1'b0;
    end else begin
      point_end <= res_valid && res_last && !clear;
      if (clear) begin
        acc <= {ACC_W{1'b0}};
      end else if (res_valid) begin
        acc <= res_last ? {ACC_W{1'b0}} : sum;
        if (res_last) begin
          point_err  <= sum;
          point_pass <= (sum <= {{(ACC_W - 8) {1'b0}}, pass_tol});
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage strobes after a point
  // --------------------------------------------------------------------------
  // Bit 0 marks the pair sums, bit 1 the crossing fraction, bit 2 the run
  // update, bit 3 the centre select and bit 4 the centre. The edges follow
  // one clock later, when the lane is settled.
  reg [LAG-1:0] stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {LAG{1'b0}};
    end else if (clear) begin
      stage_q <= {LAG{1'b0}};
    end else begin
      stage_q <= {stage_q[LAG-2:0], point_end};
    end
  end

  assign settled = !point_end && (stage_q == {LAG{1'b0}});

  // ==========================================================================
  // Error-free run
  // ==========================================================================
  // The first of equally long runs is kept
  reg  [IDX_W-1:0] run_start;
  reg  [IDX_W-1:0] run_len;
  reg  [IDX_W-1:0] best_start;
  wire [IDX_W-1:0] grown_start = (run_len == {IDX_W{1'b0}}) ? point_idx : run_start;
  wire [IDX_W-1:0] grown_len = run_len + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_start  <= {IDX_W{1'b0}};
      run_len    <= {IDX_W{1'b0}};
      best_start <= {IDX_W{1'b0}};
      best_len   <= {IDX_W{1'b0}};
    end else if (clear) begin
      run_start  <= {IDX_W{1'b0}};
      run_len    <= {IDX_W{1'b0}};
      best_start <= {IDX_W{1'b0}};
      best_len   <= {IDX_W{1'b0}};
    end else if (point_end) begin
      if (point_pass) begin
        run_start <= grown_start;
        run_len   <= grown_len;
        if (grown_len > best_len) begin
          best_start <= grown_start;
          best_len   <= grown_len;
        end
      end else begin
        run_len <= {IDX_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Crossing fraction between neighbouring points
  // ==========================================================================
  // Where one point of a pair passes the crossing level L and the other
  // fails it, the count is taken as straight between them and the crossing
  // lies (2q + 1)/8 of a step from the passing point. With p passing and f
  // failing, q counts the sums f + 3p, f + p and 3f + p below 4L, 2L and 4L,
  // which are the same three sums whichever point of the pair passes. The
  // count before the first point of a sweep is taken as the largest.
  reg  [ACC_W-1:0] prev_err;
  reg  [  ACC_W:0] pair_sum;
  reg  [ACC_W-1:0] pair_prev;
  reg  [IDX_W-1:0] pair_idx;
  reg              pair_pass;

  wire [ACC_W+1:0] level_x2 = {3'd0, cross_level, 1'b0};
  wire [ACC_W+1:0] level_x4 = {2'd0, cross_level, 2'b00};
  wire [ACC_W+1:0] sum_x1 = {1'b0, pair_sum};
  wire [ACC_W+1:0] sum_cur = sum_x1 + {1'b0, point_err, 1'b0};
  wire [ACC_W+1:0] sum_prev = sum_x1 + {1'b0, pair_prev, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_err  <= ERR_MAX;
      pair_sum  <= {(ACC_W + 1) {1'b0}};
      pair_prev <= {ACC_W{1'b0}};
      pair_idx  <= {IDX_W{1'b0}};
      pair_pass <= 1'b0;
    end else if (clear) begin
      prev_err  <= ERR_MAX;
      pair_sum  <= {(ACC_W + 1) {1'b0}};
      pair_prev <= {ACC_W{1'b0}};
      pair_idx  <= {IDX_W{1'b0}};
      pair_pass <= 1'b0;
    end else if (point_end) begin
      prev_err  <= point_err;
      pair_sum  <= {1'b0, prev_err} + {1'b0, point_err};
      pair_prev <= prev_err;
      pair_idx  <= point_idx;
      pair_pass <= (point_err <= {{(ACC_W - 8) {1'b0}}, cross_level});
    end
  end

  // The pair registers and the point's count hold until the next point
  reg [1:0] frac;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac <= 2'd0;
    end else if (stage_q[0]) begin
      frac <= {1'b0, sum_x1 < level_x2} + {1'b0, sum_cur < level_x4} + {1'b0, sum_prev < level_x4};
    end
  end

  // ==========================================================================
  // Crossing run
  // ==========================================================================
  // The longest run at or below the crossing level, the first of equal runs.
  // The run stays open while its last point is the latest one, so an open
  // run at the end of a sweep has lost its high edge.
  reg  [IDX_W-1:0] cross_run_lo;
  reg  [IDX_W-1:0] cross_run_len;
  reg  [      1:0] cross_run_frac;
  reg  [IDX_W-1:0] cross_lo;
  reg  [IDX_W-1:0] cross_hi;
  reg  [IDX_W-1:0] cross_len;
  reg  [      1:0] cross_frac_lo;
  reg  [      1:0] cross_frac_hi;
  reg              cross_open;

  wire             cross_start = (cross_run_len == {IDX_W{1'b0}});
  wire [IDX_W-1:0] cross_run_lo_d = cross_start ? pair_idx : cross_run_lo;
  wire [      1:0] cross_run_frac_d = cross_start ? frac : cross_run_frac;
  wire [IDX_W-1:0] cross_run_len_d = cross_run_len + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_run_lo   <= {IDX_W{1'b0}};
      cross_run_len  <= {IDX_W{1'b0}};
      cross_run_frac <= 2'd0;
      cross_lo       <= {IDX_W{1'b0}};
      cross_hi       <= {IDX_W{1'b0}};
      cross_len      <= {IDX_W{1'b0}};
      cross_frac_lo  <= 2'd0;
      cross_frac_hi  <= 2'd0;
      cross_open     <= 1'b0;
    end else if (clear) begin
      cross_run_lo   <= {IDX_W{1'b0}};
      cross_run_len  <= {IDX_W{1'b0}};
      cross_run_frac <= 2'd0;
      cross_lo       <= {IDX_W{1'b0}};
      cross_hi       <= {IDX_W{1'b0}};
      cross_len      <= {IDX_W{1'b0}};
      cross_frac_lo  <= 2'd0;
      cross_frac_hi  <= 2'd0;
      cross_open     <= 1'b0;
    end else if (stage_q[1]) begin
      if (pair_pass) begin
        cross_run_lo   <= cross_run_lo_d;
        cross_run_len  <= cross_run_len_d;
        cross_run_frac <= cross_run_frac_d;
        if (cross_run_len_d > cross_len) begin
          cross_lo      <= cross_run_lo_d;
          cross_hi      <= pair_idx;
          cross_len     <= cross_run_len_d;
          cross_frac_lo <= cross_run_frac_d;
          cross_open    <= 1'b1;
        end else begin
          cross_open <= 1'b0;
        end
      end else begin
        cross_run_len <= {IDX_W{1'b0}};
        cross_open    <= 1'b0;
        if (cross_open) begin
          cross_frac_hi <= frac;
        end
      end
    end
  end

  // ==========================================================================
  // Centre
  // ==========================================================================
  // The low crossing lies (2a + 1)/8 below the run's first point and the high
  // crossing (2b + 1)/8 above its last, a and b being the edge fractions, so
  // the midpoint is (lo + hi)/2 + (b - a)/8. Rounded to the nearest step, an
  // odd lo + hi goes up when b is at least a.
  //
  // The crossing centre needs both edges inside the sweep and a crossing
  // level above PASS_TOL. Otherwise the middle of the error-free run is used.
  wire [IDX_W:0] cross_sum = {1'b0, cross_lo} + {1'b0, cross_hi};
  wire cross_up = cross_sum[0] && (cross_frac_hi >= cross_frac_lo);
  wire             cross_ok = (cross_len != {IDX_W{1'b0}}) && (cross_lo != {IDX_W{1'b0}}) &&
      !cross_open && (pass_tol < cross_level);
  wire [IDX_W-1:0] len_less = best_len - 1'b1;
  wire [IDX_W-1:0] len_half = {1'b0, len_less[IDX_W-1:1]};

  reg [IDX_W-1:0] cross_mid;
  reg cross_use;
  reg [IDX_W-1:0] below;
  reg [IDX_W-1:0] above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_mid <= {IDX_W{1'b0}};
      cross_use <= 1'b0;
      mid_idx   <= {IDX_W{1'b0}};
      below     <= {IDX_W{1'b0}};
      above     <= {IDX_W{1'b0}};
    end else begin
      cross_mid <= cross_sum[IDX_W:1] + {{(IDX_W - 1) {1'b0}}, cross_up};
      cross_use <= cross_ok;
      mid_idx   <= best_start + len_half;
      below     <= len_half;
      above     <= len_less - len_half;
    end
  end

  // --------------------------------------------------------------------------
  // Centre and edges as phases
  // --------------------------------------------------------------------------
  // The edges keep the width of the error-free run and are placed about the
  // centre, so their midpoint is the trained phase.
  wire [IDX_W-1:0] centre_idx = cross_use ? cross_mid : mid_idx;
  wire [   PH_W:0] centre_sum = {1'b0, sweep_lo} + {{(PH_W - IDX_W + 1) {1'b0}}, centre_idx};
  wire [   PH_W:0] hi_sum = {1'b0, centre} + {{(PH_W - IDX_W + 1) {1'b0}}, above};
  wire [ PH_W-1:0] below_wide = {{(PH_W - IDX_W) {1'b0}}, below};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre  <= {PH_W{1'b0}};
      edge_lo <= {PH_W{1'b0}};
      edge_hi <= {PH_W{1'b0}};
    end else begin
      centre  <= (centre_sum > {1'b0, phase_max}) ? phase_max : centre_sum[PH_W-1:0];
      edge_lo <= (centre > below_wide) ? centre - below_wide : {PH_W{1'b0}};
      edge_hi <= (hi_sum > {1'b0, phase_max}) ? phase_max : hi_sum[PH_W-1:0];
    end
  end

endmodule
