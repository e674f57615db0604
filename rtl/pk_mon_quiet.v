// ============================================================================
// pk_mon_quiet.v : quiet count behind the monitor's all-clear
// ============================================================================

module pk_mon_quiet #(
    parameter integer BUCKETS = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     seq_init_complete,
    input  wire                     seq_retrain_done,
    input  wire                     cod_ill_valid,
    input  wire                     alarm,
    input  wire                     boundary,
    output reg  [$clog2(BUCKETS):0] quiet_q
);

  localparam integer QUIET_W = $clog2(BUCKETS) + 1;
  localparam [QUIET_W-1:0] QUIET_DONE = BUCKETS[QUIET_W-1:0];

  // Same restart as the windows
  wire win_clear = seq_retrain_done || !seq_init_complete;

  // ==========================================================================
  // First burst after the windows restart
  // ==========================================================================
  // The quiet count restarts with the windows and stays at zero until the
  // first controller burst is reported after them. The monitor sees no
  // traffic during a retrain or before the controller's first burst, so a
  // count run over those clocks would clear escalation on no evidence.
  reg  ill_valid_s1;
  reg  heard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ill_valid_s1 <= 1'b0;
    end else begin
      ill_valid_s1 <= cod_ill_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_q <= 1'b0;
    end else if (win_clear) begin
      heard_q <= 1'b0;
    end else if (ill_valid_s1) begin
      heard_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Bucket ends without an alarm
  // ==========================================================================
  wire quiet_restart = win_clear || !heard_q || alarm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= {QUIET_W{1'b0}};
    end else if (quiet_restart) begin
      quiet_q <= {QUIET_W{1'b0}};
    end else if (boundary && (quiet_q != QUIET_DONE)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

endmodule
