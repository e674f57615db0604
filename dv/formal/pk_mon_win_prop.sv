// ============================================================================
// pk_mon_win_prop.sv : formal wrapper of the monitor window
// ============================================================================

module pk_mon_win_prop #(
    parameter int EVT_W    = 3,
    parameter int BUCKETS  = 4,
    parameter int BUCKET_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             boundary,
    input logic [EVT_W-1:0] evt
);

  localparam int SUM_W = BUCKET_W + $clog2(BUCKETS);
  localparam int REF_W = SUM_W + 2;
  localparam logic [BUCKET_W-1:0] BUCKET_MAX = '1;

  logic [SUM_W-1:0] sum;

  pk_mon_win #(
      .EVT_W    (EVT_W),
      .BUCKETS  (BUCKETS),
      .BUCKET_W (BUCKET_W),
      .SUM_W    (SUM_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .boundary (boundary),
      .evt      (evt),
      .sum      (sum)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // ==========================================================================
  // Reference buckets
  // ==========================================================================
  // Bucket 0 is in progress. Each bucket holds its own events, saturated at
  // its largest value, and a boundary starts a new bucket 0 with the events
  // of its clock while the oldest bucket leaves the window.
  logic [BUCKET_W-1:0] ref_q[BUCKETS];
  logic [   REF_W-1:0] ref_total;
  logic [   REF_W-1:0] ref_total_q;

  wire [BUCKET_W:0] ref_grown = {1'b0, ref_q[0]} + (BUCKET_W + 1)'(evt);

  always_comb begin
    ref_total = '0;
    for (int k = 0; k < BUCKETS; k++) ref_total += REF_W'(ref_q[k]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < BUCKETS; k++) ref_q[k] <= '0;
    end else if (clear) begin
      for (int k = 0; k < BUCKETS; k++) ref_q[k] <= '0;
    end else if (boundary) begin
      for (int k = 1; k < BUCKETS; k++) ref_q[k] <= ref_q[k-1];
      ref_q[0] <= BUCKET_W'(evt);
    end else begin
      ref_q[0] <= ref_grown[BUCKET_W] ? BUCKET_MAX : ref_grown[BUCKET_W-1:0];
    end
  end

  // The sum is one clock behind the buckets, and a clear empties both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_total_q <= '0;
    end else begin
      ref_total_q <= clear ? '0 : ref_total;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Sum equals the total of the window's buckets, each event counted
      // once and a saturated bucket's refused events never
      a_sum_total : assert (REF_W'(sum) == ref_total_q);
    end
  end

  // The buckets and the terms in flight to the sum have no port, so these
  // assertions tie them to the reference to keep the induction at depth 1.
  always_comb begin
    if (rst_n) begin
      a_bucket_current : assert (u_dut.cur_q == ref_q[0]);
      a_sum_pending :
      assert (REF_W'(sum) + REF_W'(u_dut.added_q) - REF_W'(u_dut.expired_q) == ref_total);
    end
  end

  for (genvar k = 1; k < BUCKETS; k++) begin : g_done
    always_comb begin
      if (rst_n) a_bucket_done : assert (u_dut.done_q[(k-1)*BUCKET_W+:BUCKET_W] == ref_q[k]);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_saturate : cover (ref_q[0] == BUCKET_MAX && evt != '0 && !boundary);
      c_expire_saturated : cover (ref_q[BUCKETS-1] == BUCKET_MAX && boundary && !clear);
      c_full_window : cover (ref_total_q == REF_W'(BUCKETS * BUCKET_MAX));
      c_clear_loaded : cover (clear && ref_total_q != '0 && evt != '0);
    end
  end

endmodule
