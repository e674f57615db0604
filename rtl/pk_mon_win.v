// ============================================================================
// pk_mon_win.v : sliding window of sixteen saturating buckets
// ============================================================================

module pk_mon_win #(
    parameter integer EVT_W    = 5,
    parameter integer BUCKETS  = 16,
    parameter integer BUCKET_W = 16,
    parameter integer SUM_W    = BUCKET_W + $clog2(BUCKETS)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             boundary,
    input  wire [EVT_W-1:0] evt,
    output reg  [SUM_W-1:0] sum
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer DONE_N = BUCKETS - 1;
  localparam [BUCKET_W-1:0] BUCKET_MAX = {BUCKET_W{1'b1}};

  // ==========================================================================
  // Bucket in progress
  // ==========================================================================
  // A boundary closes the bucket in progress and starts a new one with the
  // events of its own clock. What a saturated bucket refuses never enters
  // the running sum, so the sum stays the exact total of the buckets. The
  // room left in a bucket that saturates is below evt, so its low bits hold
  // all of it.
  reg  [       BUCKET_W-1:0] cur_q;
  reg  [DONE_N*BUCKET_W-1:0] done_q;
  reg  [          EVT_W-1:0] added_q;
  reg  [       BUCKET_W-1:0] expired_q;

  wire [         BUCKET_W:0] cur_sum = {1'b0, cur_q} + {{BUCKET_W + 1 - EVT_W{1'b0}}, evt};
  wire                       cur_sat = cur_sum[BUCKET_W];
  wire [          EVT_W-1:0] room = ~cur_q[EVT_W-1:0];
  wire [          EVT_W-1:0] cur_added = cur_sat ? room : evt;
  wire [       BUCKET_W-1:0] oldest = done_q[(DONE_N-1)*BUCKET_W+:BUCKET_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q     <= {BUCKET_W{1'b0}};
      done_q    <= {DONE_N * BUCKET_W{1'b0}};
      added_q   <= {EVT_W{1'b0}};
      expired_q <= {BUCKET_W{1'b0}};
    end else if (clear) begin
      cur_q     <= {BUCKET_W{1'b0}};
      done_q    <= {DONE_N * BUCKET_W{1'b0}};
      added_q   <= {EVT_W{1'b0}};
      expired_q <= {BUCKET_W{1'b0}};
    end else if (boundary) begin
      cur_q     <= {{BUCKET_W - EVT_W{1'b0}}, evt};
      done_q    <= {done_q[0+:(DONE_N-1)*BUCKET_W], cur_q};
      added_q   <= evt;
      expired_q <= oldest;
    end else begin
      cur_q     <= cur_sat ? BUCKET_MAX : cur_sum[BUCKET_W-1:0];
      added_q   <= cur_added;
      expired_q <= {BUCKET_W{1'b0}};
    end
  end

  // ==========================================================================
  // Running sum, one clock behind the buckets
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum <= {SUM_W{1'b0}};
    end else if (clear) begin
      sum <= {SUM_W{1'b0}};
    end else begin
      sum <= sum + {{SUM_W - EVT_W{1'b0}}, added_q} - {{SUM_W - BUCKET_W{1'b0}}, expired_q};
    end
  end

endmodule
