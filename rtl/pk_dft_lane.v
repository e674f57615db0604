// ============================================================================
// pk_dft_lane.v : drift tracker probes and decisions of one lane
// ============================================================================

module pk_dft_lane #(
    parameter integer HAS_TX = 1
) (
    input wire clk,
    input wire rst_n,

    // Gap control
    input wire [1:0] sel,
    input wire       gap_clear,
    input wire       set_plus,
    input wire       set_minus,
    input wire       restore,
    input wire       drop,
    input wire       add_centre,
    input wire       add_loop,
    input wire       add_plus,
    input wire       add_minus,
    input wire       verify_go,
    input wire       verify_on,
    input wire       base_update,
    input wire       centre_meas,
    input wire       loop_meas,
    input wire       decide,
    input wire       post,

    // Configuration
    input wire [2:0] cfg_trk_hyst,
    input wire [7:0] cfg_trk_margin,
    input wire [3:0] cfg_trk_floor,
    input wire [7:0] cfg_trk_range,
    input wire [7:0] cfg_rb_margin,
    input wire [7:0] cfg_pass_tol,

    // Lane state
    input wire        dead,
    input wire [12:0] live_rxph,
    input wire [ 6:0] live_thu,
    input wire [ 6:0] live_thl,
    input wire [ 9:0] live_txph,
    input wire [12:0] prev_rxph,
    input wire [ 6:0] prev_thu,
    input wire [ 6:0] prev_thl,
    input wire [ 9:0] prev_txph,

    // Trained eye edges
    input wire [12:0] edge_rx_lo,
    input wire [12:0] edge_rx_hi,
    input wire [ 6:0] edge_up_lo,
    input wire [ 6:0] edge_up_hi,
    input wire [ 6:0] edge_lo_lo,
    input wire [ 6:0] edge_lo_hi,
    input wire [ 9:0] edge_tx_lo,
    input wire [ 9:0] edge_tx_hi,

    // Burst results
    input wire [5:0] sym_err,
    input wire [5:0] up_err,
    input wire [5:0] lo_err,

    // Probe
    output reg  [12:0] prb_value,
    output wire        prb_en_rxph,
    output wire        prb_en_thu,
    output wire        prb_en_thl,
    output wire        prb_en_txph,

    // Shadow steps
    output reg [12:0] sh_rxph,
    output reg [ 6:0] sh_thu,
    output reg [ 6:0] sh_thl,
    output reg [ 9:0] sh_txph,
    output reg        sh_we_rxph,
    output reg        sh_we_thu,
    output reg        sh_we_thl,
    output reg        sh_we_txph,

    // Verify and status
    output reg  rollback,
    output reg  tx_changed,
    output wire clamp,
    output wire limit,
    output reg  clamp_evt,
    output reg  limit_evt
);

  `include "pk_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and codes
  // --------------------------------------------------------------------------
  localparam integer VW = PK_RXPH_W;
  localparam integer SW = VW + 1;
  localparam integer SUM_W = 8;
  localparam integer ACC_W = 4;
  localparam integer PAR_N = 4;

  localparam [1:0] PAR_RXPH = 2'd0;
  localparam [1:0] PAR_THU = 2'd1;
  localparam [1:0] PAR_THL = 2'd2;
  localparam [1:0] PAR_TXPH = 2'd3;

  // Probe modes of a parameter
  localparam [2:0] MODE_NONE = 3'd0;
  localparam [2:0] MODE_LIMIT = 3'd1;
  localparam [2:0] MODE_PAIR = 3'd2;
  localparam [2:0] MODE_EDGE_LO = 3'd3;
  localparam [2:0] MODE_EDGE_HI = 3'd4;

  localparam [VW-1:0] RXPH_MAX = PK_RXPH_MAX[VW-1:0];
  localparam [VW-1:0] DAC_MAX = PK_DAC_MAX[VW-1:0];
  localparam [VW-1:0] TXPH_MAX = PK_TXPH_MAX[VW-1:0];
  localparam [VW-1:0] V_ONE = {{(VW - 1) {1'b0}}, 1'b1};
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
  localparam [ACC_W-1:0] ACC_ZERO = {ACC_W{1'b0}};

  // ==========================================================================
  // Selected parameter
  // ==========================================================================
  // Local copy of the select, so the parameter muxes of every lane do not
  // hang on one net
  reg [1:0] sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= PAR_RXPH;
    end else begin
      sel_q <= sel;
    end
  end

  reg [VW-1:0] value_sel;
  reg [VW-1:0] low_sel;
  reg [VW-1:0] high_sel;
  reg [VW-1:0] max_sel;
  reg          has_sel;

  always @(*) begin
    case (sel_q)
      PAR_THU: begin
        value_sel = {{(VW - PK_DAC_W) {1'b0}}, live_thu};
        low_sel   = {{(VW - PK_DAC_W) {1'b0}}, edge_up_lo};
        high_sel  = {{(VW - PK_DAC_W) {1'b0}}, edge_up_hi};
        max_sel   = DAC_MAX;
        has_sel   = 1'b1;
      end
      PAR_THL: begin
        value_sel = {{(VW - PK_DAC_W) {1'b0}}, live_thl};
        low_sel   = {{(VW - PK_DAC_W) {1'b0}}, edge_lo_lo};
        high_sel  = {{(VW - PK_DAC_W) {1'b0}}, edge_lo_hi};
        max_sel   = DAC_MAX;
        has_sel   = 1'b1;
      end
      PAR_TXPH: begin
        value_sel = {{(VW - PK_TXPH_W) {1'b0}}, live_txph};
        low_sel   = {{(VW - PK_TXPH_W) {1'b0}}, edge_tx_lo};
        high_sel  = {{(VW - PK_TXPH_W) {1'b0}}, edge_tx_hi};
        max_sel   = TXPH_MAX;
        has_sel   = (HAS_TX != 0);
      end
      default: begin
        value_sel = live_rxph;
        low_sel   = edge_rx_lo;
        high_sel  = edge_rx_hi;
        max_sel   = RXPH_MAX;
        has_sel   = 1'b1;
      end
    endcase
  end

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
  wire [SW-1:0] half_lo_s1 = {width_s1[SW-1], width_s1[SW-1:1]};

  reg           bad_s2;
  reg           has_s2;
  reg  [VW-1:0] max_s2;
  reg  [VW-1:0] room_hi_s2;
  reg  [VW-1:0] half_lo_s2;
  reg  [VW-1:0] half_hi_s2;
  reg  [SW-1:0] centre_s2;
  reg  [SW-1:0] dist_s2;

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
    end else begin
      bad_s2     <= width_s1[SW-1];
      has_s2     <= has_s1;
      max_s2     <= max_s1;
      room_hi_s2 <= room_hi_s1[SW-1] ? {VW{1'b0}} : room_hi_s1[VW-1:0];
      half_lo_s2 <= half_lo_s1[VW-1:0];
      half_hi_s2 <= width_s1[VW-1:0] - half_lo_s1[VW-1:0];
      centre_s2  <= {1'b0, low_s1} + half_lo_s1;
      dist_s2    <= half_lo_s1 - {{(SW - 8) {1'b0}}, cfg_trk_margin};
    end
  end

  // Stage 3: clipping, probe candidates and clamp window
  wire          dist_pos = !dist_s2[SW-1] && (dist_s2 != {SW{1'b0}});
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
  // A side nearer to its range end than D is not probed. Both points then
  // sit where the trained eye edge of the other side should be, so the
  // vote keeps its sign where a symmetric clip would put both points
  // inside the eye and vote nothing.
  wire [VW-1:0] edge_lo_v = edge_lo_s3[SW-1] ? {VW{1'b0}} : edge_lo_s3[VW-1:0];
  wire [VW-1:0] edge_hi_v = (edge_hi_s3 > {1'b0, max_s3}) ? max_s3 : edge_hi_s3[VW-1:0];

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
      plus_d  = edge_lo_v;
      minus_d = edge_lo_v;
    end else if (clip_lo_s3) begin
      mode_d  = MODE_EDGE_HI;
      plus_d  = edge_hi_v;
      minus_d = edge_hi_v;
    end else begin
      mode_d = MODE_PAIR;
    end
  end

  reg [   2:0] mode_s4;
  reg [VW-1:0] plus_s4;
  reg [VW-1:0] minus_s4;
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
  reg          up_ok_s5;
  reg          down_ok_s5;
  reg [VW-1:0] up_s5;
  reg [VW-1:0] down_s5;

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

  // ==========================================================================
  // Probe register
  // ==========================================================================
  reg        rolled_q;
  reg        prb_on_q;
  reg        part_q;
  reg  [2:0] mode_q;
  reg  [1:0] par_q;

  wire       part_d = !dead && !rolled_q && has_s2;
  wire       probe_d = part_d && (mode_s4 != MODE_NONE) && (mode_s4 != MODE_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_on_q  <= 1'b0;
      prb_value <= {VW{1'b0}};
      part_q    <= 1'b0;
      mode_q    <= MODE_NONE;
      par_q     <= PAR_RXPH;
    end else if (drop || restore) begin
      prb_on_q <= 1'b0;
    end else if (set_plus) begin
      prb_on_q  <= probe_d;
      prb_value <= plus_s4;
      part_q    <= part_d;
      mode_q    <= mode_s4;
      par_q     <= sel_q;
    end else if (set_minus) begin
      prb_value <= minus_s4;
    end
  end

  assign prb_en_rxph = prb_on_q && (par_q == PAR_RXPH);
  assign prb_en_thu  = prb_on_q && (par_q == PAR_THU);
  assign prb_en_thl  = prb_on_q && (par_q == PAR_THL);
  assign prb_en_txph = prb_on_q && (par_q == PAR_TXPH);

  // ==========================================================================
  // Error sums
  // ==========================================================================
  reg [SUM_W-1:0] sum_centre_q;
  reg [SUM_W-1:0] sum_loop_q;
  reg [SUM_W-1:0] sum_plus_q;
  reg [SUM_W-1:0] sum_minus_q;

  reg [      5:0] err_sel;

  always @(*) begin
    case (par_q)
      PAR_THU: err_sel = up_err;
      PAR_THL: err_sel = lo_err;
      default: err_sel = sym_err;
    endcase
  end

  function automatic [SUM_W-1:0] sat_add;
    input [SUM_W-1:0] sum;
    input [5:0] count;
    reg [SUM_W:0] total;
    begin
      total   = {1'b0, sum} + {{(SUM_W - 5) {1'b0}}, count};
      sat_add = total[SUM_W] ? SUM_MAX : total[SUM_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_centre_q <= {SUM_W{1'b0}};
      sum_loop_q   <= {SUM_W{1'b0}};
      sum_plus_q   <= {SUM_W{1'b0}};
      sum_minus_q  <= {SUM_W{1'b0}};
    end else begin
      if (gap_clear) begin
        sum_centre_q <= {SUM_W{1'b0}};
        sum_loop_q   <= {SUM_W{1'b0}};
      end else begin
        if (add_centre) sum_centre_q <= sat_add(sum_centre_q, sym_err);
        if (add_loop) sum_loop_q <= sat_add(sum_loop_q, sym_err);
      end

      if (set_plus) begin
        sum_plus_q  <= {SUM_W{1'b0}};
        sum_minus_q <= {SUM_W{1'b0}};
      end else begin
        if (add_plus) sum_plus_q <= sat_add(sum_plus_q, err_sel);
        if (add_minus) sum_minus_q <= sat_add(sum_minus_q, err_sel);
      end
    end
  end

  // ==========================================================================
  // Verify against the baselines
  // ==========================================================================
  reg  [SUM_W-1:0] base_rx_q;
  reg  [SUM_W-1:0] base_tx_q;
  reg              changed_q;

  wire [  SUM_W:0] limit_rx = {1'b0, base_rx_q} + {1'b0, cfg_rb_margin};
  wire [  SUM_W:0] limit_tx = {1'b0, base_tx_q} + {1'b0, cfg_rb_margin};
  wire             worse_rx = centre_meas && ({1'b0, sum_centre_q} > limit_rx);
  wire             worse_tx = loop_meas && ({1'b0, sum_loop_q} > limit_tx);
  wire             roll_d = verify_go && verify_on && changed_q && !dead && (worse_rx || worse_tx);

  // Settings that the last swap changed
  wire             tx_diff = (HAS_TX != 0) && (live_txph != prev_txph);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed_q  <= 1'b0;
      tx_changed <= 1'b0;
    end else begin
      changed_q <= (live_rxph != prev_rxph) || (live_thu != prev_thu) || (live_thl != prev_thl) ||
          tx_diff;
      tx_changed <= tx_diff && !dead;
    end
  end

  // A rolled-back lane keeps its old baseline, which belongs to the
  // restored value, and sits out the dither of this gap. Until a gap has
  // measured it, a baseline is that of the trained centre, taken as no
  // errors, so a bad swap straight after training is still rolled back.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_rx_q <= {SUM_W{1'b0}};
      base_tx_q <= {SUM_W{1'b0}};
      rollback  <= 1'b0;
      rolled_q  <= 1'b0;
    end else begin
      rollback <= roll_d;
      if (gap_clear) begin
        rolled_q <= 1'b0;
      end else if (roll_d) begin
        rolled_q <= 1'b1;
      end

      if (verify_go && base_update && !roll_d) begin
        if (centre_meas) begin
          base_rx_q <= sum_centre_q;
        end
        if (loop_meas) begin
          base_tx_q <= sum_loop_q;
        end
      end
    end
  end

  // ==========================================================================
  // Sign-sign decision
  // ==========================================================================
  reg [ACC_W*PAR_N-1:0] acc_q;
  reg [      PAR_N-1:0] pend_q;
  reg [      PAR_N-1:0] clamp_q;
  reg [      PAR_N-1:0] limit_q;
  reg                   up_ok_q;
  reg                   down_ok_q;
  reg [         VW-1:0] up_q;
  reg [         VW-1:0] down_q;

  // The step targets of the probed parameter are kept from the first
  // point, so the stages can fill for the next parameter meanwhile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_ok_q   <= 1'b0;
      down_ok_q <= 1'b0;
      up_q      <= {VW{1'b0}};
      down_q    <= {VW{1'b0}};
    end else if (set_plus) begin
      up_ok_q   <= up_ok_s5;
      down_ok_q <= down_ok_s5;
      up_q      <= up_s5;
      down_q    <= down_s5;
    end
  end

  wire [ACC_W-1:0] acc_cur = acc_q[ACC_W*par_q+:ACC_W];
  wire             fail_plus = sum_plus_q > cfg_pass_tol;
  wire             fail_minus = sum_minus_q > cfg_pass_tol;
  wire             both_fail = fail_plus && fail_minus;
  wire             both_pass = !fail_plus && !fail_minus;

  // Vote +1 moves toward the plus side, -1 toward the minus side. The
  // votes are registered: the sums settle one clock before the decision.
  reg              vote_up;
  reg              vote_down;
  reg              vote_up_q;
  reg              vote_down_q;

  always @(*) begin
    case (mode_q)
      MODE_PAIR: begin
        vote_up   = sum_minus_q > sum_plus_q;
        vote_down = sum_minus_q < sum_plus_q;
      end
      // Errors at the lower edge mean the eye has moved up
      MODE_EDGE_LO: begin
        vote_up   = both_fail;
        vote_down = both_pass;
      end
      MODE_EDGE_HI: begin
        vote_up   = both_pass;
        vote_down = both_fail;
      end
      default: begin
        vote_up   = 1'b0;
        vote_down = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_up_q   <= 1'b0;
      vote_down_q <= 1'b0;
    end else begin
      vote_up_q   <= vote_up;
      vote_down_q <= vote_down;
    end
  end

  wire [ACC_W-1:0] hyst = (cfg_trk_hyst == 3'd0) ? 4'd1 : {1'b0, cfg_trk_hyst};
  wire [ACC_W-1:0] acc_next = vote_up_q ? acc_cur + 4'd1 : vote_down_q ? acc_cur - 4'd1 : acc_cur;
  wire acc_neg = acc_next[ACC_W-1];
  wire step_up = !acc_neg && (acc_next >= hyst);
  wire step_down = acc_neg && ((ACC_ZERO - acc_next) >= hyst);
  wire             active = part_q && ((mode_q == MODE_PAIR) || (mode_q == MODE_EDGE_LO) ||
      (mode_q == MODE_EDGE_HI));
  wire take = decide && active;
  wire clamped = (step_up && !up_ok_q) || (step_down && !down_ok_q);
  wire moves = (step_up && up_ok_q) || (step_down && down_ok_q);
  wire [VW-1:0] target = step_up ? up_q : down_q;
  wire at_limit = decide && part_q && (mode_q == MODE_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q     <= {ACC_W * PAR_N{1'b0}};
      pend_q    <= {PAR_N{1'b0}};
      clamp_q   <= {PAR_N{1'b0}};
      limit_q   <= {PAR_N{1'b0}};
      sh_rxph   <= {VW{1'b0}};
      sh_thu    <= {PK_DAC_W{1'b0}};
      sh_thl    <= {PK_DAC_W{1'b0}};
      sh_txph   <= {PK_TXPH_W{1'b0}};
      clamp_evt <= 1'b0;
      limit_evt <= 1'b0;
    end else begin
      clamp_evt <= take && clamped && !clamp_q[par_q];
      limit_evt <= at_limit && !limit_q[par_q];

      if (roll_d) begin
        acc_q <= {ACC_W * PAR_N{1'b0}};
      end else if (take) begin
        acc_q[ACC_W*par_q+:ACC_W] <= (step_up || step_down) ? ACC_ZERO : acc_next;
      end

      if (decide && part_q) begin
        limit_q[par_q] <= mode_q == MODE_LIMIT;
      end

      if (take && clamped) begin
        clamp_q[par_q] <= 1'b1;
      end else if (take && moves) begin
        clamp_q[par_q] <= 1'b0;
      end

      // Steps wait for the end of the gap. Only the pending bits decide what
      // is posted, so the values load without the abort on their enables.
      if (post || drop) begin
        pend_q <= {PAR_N{1'b0}};
      end else if (take && moves) begin
        pend_q[par_q] <= 1'b1;
      end

      if (take && moves) begin
        case (par_q)
          PAR_THU:  sh_thu <= target[PK_DAC_W-1:0];
          PAR_THL:  sh_thl <= target[PK_DAC_W-1:0];
          PAR_TXPH: sh_txph <= target[PK_TXPH_W-1:0];
          default:  sh_rxph <= target;
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_we_rxph <= 1'b0;
      sh_we_thu  <= 1'b0;
      sh_we_thl  <= 1'b0;
      sh_we_txph <= 1'b0;
    end else begin
      sh_we_rxph <= post && pend_q[PAR_RXPH] && !dead;
      sh_we_thu  <= post && pend_q[PAR_THU] && !dead;
      sh_we_thl  <= post && pend_q[PAR_THL] && !dead;
      sh_we_txph <= post && pend_q[PAR_TXPH] && !dead;
    end
  end

  assign clamp = (clamp_q != {PAR_N{1'b0}}) && !dead;
  assign limit = (limit_q != {PAR_N{1'b0}}) && !dead;

endmodule
