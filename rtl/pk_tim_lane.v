// ============================================================================
// pk_tim_lane.v : per-lane point errors and longest passing run
// ============================================================================

module pk_tim_lane (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       clear,
    input  wire       res_valid,
    input  wire       res_last,
    input  wire [5:0] res_err,
    input  wire [7:0] pass_tol,
    input  wire [9:0] point_idx,
    output reg        point_pass,
    output reg  [9:0] best_len,
    output reg  [9:0] first_idx,
    output reg  [9:0] mid_idx,
    output reg  [9:0] last_idx
);

  `include "pk_defs.vh"

  localparam integer ACC_W = 10;
  localparam integer IDX_W = 10;

  // --------------------------------------------------------------------------
  // Errors of one point
  // --------------------------------------------------------------------------
  reg  [ACC_W-1:0] acc;
  reg              point_end;
  wire [ACC_W-1:0] sum = acc + {{(ACC_W - PK_ERRCNT_W) {1'b0}}, res_err};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc        <= {ACC_W{1'b0}};
      point_end  <= 1'b0;
      point_pass <= 1'b0;
    end else begin
      point_end <= res_valid && res_last && !clear;
      if (clear) begin
        acc <= {ACC_W{1'b0}};
      end else if (res_valid) begin
        acc <= res_last ? {ACC_W{1'b0}} : sum;
        if (res_last) begin
          point_pass <= (sum <= {{(ACC_W - 8) {1'b0}}, pass_tol});
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Streaming run tracker
  // --------------------------------------------------------------------------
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

  // --------------------------------------------------------------------------
  // Run edges and centre, as point indices
  // --------------------------------------------------------------------------
  wire [IDX_W-1:0] len_less = best_len - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_idx <= {IDX_W{1'b0}};
      mid_idx   <= {IDX_W{1'b0}};
      last_idx  <= {IDX_W{1'b0}};
    end else begin
      first_idx <= best_start;
      mid_idx   <= best_start + {1'b0, len_less[IDX_W-1:1]};
      last_idx  <= best_start + len_less;
    end
  end

endmodule
