// ============================================================================
// pk_thr_sweep.v : per-point error sums and run trackers
// ============================================================================

module pk_thr_sweep (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            clear,
    input  wire            enable,
    input  wire [     3:0] bursts,
    input  wire [     7:0] pass_tol,
    input  wire            pat_res_valid,
    input  wire [18*6-1:0] pat_res_up_err,
    input  wire [18*6-1:0] pat_res_lo_err,
    output reg  [     7:0] points_done,
    output wire [18*7-1:0] up_lo,
    output wire [18*8-1:0] up_len,
    output wire [18*7-1:0] lo_lo,
    output wire [18*8-1:0] lo_len,
    output wire [18*7-1:0] up_cross_lo,
    output wire [18*7-1:0] up_cross_hi,
    output wire [18*8-1:0] up_cross_len,
    output wire [  18-1:0] up_cross_top,
    output wire [  18-1:0] up_cross_lo_half,
    output wire [  18-1:0] up_cross_hi_half,
    output wire [  18-1:0] up_cross_heavy,
    output wire [18*7-1:0] lo_cross_lo,
    output wire [18*7-1:0] lo_cross_hi,
    output wire [18*8-1:0] lo_cross_len,
    output wire [  18-1:0] lo_cross_top,
    output wire [  18-1:0] lo_cross_lo_half,
    output wire [  18-1:0] lo_cross_hi_half,
    output wire [  18-1:0] lo_cross_heavy
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer ERR_W = PK_ERRCNT_W;

  // Fifteen bursts of forty symbols fit in ten bits
  localparam integer SUM_W = 10;

  // A slicer's centre is placed between the codes where its error count
  // crosses 5/32 of the symbols probed, close to half of the one level that
  // fails at each edge. Noise moves these crossings far less than it moves
  // the last error-free codes.
  // Twice the crossing level is 12.5 per burst, at most 187. It is held
  // rounded down, which changes no compare against a whole error sum.
  localparam integer CROSS_W = 8;
  localparam [CROSS_W-1:0] CROSS_RESET = 8'd12;
  localparam integer WIDE_W = SUM_W + 1;

  // --------------------------------------------------------------------------
  // Error sums over the bursts of one point
  // --------------------------------------------------------------------------
  reg     [          3:0] burst_q;
  reg     [          6:0] point_q;
  reg     [RXL*SUM_W-1:0] up_sum_q;
  reg     [RXL*SUM_W-1:0] lo_sum_q;

  reg                     point_s2;
  reg     [          6:0] code_s2;
  reg     [      RXL-1:0] up_pass_s2;
  reg     [      RXL-1:0] lo_pass_s2;
  reg     [      RXL-1:0] up_cross_s2;
  reg     [      RXL-1:0] lo_cross_s2;
  reg     [RXL*SUM_W-1:0] up_err_s2;
  reg     [RXL*SUM_W-1:0] lo_err_s2;
  reg     [  CROSS_W-1:0] cross_lim_q;

  wire    [          3:0] last_burst = (bursts == 4'd0) ? 4'd0 : bursts - 4'd1;
  wire    [          3:0] burst_count = last_burst + 4'd1;
  wire                    take = enable && pat_res_valid;
  wire                    last = take && (burst_q == last_burst);

  reg     [RXL*SUM_W-1:0] up_sum_d;
  reg     [RXL*SUM_W-1:0] lo_sum_d;
  reg     [      RXL-1:0] up_pass_d;
  reg     [      RXL-1:0] lo_pass_d;
  reg     [      RXL-1:0] up_cross_d;
  reg     [      RXL-1:0] lo_cross_d;

  integer                 l;

  always @(*) begin
    for (l = 0; l < RXL; l = l + 1) begin
      up_sum_d[l*SUM_W+:SUM_W] = up_sum_q[l*SUM_W+:SUM_W] +
          {{(SUM_W - ERR_W) {1'b0}}, pat_res_up_err[l*ERR_W+:ERR_W]};
      lo_sum_d[l*SUM_W+:SUM_W] = lo_sum_q[l*SUM_W+:SUM_W] +
          {{(SUM_W - ERR_W) {1'b0}}, pat_res_lo_err[l*ERR_W+:ERR_W]};
      up_pass_d[l] = up_sum_d[l*SUM_W+:SUM_W] <= {2'b00, pass_tol};
      lo_pass_d[l] = lo_sum_d[l*SUM_W+:SUM_W] <= {2'b00, pass_tol};
      up_cross_d[l] = {up_sum_d[l*SUM_W+:SUM_W], 1'b0} <=
          {{(WIDE_W - CROSS_W) {1'b0}}, cross_lim_q};
      lo_cross_d[l] = {lo_sum_d[l*SUM_W+:SUM_W], 1'b0} <=
          {{(WIDE_W - CROSS_W) {1'b0}}, cross_lim_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q     <= 4'd0;
      point_q     <= 7'd0;
      up_sum_q    <= {RXL * SUM_W{1'b0}};
      lo_sum_q    <= {RXL * SUM_W{1'b0}};
      point_s2    <= 1'b0;
      code_s2     <= 7'd0;
      up_pass_s2  <= {RXL{1'b0}};
      lo_pass_s2  <= {RXL{1'b0}};
      up_cross_s2 <= {RXL{1'b0}};
      lo_cross_s2 <= {RXL{1'b0}};
      up_err_s2   <= {RXL * SUM_W{1'b0}};
      lo_err_s2   <= {RXL * SUM_W{1'b0}};
    end else if (clear) begin
      burst_q  <= 4'd0;
      point_q  <= 7'd0;
      up_sum_q <= {RXL * SUM_W{1'b0}};
      lo_sum_q <= {RXL * SUM_W{1'b0}};
      point_s2 <= 1'b0;
    end else begin
      point_s2 <= last;
      if (last) begin
        burst_q     <= 4'd0;
        point_q     <= point_q + 7'd1;
        up_sum_q    <= {RXL * SUM_W{1'b0}};
        lo_sum_q    <= {RXL * SUM_W{1'b0}};
        code_s2     <= point_q;
        up_pass_s2  <= up_pass_d;
        lo_pass_s2  <= lo_pass_d;
        up_cross_s2 <= up_cross_d;
        lo_cross_s2 <= lo_cross_d;
        up_err_s2   <= up_sum_d;
        lo_err_s2   <= lo_sum_d;
      end else if (take) begin
        burst_q  <= burst_q + 4'd1;
        up_sum_q <= up_sum_d;
        lo_sum_q <= lo_sum_d;
      end
    end
  end

  // Crossing level, twice 5/32 of the symbols of one point (12n + n/2)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_lim_q <= CROSS_RESET;
    end else begin
      cross_lim_q <= {1'b0, burst_count, 3'b000} + {2'b00, burst_count, 2'b00} +
          {5'b00000, burst_count[3:1]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      points_done <= 8'd0;
    end else if (clear) begin
      points_done <= 8'd0;
    end else if (point_s2) begin
      points_done <= points_done + 8'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Run trackers, one per lane and slicer
  // --------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < RXL; g = g + 1) begin : g_lane
      pk_thr_run u_up (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear),
          .update  (point_s2),
          .code    (code_s2),
          .pass    (up_pass_s2[g]),
          .best_lo (up_lo[g*7+:7]),
          .best_len(up_len[g*8+:8])
      );

      pk_thr_run u_lo (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear),
          .update  (point_s2),
          .code    (code_s2),
          .pass    (lo_pass_s2[g]),
          .best_lo (lo_lo[g*7+:7]),
          .best_len(lo_len[g*8+:8])
      );

      pk_thr_edge #(
          .SUM_W  (SUM_W),
          .LEVEL_W(CROSS_W)
      ) u_up_cross (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .update    (point_s2),
          .code      (code_s2),
          .pass      (up_cross_s2[g]),
          .err       (up_err_s2[g*SUM_W+:SUM_W]),
          .level     (cross_lim_q),
          .best_lo   (up_cross_lo[g*7+:7]),
          .best_hi   (up_cross_hi[g*7+:7]),
          .best_len  (up_cross_len[g*8+:8]),
          .best_top  (up_cross_top[g]),
          .lo_half   (up_cross_lo_half[g]),
          .hi_half   (up_cross_hi_half[g]),
          .lo_heavier(up_cross_heavy[g])
      );

      pk_thr_edge #(
          .SUM_W  (SUM_W),
          .LEVEL_W(CROSS_W)
      ) u_lo_cross (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .update    (point_s2),
          .code      (code_s2),
          .pass      (lo_cross_s2[g]),
          .err       (lo_err_s2[g*SUM_W+:SUM_W]),
          .level     (cross_lim_q),
          .best_lo   (lo_cross_lo[g*7+:7]),
          .best_hi   (lo_cross_hi[g*7+:7]),
          .best_len  (lo_cross_len[g*8+:8]),
          .best_top  (lo_cross_top[g]),
          .lo_half   (lo_cross_lo_half[g]),
          .hi_half   (lo_cross_hi_half[g]),
          .lo_heavier(lo_cross_heavy[g])
      );
    end
  endgenerate

endmodule
