// ============================================================================
// pk_seq_hand.v : thresholds of one bus hand-back
// ============================================================================

module pk_seq_hand #(
    parameter integer TIMER_W = 16,
    parameter integer MARGIN  = 4,
    parameter integer OFFSET  = 2
) (
    input wire clk,
    input wire rst_n,

    // Live fields, the margin added to MARGIN, and the stage 1 tREFI copy
    input wire [TIMER_W-1:0] cfg_trefi,
    input wire [TIMER_W-1:0] cfg_trfc,
    input wire [        3:0] margin_add,
    input wire [TIMER_W-1:0] trefi_q,
    input wire               settled,

    // Refresh timers
    input wire [TIMER_W-1:0] since_ref,
    input wire [TIMER_W-1:0] since_own,
    input wire               ref_need,

    // Hand-back allowed, and a REF it relies on
    output wire hand_ok,
    output wire hand_ref
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SUM_W = TIMER_W + 1;
  localparam integer LEAD_W = 5;

  localparam [SUM_W-1:0] SUM_ZERO = {SUM_W{1'b0}};
  localparam [SUM_W-1:0] SUM_LESS_ONE = {SUM_W{1'b1}};
  // Where no clock meets both rules, the hand-back is at most this many
  // clocks past tRFC from the last REF
  localparam integer LATE = 3;
  localparam integer LEAD_CLOCKS = MARGIN + OFFSET;
  localparam integer LATE_CLOCKS = LATE - OFFSET;

  localparam [LEAD_W-1:0] LEAD = LEAD_CLOCKS[LEAD_W-1:0];
  localparam [SUM_W-1:0] NEED_LESS = OFFSET[SUM_W-1:0];
  localparam [SUM_W-1:0] LATE_ADD = LATE_CLOCKS[SUM_W-1:0];
  localparam [TIMER_W-1:0] SHORT_MAX = OFFSET[TIMER_W-1:0];

  // ==========================================================================
  // Stage 1
  // ==========================================================================
  // Room is the last tREFI count in which a job may end before the next REF,
  // need the tRFC count since the slice's own REF.
  reg  [ SUM_W-1:0] room_q;
  reg  [ SUM_W-1:0] need_q;
  reg  [ SUM_W-1:0] late_q;
  reg               short_q;

  wire [LEAD_W-1:0] lead = {1'b0, margin_add} + LEAD;
  wire [ SUM_W-1:0] trefi_ext = {1'b0, cfg_trefi};
  wire [ SUM_W-1:0] trfc_ext = {1'b0, cfg_trfc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q  <= SUM_LESS_ONE;
      need_q  <= SUM_ZERO;
      late_q  <= SUM_ZERO;
      short_q <= 1'b0;
    end else begin
      room_q  <= trefi_ext - {{(SUM_W - LEAD_W) {1'b0}}, lead};
      need_q  <= trfc_ext - NEED_LESS;
      late_q  <= trfc_ext + LATE_ADD;
      short_q <= (cfg_trfc <= SHORT_MAX);
    end
  end

  // ==========================================================================
  // Stage 2
  // ==========================================================================
  // Whether a clock meets both rules, the tRFC count to wait for, and the
  // clocks j before a REF in which a job may end (bit j)
  reg                       fit_q;
  reg         [TIMER_W-1:0] own_q;
  reg         [ OFFSET-1:0] ahead_q;

  wire        [ OFFSET-1:0] ahead_d;
  wire        [ OFFSET-1:0] due_hit;

  wire signed [  SUM_W-1:0] room_signed = room_q;
  wire signed [  SUM_W-1:0] need_signed = need_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_q   <= 1'b0;
      own_q   <= {TIMER_W{1'b1}};
      ahead_q <= {OFFSET{1'b0}};
    end else begin
      fit_q   <= room_signed >= need_signed;
      own_q   <= need_q[TIMER_W] ? {TIMER_W{1'b0}} : need_q[TIMER_W-1:0];
      ahead_q <= ahead_d;
    end
  end

  // Clock j before a REF, which is due at the stage 1 copy of tREFI less j
  genvar j;
  generate
    for (j = 0; j < OFFSET; j = j + 1) begin : g_ahead
      localparam signed [SUM_W-1:0] BELOW = SUM_ZERO - j;
      localparam [TIMER_W-1:0] LESS = j;

      wire [TIMER_W-1:0] due_at;

      assign ahead_d[j] = (room_signed >= BELOW) && (need_signed <= BELOW);
      assign due_hit[j] = ahead_q[j] && (since_ref == due_at);

      if (j == 0) begin : g_now
        assign due_at = trefi_q;
      end else begin : g_early
        reg [TIMER_W-1:0] due_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            due_q <= {TIMER_W{1'b0}};
          end else begin
            due_q <= cfg_trefi - LESS;
          end
        end

        assign due_at = due_q;
      end
    end
  endgenerate

  // ==========================================================================
  // Hand-back
  // ==========================================================================
  wire room_pos = !room_q[TIMER_W];
  wire due = |due_hit;
  wire own_done = since_own >= own_q;
  wire early = room_pos && (since_ref <= room_q[TIMER_W-1:0]);
  wire late = ref_need ? short_q : own_done && ({1'b0, since_ref} <= late_q);

  assign hand_ok  = settled && (fit_q ? ((own_done && early) || due) : late);
  assign hand_ref = fit_q && due;

endmodule
