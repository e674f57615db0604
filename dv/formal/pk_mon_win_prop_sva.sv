// ============================================================================
// pk_mon_win_prop_sva.sv : monitor window sum against its buckets
// ============================================================================

module pk_mon_win_prop_sva #(
    parameter int EVT_W    = 5,
    parameter int BUCKETS  = 16,
    parameter int BUCKET_W = 16,
    parameter int SUM_W    = 20
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             boundary,
    input logic [EVT_W-1:0] evt,
    input logic [SUM_W-1:0] sum
);

  localparam int REF_W = SUM_W + 2;
  localparam logic [BUCKET_W-1:0] BUCKET_MAX = '1;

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
      ref_total_q <= '0;
    end else begin
      if (clear) begin
        for (int k = 0; k < BUCKETS; k++) ref_q[k] <= '0;
      end else if (boundary) begin
        for (int k = 1; k < BUCKETS; k++) ref_q[k] <= ref_q[k-1];
        ref_q[0] <= BUCKET_W'(evt);
      end else begin
        ref_q[0] <= ref_grown[BUCKET_W] ? BUCKET_MAX : ref_grown[BUCKET_W-1:0];
      end
      ref_total_q <= clear ? '0 : ref_total;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Sum equals the total of the window's buckets one clock earlier, each
  // event counted once and a saturated bucket's refused events never
  a_sum_total :
  assert property (@(posedge clk) disable iff (!rst_n) REF_W'(sum) == ref_total_q);

endmodule

bind pk_mon_win pk_mon_win_prop_sva #(
    .EVT_W    (EVT_W),
    .BUCKETS  (BUCKETS),
    .BUCKET_W (BUCKET_W),
    .SUM_W    (SUM_W)
) u_pk_mon_win_prop_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .boundary (boundary),
    .evt      (evt),
    .sum      (sum)
);
