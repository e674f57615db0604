// ============================================================================
// pk_dft_point.v : drift tracker probe points of one parameter
// ============================================================================

module pk_dft_point (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [7:0] cfg_trk_margin,
    input wire [3:0] cfg_trk_floor,
    input wire [7:0] cfg_trk_range,

    // Parameter
    input wire [12:0] value_sel,
    input wire [12:0] low_sel,
    input wire [12:0] high_sel,
    input wire [12:0] max_sel,
    input wire        has_sel,
    input wire        ref_ok,

    // Probe points and step targets
    output reg [ 2:0] mode_s4,
    output reg [12:0] plus_s4,
    output reg [12:0] minus_s4,
    output reg        up_ok_s5,
    output reg        down_ok_s5,
    output reg [12:0] up_s5,
    output reg [12:0] down_s5
);

  `include "pk_defs.vh"

  localparam integer VW = PK_RXPH_W;
  localparam integer SW = VW + 1;

  localparam [2:0] MODE_NONE = PK_DFT_MODE_NONE;
  localparam [2:0] MODE_LIMIT = PK_DFT_MODE_LIMIT;
  localparam [2:0] MODE_PAIR = PK_DFT_MODE_PAIR;
  localparam [2:0] MODE_EDGE_LO = PK_DFT_MODE_EDGE_LO;
  localparam [2:0] MODE_EDGE_HI = PK_DFT_MODE_EDGE_HI;

  localparam [VW-1:0] V_ONE = {{(VW - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Probe points, five stages
  // ==========================================================================
  // The stages run every clock. Live values and edges only change on a
  // rollback, a swap or a training load, so the sequencer waits for the
  // stages to fill after a parameter change or a rollback.

  // Stage 1: eye width and room to the upper end
  reg [VW-1:0] value_s1;
  reg [VW-1:0] low_s1;
  reg [VW-1:0] max_s1;
  reg          has_s1;
  reg [SW-1:0] width_s1;
  reg [SW-1:0] room_hi_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_s1   <= {VW{1'b0}};
      low_s1     <= {VW{1'b0}};
      max_s1     <= {VW{1'b0}};
      has_s1     <= 1'b0;
      width_s1   <= {SW{1'b0}};
      room_hi_s1 <= {SW{1'b0}};
    end else begin
      value_s1   <= value_sel;
      low_s1     <= low_sel;
      max_s1     <= max_sel;
      has_s1     <= has_sel;
      width_s1   <= {1'b0, high_sel} - {1'b0, low_sel};
      room_hi_s1 <= {1'b0, max_sel} - {1'b0, value_sel};
    end
  end

  // Stage 2: half widths, centre and D
  // D reaches D_MARGIN past the trained edges, where the error counts are
  // steep in the offset, so the two sums weigh the centre and not the
  // rare errors deep inside the eye
  wire [SW-1:0] half_lo_s1 = {width_s1[SW-1], width_s1[SW-1:1]};

  reg           bad_s2;
  reg           has_s2;
  reg  [VW-1:0] max_s2;
  reg  [VW-1:0] room_hi_s2;
  reg  [VW-1:0] half_lo_s2;
  reg  [VW-1:0] half_hi_s2;
  reg  [SW-1:0] centre_s2;
  reg  [SW-1:0] dist_s2;
  reg           narrow_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_s2     <= 1'b1;
      has_s2     <= 1'b0;
      max_s2     <= {VW{1'b0}};
      room_hi_s2 <= {VW{1'b0}};
      half_lo_s2 <= {VW{1'b0}};
      half_hi_s2 <= {VW{1'b0}};
      centre_s2  <= {SW{1'b0}};
      dist_s2    <= {SW{1'b0}};
      narrow_s2  <= 1'b1;
    end else begin
      bad_s2     <= width_s1[SW-1];
      has_s2     <= has_s1;
      max_s2     <= max_s1;
      room_hi_s2 <= room_hi_s1[SW-1] ? {VW{1'b0}} : room_hi_s1[VW-1:0];
      half_lo_s2 <= half_lo_s1[VW-1:0];
      half_hi_s2 <= width_s1[VW-1:0] - half_lo_s1[VW-1:0];
      centre_s2  <= {1'b0, low_s1} + half_lo_s1;
      dist_s2    <= half_lo_s1 + {{(SW - 8) {1'b0}}, cfg_trk_margin};
      narrow_s2  <= half_lo_s1 == {SW{1'b0}};
    end
  end

  // Stage 3: clipping, probe candidates and clamp window
  // Edges of zero width, as before training or after a restore without
  // them, leave the lane unprobed
  wire          dist_pos = !narrow_s2 && !dist_s2[SW-1] && (dist_s2 != {SW{1'b0}});
  wire [VW-1:0] dist_v = dist_s2[VW-1:0];
  wire [VW-1:0] floor_v = {{(VW - 4) {1'b0}}, cfg_trk_floor};
  wire [SW-1:0] range_s = {{(SW - 8) {1'b0}}, cfg_trk_range};

  reg           ok_s3;
  reg           near_s3;
  reg           clip_hi_s3;
  reg           clip_lo_s3;
  reg  [VW-1:0] max_s3;
  reg  [VW-1:0] plus_s3;
  reg  [VW-1:0] minus_s3;
  reg  [SW-1:0] edge_lo_s3;
  reg  [SW-1:0] edge_hi_s3;
  reg  [SW-1:0] bound_lo_s3;
  reg  [SW-1:0] bound_hi_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_s3       <= 1'b0;
      near_s3     <= 1'b0;
      clip_hi_s3  <= 1'b0;
      clip_lo_s3  <= 1'b0;
      max_s3      <= {VW{1'b0}};
      plus_s3     <= {VW{1'b0}};
      minus_s3    <= {VW{1'b0}};
      edge_lo_s3  <= {SW{1'b0}};
      edge_hi_s3  <= {SW{1'b0}};
      bound_lo_s3 <= {SW{1'b0}};
      bound_hi_s3 <= {SW{1'b0}};
    end else begin
      ok_s3       <= has_s2 && !bad_s2 && dist_pos;
      near_s3     <= (room_hi_s2 < floor_v) || (value_s1 < floor_v);
      clip_hi_s3  <= room_hi_s2 < dist_v;
      clip_lo_s3  <= value_s1 < dist_v;
      max_s3      <= max_s2;
      plus_s3     <= value_s1 + dist_v;
      minus_s3    <= value_s1 - dist_v;
      edge_lo_s3  <= {1'b0, value_s1} - {1'b0, half_lo_s2};
      edge_hi_s3  <= {1'b0, value_s1} + {1'b0, half_hi_s2};
      bound_lo_s3 <= centre_s2 - range_s;
      bound_hi_s3 <= centre_s2 + range_s;
    end
  end

  // Stage 4: probe mode and the two probe values
  // A side nearer to its range end than D is not probed, because a
  // symmetric clip would put both points inside the eye and vote nothing.
  // Both points then go to the other side's D, and their sum is compared
  // with the sum that the last pairs of this parameter left at their
  // centre. A parameter with no pair yet probes the other side's trained
  // edge and votes against PASS_TOL.
  wire [VW-1:0] edge_lo_v = edge_lo_s3[SW-1] ? {VW{1'b0}} : edge_lo_s3[VW-1:0];
  wire [VW-1:0] edge_hi_v = (edge_hi_s3 > {1'b0, max_s3}) ? max_s3 : edge_hi_s3[VW-1:0];
  wire [VW-1:0] far_lo_v = ref_ok ? minus_s3 : edge_lo_v;
  wire [VW-1:0] far_hi_v = ref_ok ? plus_s3 : edge_hi_v;

  reg  [   2:0] mode_d;
  reg  [VW-1:0] plus_d;
  reg  [VW-1:0] minus_d;

  always @(*) begin
    plus_d  = plus_s3;
    minus_d = minus_s3;
    if (!ok_s3) begin
      mode_d = MODE_NONE;
    end else if (near_s3 || (clip_hi_s3 && clip_lo_s3)) begin
      mode_d = MODE_LIMIT;
    end else if (clip_hi_s3) begin
      mode_d  = MODE_EDGE_LO;
      plus_d  = far_lo_v;
      minus_d = far_lo_v;
    end else if (clip_lo_s3) begin
      mode_d  = MODE_EDGE_HI;
      plus_d  = far_hi_v;
      minus_d = far_hi_v;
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
      bound_lo_s4 <= {VW{1'b0}};
      bound_hi_s4 <= {VW{1'b0}};
    end else begin
      mode_s4     <= mode_d;
      plus_s4     <= plus_d;
      minus_s4    <= minus_d;
      bound_lo_s4 <= bound_lo_s3[SW-1] ? {VW{1'b0}} : bound_lo_s3[VW-1:0];
      bound_hi_s4 <= (bound_hi_s3 > {1'b0, max_s3}) ? max_s3 : bound_hi_s3[VW-1:0];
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
