// ============================================================================
// pk_dft_point.v : drift tracker probe points of one parameter
// ============================================================================

module pk_dft_point #(
    parameter integer VW        = 13,
    // Zero lets the parameter select pick the range end. Any other value is
    // the range end itself, and the select is left unread.
    parameter integer FIXED_MAX = 0
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [7:0] cfg_trk_margin,
    input wire [3:0] cfg_trk_floor,
    input wire [7:0] cfg_trk_range,

    // Parameter
    input wire [   1:0] sel,
    input wire [VW-1:0] value_sel,
    input wire [VW-1:0] low_sel,
    input wire [VW-1:0] high_sel,
    input wire          has_sel,
    input wire          ref_ok,
    input wire          seek,
    input wire [VW-1:0] ref_dist,

    // Probe points and step targets
    output reg [   2:0] mode_s4,
    output reg [VW-1:0] plus_s4,
    output reg [VW-1:0] minus_s4,
    output reg [VW-1:0] dist_s4,
    output reg          by_ref_s4,
    output reg          floor_s4,
    output reg          same_s4,
    output reg          up_ok_s5,
    output reg          down_ok_s5,
    output reg [VW-1:0] up_s5,
    output reg [VW-1:0] down_s5
);

  `include "pk_defs.vh"

  localparam integer SW = VW + 1;
  // Distances and clamp bounds reach past the range by up to the 8-bit
  // TRK_MARGIN and TRK_RANGE
  localparam integer DW = (VW > 8 ? VW : 8) + 1;

  localparam [2:0] MODE_NONE = PK_DFT_MODE_NONE;
  localparam [2:0] MODE_LIMIT = PK_DFT_MODE_LIMIT;
  localparam [2:0] MODE_PAIR = PK_DFT_MODE_PAIR;
  localparam [2:0] MODE_EDGE_LO = PK_DFT_MODE_EDGE_LO;
  localparam [2:0] MODE_EDGE_HI = PK_DFT_MODE_EDGE_HI;

  // Parameter codes of the select
  localparam [1:0] PAR_THU = 2'd1;
  localparam [1:0] PAR_THL = 2'd2;
  localparam [1:0] PAR_TXPH = 2'd3;

  localparam [VW-1:0] V_ONE = {{(VW - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Range end
  // ==========================================================================
  // The range end is decoded from a staged select and never registered,
  // because registered constants leave the equivalence check with merged
  // copies that have no partner in the netlist.
  wire [VW-1:0] max_s0;
  wire [VW-1:0] max_s1;
  wire [VW-1:0] max_s3;

  generate
    if (FIXED_MAX != 0) begin : g_fixed
      localparam [VW-1:0] MAX_V = FIXED_MAX[VW-1:0];

      assign max_s0 = MAX_V;
      assign max_s1 = MAX_V;
      assign max_s3 = MAX_V;

      wire unused_sel = ^sel;
    end else begin : g_picked
      reg [1:0] sel_s1;
      reg [1:0] sel_s2;
      reg [1:0] sel_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sel_s1 <= 2'd0;
          sel_s2 <= 2'd0;
          sel_s3 <= 2'd0;
        end else begin
          sel_s1 <= sel;
          sel_s2 <= sel_s1;
          sel_s3 <= sel_s2;
        end
      end

      assign max_s0 = max_of(sel);
      assign max_s1 = max_of(sel_s1);
      assign max_s3 = max_of(sel_s3);
    end
  endgenerate

  function automatic [VW-1:0] max_of;
    input [1:0] code;
    begin
      case (code)
        PAR_THU, PAR_THL: max_of = PK_DAC_MAX[VW-1:0];
        PAR_TXPH:         max_of = PK_TXPH_MAX[VW-1:0];
        default:          max_of = PK_RXPH_MAX[VW-1:0];
      endcase
    end
  endfunction

  // ==========================================================================
  // Probe points, five stages
  // ==========================================================================
  // The stages run every clock. Live values and edges only change on a
  // rollback, a swap or a training load, so the sequencer waits for the
  // stages to fill after a parameter change or a rollback.

  // Stage 1: eye width and cut edge
  // The span runs from the live value to the edge away from the cut one
  wire          cut_hi_s0 = high_sel == max_s0;
  wire          cut_lo_s0 = low_sel == {VW{1'b0}};
  wire [SW-1:0] span_hi_s0 = {1'b0, value_sel} - {1'b0, low_sel};
  wire [SW-1:0] span_lo_s0 = {1'b0, high_sel} - {1'b0, value_sel};

  reg  [VW-1:0] value_s1;
  reg  [VW-1:0] low_s1;
  reg           has_s1;
  reg  [SW-1:0] width_s1;
  reg           cut_s1;
  reg  [SW-1:0] span_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_s1 <= {VW{1'b0}};
      low_s1   <= {VW{1'b0}};
      has_s1   <= 1'b0;
      width_s1 <= {SW{1'b0}};
      cut_s1   <= 1'b0;
      span_s1  <= {SW{1'b0}};
    end else begin
      value_s1 <= value_sel;
      low_s1   <= low_sel;
      has_s1   <= has_sel;
      width_s1 <= {1'b0, high_sel} - {1'b0, low_sel};
      cut_s1   <= cut_hi_s0 != cut_lo_s0;
      span_s1  <= cut_hi_s0 ? span_hi_s0 : span_lo_s0;
    end
  end

  // Stage 2: room to the upper end, centre and D
  // D reaches D_MARGIN past the trained edges, where the error counts are
  // steep in the offset, so the two sums weigh the centre and not the
  // rare errors deep inside the eye. An edge at its range end only marks
  // where the sweep stopped, and half the cut width would leave the points
  // inside the eye. With one edge cut, D therefore reaches D_MARGIN past the
  // other edge from the live value, and never less than half the width.
  // Once such a parameter holds a reference, D is the distance at which
  // the reference was summed. The live value can move to the cut side of
  // the cut width's middle, and half that width would then bring the pair
  // inside the eye, where both sums are zero and never vote.
  wire [SW-1:0] half_lo_s1 = {width_s1[SW-1], width_s1[SW-1:1]};
  wire [SW-1:0] room_hi_s1 = {1'b0, max_s1} - {1'b0, value_s1};
  wire          far_s1 = cut_s1 && !span_s1[SW-1] && (span_s1[VW-1:0] > half_lo_s1[VW-1:0]);
  wire [DW-1:0] margin_d = {{(DW - 8) {1'b0}}, cfg_trk_margin};
  wire [DW-1:0] dist_half_s1 = {{(DW - VW) {1'b0}}, half_lo_s1[VW-1:0]} + margin_d;
  wire [DW-1:0] dist_far_s1 = {{(DW - VW) {1'b0}}, span_s1[VW-1:0]} + margin_d;
  wire [DW-1:0] dist_ref_s1 = {{(DW - VW) {1'b0}}, ref_dist};
  wire          keep_s1 = cut_s1 && ref_ok;

  reg           bad_s2;
  reg           has_s2;
  reg  [VW-1:0] room_hi_s2;
  reg  [VW-1:0] centre_s2;
  reg  [DW-1:0] dist_s2;
  reg           narrow_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_s2     <= 1'b1;
      has_s2     <= 1'b0;
      room_hi_s2 <= {VW{1'b0}};
      centre_s2  <= {VW{1'b0}};
      dist_s2    <= {DW{1'b0}};
      narrow_s2  <= 1'b1;
    end else begin
      bad_s2     <= width_s1[SW-1];
      has_s2     <= has_s1;
      room_hi_s2 <= room_hi_s1[SW-1] ? {VW{1'b0}} : room_hi_s1[VW-1:0];
      centre_s2  <= low_s1 + half_lo_s1[VW-1:0];
      dist_s2    <= keep_s1 ? dist_ref_s1 : far_s1 ? dist_far_s1 : dist_half_s1;
      narrow_s2  <= half_lo_s1 == {SW{1'b0}};
    end
  end

  // Stage 3: clipping, probe candidates and clamp window
  // Edges of zero width, as before training or after a restore without
  // them, leave the lane unprobed. A negative width is caught by bad_s2,
  // so D needs no sign.
  wire          dist_pos = !narrow_s2 && (dist_s2 != {DW{1'b0}});
  wire [VW-1:0] dist_v = dist_s2[VW-1:0];
  wire [DW-1:0] room_d = {{(DW - VW) {1'b0}}, room_hi_s2};
  wire [DW-1:0] value_d = {{(DW - VW) {1'b0}}, value_s1};
  wire [VW-1:0] floor_v = {{(VW - 4) {1'b0}}, cfg_trk_floor};
  wire [DW-1:0] centre_d = {{(DW - VW) {1'b0}}, centre_s2};
  wire [DW-1:0] range_d = {{(DW - 8) {1'b0}}, cfg_trk_range};

  reg           ok_s3;
  reg           near_hi_s3;
  reg           near_lo_s3;
  reg           clip_hi_s3;
  reg           clip_lo_s3;
  reg  [VW-1:0] plus_s3;
  reg  [VW-1:0] minus_s3;
  reg           ref_ok_s3;
  reg           seek_s3;
  reg  [SW-1:0] ref_plus_s3;
  reg  [SW-1:0] ref_minus_s3;
  reg           bound_neg_s3;
  reg  [VW-1:0] bound_lo_s3;
  reg  [DW-1:0] bound_hi_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_s3        <= 1'b0;
      near_hi_s3   <= 1'b0;
      near_lo_s3   <= 1'b0;
      clip_hi_s3   <= 1'b0;
      clip_lo_s3   <= 1'b0;
      plus_s3      <= {VW{1'b0}};
      minus_s3     <= {VW{1'b0}};
      ref_ok_s3    <= 1'b0;
      seek_s3      <= 1'b0;
      ref_plus_s3  <= {SW{1'b0}};
      ref_minus_s3 <= {SW{1'b0}};
      bound_neg_s3 <= 1'b0;
      bound_lo_s3  <= {VW{1'b0}};
      bound_hi_s3  <= {DW{1'b0}};
    end else begin
      ok_s3        <= has_s2 && !bad_s2 && dist_pos;
      near_hi_s3   <= room_hi_s2 < floor_v;
      near_lo_s3   <= value_s1 < floor_v;
      clip_hi_s3   <= room_d < dist_s2;
      clip_lo_s3   <= value_d < dist_s2;
      plus_s3      <= value_s1 + dist_v;
      minus_s3     <= value_s1 - dist_v;
      ref_ok_s3    <= ref_ok;
      seek_s3      <= seek && ({{(DW - VW) {1'b0}}, ref_dist} > dist_s2);
      ref_plus_s3  <= {1'b0, value_s1} + {1'b0, ref_dist};
      ref_minus_s3 <= {1'b0, value_s1} - {1'b0, ref_dist};
      bound_neg_s3 <= range_d > centre_d;
      bound_lo_s3  <= centre_s2 - range_d[VW-1:0];
      bound_hi_s3  <= centre_d + range_d;
    end
  end

  // Stage 4: probe mode and the two probe values
  // A side nearer to its range end than D is not probed, because a
  // symmetric clip would put both points inside the eye and vote nothing.
  // Both points then go to the other side, at the distance at which the
  // reference of this parameter was summed, and their sum is compared with
  // it. With no reference, or one whose distance does not fit that side,
  // both points go to the other side's D and the sum becomes the reference.
  // A lane that is still seeking its reference places them at the seek
  // distance instead, where that lies past D and fits. A setting closer
  // than D_FLOOR to an end is probed on its inward side alone and flagged,
  // and the lane then counts only votes away from that end.
  wire          shut_hi = clip_hi_s3 || near_hi_s3;
  wire          shut_lo = clip_lo_s3 || near_lo_s3;
  wire          lo_fits = !ref_minus_s3[SW-1];
  wire          hi_fits = ref_plus_s3 <= {1'b0, max_s3};
  wire          at_ref_lo = (ref_ok_s3 || seek_s3) && lo_fits;
  wire          at_ref_hi = (ref_ok_s3 || seek_s3) && hi_fits;
  wire [DW-1:0] max_d = {{(DW - VW) {1'b0}}, max_s3};

  reg  [   2:0] mode_d;
  reg  [VW-1:0] plus_d;
  reg  [VW-1:0] minus_d;
  reg           by_ref_d;
  reg           at_ref_d;

  always @(*) begin
    plus_d   = plus_s3;
    minus_d  = minus_s3;
    by_ref_d = 1'b0;
    at_ref_d = 1'b0;
    if (!ok_s3) begin
      mode_d = MODE_NONE;
    end else if (shut_hi && shut_lo) begin
      mode_d = MODE_LIMIT;
    end else if (shut_hi) begin
      mode_d   = MODE_EDGE_LO;
      by_ref_d = at_ref_lo && ref_ok_s3;
      at_ref_d = at_ref_lo;
      plus_d   = at_ref_lo ? ref_minus_s3[VW-1:0] : minus_s3;
      minus_d  = plus_d;
    end else if (shut_lo) begin
      mode_d   = MODE_EDGE_HI;
      by_ref_d = at_ref_hi && ref_ok_s3;
      at_ref_d = at_ref_hi;
      minus_d  = at_ref_hi ? ref_plus_s3[VW-1:0] : plus_s3;
      plus_d   = minus_d;
    end else begin
      mode_d = MODE_PAIR;
    end
  end

  reg [VW-1:0] bound_lo_s4;
  reg [VW-1:0] bound_hi_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_s4     <= MODE_NONE;
      plus_s4     <= {VW{1'b0}};
      minus_s4    <= {VW{1'b0}};
      dist_s4     <= {VW{1'b0}};
      by_ref_s4   <= 1'b0;
      floor_s4    <= 1'b0;
      same_s4     <= 1'b0;
      bound_lo_s4 <= {VW{1'b0}};
      bound_hi_s4 <= {VW{1'b0}};
    end else begin
      mode_s4     <= mode_d;
      plus_s4     <= plus_d;
      minus_s4    <= minus_d;
      dist_s4     <= at_ref_d ? ref_dist : dist_v;
      by_ref_s4   <= by_ref_d;
      floor_s4    <= ok_s3 && (near_hi_s3 || near_lo_s3);
      same_s4     <= ref_ok && (ref_dist == dist_v);
      bound_lo_s4 <= bound_neg_s3 ? {VW{1'b0}} : bound_lo_s3;
      bound_hi_s4 <= (bound_hi_s3 > max_d) ? max_s3 : bound_hi_s3[VW-1:0];
    end
  end

  // Stage 5: step targets inside the clamp window, kept with the probe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_ok_s5   <= 1'b0;
      down_ok_s5 <= 1'b0;
      up_s5      <= {VW{1'b0}};
      down_s5    <= {VW{1'b0}};
    end else begin
      up_ok_s5   <= value_s1 < bound_hi_s4;
      down_ok_s5 <= value_s1 > bound_lo_s4;
      up_s5      <= value_s1 + V_ONE;
      down_s5    <= value_s1 - V_ONE;
    end
  end

endmodule
