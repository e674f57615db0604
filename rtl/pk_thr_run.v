// ============================================================================
// pk_thr_run.v : streaming longest passing run of one slicer
// ============================================================================

module pk_thr_run (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       clear,
    input  wire       update,
    input  wire [6:0] code,
    input  wire       pass,
    output reg  [6:0] best_lo,
    output reg  [7:0] best_len
);

  reg  [6:0] run_lo_q;
  reg  [7:0] run_len_q;

  // Extend the current run, or start one at this code
  wire [6:0] run_lo_d = (run_len_q == 8'd0) ? code : run_lo_q;
  wire [7:0] run_len_d = run_len_q + 8'd1;

  // The first of several equally long runs is kept
  wire       longer = run_len_d > best_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_lo_q  <= 7'd0;
      run_len_q <= 8'd0;
      best_lo   <= 7'd0;
      best_len  <= 8'd0;
    end else if (clear) begin
      run_lo_q  <= 7'd0;
      run_len_q <= 8'd0;
      best_lo   <= 7'd0;
      best_len  <= 8'd0;
    end else if (update) begin
      if (pass) begin
        run_lo_q  <= run_lo_d;
        run_len_q <= run_len_d;
        if (longer) begin
          best_lo  <= run_lo_d;
          best_len <= run_len_d;
        end
      end else begin
        run_len_q <= 8'd0;
      end
    end
  end

endmodule
