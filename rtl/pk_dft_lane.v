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
    input wire       forget,
    input wire       relearn,
    input wire       ref_hold,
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
    output wire [ 6:0] prb_value_thl,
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
    output reg rollback,
    output reg tx_changed,
    output reg clamp,
    output reg limit,
    output reg clamp_evt,
    output reg limit_evt
);

  `include "pk_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and codes
  // --------------------------------------------------------------------------
  localparam integer VW = PK_RXPH_W;
  localparam integer SUM_W = 8;
  localparam integer ACC_W = 4;
  localparam integer PAR_N = 4;
  // A pair votes only when its two sums differ by more than this
  localparam [SUM_W-1:0] VOTE_DEAD = 8'd1;
  // A one-sided sum that becomes the reference must exceed this, twice the
  // dead band, or no later sum could vote away from the rail against it
  localparam [SUM_W:0] SEEK_MAX = {VOTE_DEAD, 1'b0};
  // One-sided sums averaged into a reference after the first one, none of
  // which votes
  localparam [1:0] AVG_SUMS = 2'd2;

  localparam [1:0] PAR_RXPH = 2'd0;
  localparam [1:0] PAR_THU = 2'd1;
  localparam [1:0] PAR_THL = 2'd2;
  localparam [1:0] PAR_TXPH = 2'd3;

  // Probe modes of a parameter
  localparam [2:0] MODE_NONE = PK_DFT_MODE_NONE;
  localparam [2:0] MODE_LIMIT = PK_DFT_MODE_LIMIT;
  localparam [2:0] MODE_PAIR = PK_DFT_MODE_PAIR;
  localparam [2:0] MODE_EDGE_LO = PK_DFT_MODE_EDGE_LO;
  localparam [2:0] MODE_EDGE_HI = PK_DFT_MODE_EDGE_HI;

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
  reg          has_sel;

  always @(*) begin
    case (sel_q)
      PAR_THU: begin
        value_sel = {{(VW - PK_DAC_W) {1'b0}}, live_thu};
        has_sel   = 1'b1;
      end
      PAR_THL: begin
        value_sel = {{(VW - PK_DAC_W) {1'b0}}, live_thl};
        has_sel   = 1'b1;
      end
      PAR_TXPH: begin
        value_sel = {{(VW - PK_TXPH_W) {1'b0}}, live_txph};
        has_sel   = (HAS_TX != 0);
      end
      default: begin
        value_sel = live_rxph;
        has_sel   = 1'b1;
      end
    endcase
  end

  // The edges are selected with the sequencer's select into registers that
  // stand beside sel_q, so the point unit's width subtracter starts at flops
  // and not at the edge inputs
  reg [VW-1:0] low_next;
  reg [VW-1:0] high_next;
  reg [VW-1:0] low_sel;
  reg [VW-1:0] high_sel;

  always @(*) begin
    case (sel)
      PAR_THU: begin
        low_next  = {{(VW - PK_DAC_W) {1'b0}}, edge_up_lo};
        high_next = {{(VW - PK_DAC_W) {1'b0}}, edge_up_hi};
      end
      PAR_THL: begin
        low_next  = {{(VW - PK_DAC_W) {1'b0}}, edge_lo_lo};
        high_next = {{(VW - PK_DAC_W) {1'b0}}, edge_lo_hi};
      end
      PAR_TXPH: begin
        low_next  = {{(VW - PK_TXPH_W) {1'b0}}, edge_tx_lo};
        high_next = {{(VW - PK_TXPH_W) {1'b0}}, edge_tx_hi};
      end
      default: begin
        low_next  = edge_rx_lo;
        high_next = edge_rx_hi;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_sel  <= {VW{1'b0}};
      high_sel <= {VW{1'b0}};
    end else begin
      low_sel  <= low_next;
      high_sel <= high_next;
    end
  end

  // ==========================================================================
  // Probe points
  // ==========================================================================
  // The upper and lower slicers err independently, so a threshold pair
  // probes both thresholds at once. The second point unit always works on
  // the lower threshold and joins the pairs of the upper one.
  localparam integer REF_W = SUM_W + 1;

  reg [REF_W*PAR_N-1:0] ref_q;
  reg [      PAR_N-1:0] ref_ok_q;
  reg [      PAR_N-1:0] seek_q;

  // One-sided sums still to average into each reference. The count is
  // written with every reference taken, so a retrain need not clear it.
  reg [    2*PAR_N-1:0] avg_left_q;

  // Probe distance D at which each reference was summed, or while a lane
  // seeks its reference, the distance of the next first sum
  reg [         VW-1:0] ref_dist_rxph_q;
  reg [   PK_DAC_W-1:0] ref_dist_thu_q;
  reg [   PK_DAC_W-1:0] ref_dist_thl_q;
  reg [  PK_TXPH_W-1:0] ref_dist_txph_q;
  reg [         VW-1:0] ref_dist_sel;

  always @(*) begin
    case (sel_q)
      PAR_THU:  ref_dist_sel = {{(VW - PK_DAC_W) {1'b0}}, ref_dist_thu_q};
      PAR_THL:  ref_dist_sel = {{(VW - PK_DAC_W) {1'b0}}, ref_dist_thl_q};
      PAR_TXPH: ref_dist_sel = {{(VW - PK_TXPH_W) {1'b0}}, ref_dist_txph_q};
      default:  ref_dist_sel = ref_dist_rxph_q;
    endcase
  end

  wire [   2:0] mode_s4;
  wire [VW-1:0] plus_s4;
  wire [VW-1:0] minus_s4;
  wire [VW-1:0] dist_s4;
  wire          by_ref_s4;
  wire          floor_s4;
  wire          same_s4;
  wire          up_ok_s5;
  wire          down_ok_s5;
  wire [VW-1:0] up_s5;
  wire [VW-1:0] down_s5;

  pk_dft_point #(
      .VW       (VW),
      .FIXED_MAX(0)
  ) u_point (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_trk_margin(cfg_trk_margin),
      .cfg_trk_floor (cfg_trk_floor),
      .cfg_trk_range (cfg_trk_range),
      .sel           (sel_q),
      .value_sel     (value_sel),
      .low_sel       (low_sel),
      .high_sel      (high_sel),
      .has_sel       (has_sel),
      .ref_ok        (ref_ok_q[sel_q]),
      .seek          (seek_q[sel_q]),
      .ref_dist      (ref_dist_sel),
      .mode_s4       (mode_s4),
      .plus_s4       (plus_s4),
      .minus_s4      (minus_s4),
      .dist_s4       (dist_s4),
      .by_ref_s4     (by_ref_s4),
      .floor_s4      (floor_s4),
      .same_s4       (same_s4),
      .up_ok_s5      (up_ok_s5),
      .down_ok_s5    (down_ok_s5),
      .up_s5         (up_s5),
      .down_s5       (down_s5)
  );

  wire [         2:0] lo_mode_s4;
  wire [PK_DAC_W-1:0] lo_plus_s4;
  wire [PK_DAC_W-1:0] lo_minus_s4;
  wire [PK_DAC_W-1:0] lo_dist_s4;
  wire                lo_by_ref_s4;
  wire                lo_floor_s4;
  wire                lo_same_s4;
  wire                lo_up_ok_s5;
  wire                lo_down_ok_s5;
  wire [PK_DAC_W-1:0] lo_up_s5;
  wire [PK_DAC_W-1:0] lo_down_s5;

  pk_dft_point #(
      .VW       (PK_DAC_W),
      .FIXED_MAX(PK_DAC_MAX)
  ) u_point_lo (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_trk_margin(cfg_trk_margin),
      .cfg_trk_floor (cfg_trk_floor),
      .cfg_trk_range (cfg_trk_range),
      .sel           (PAR_THL),
      .value_sel     (live_thl),
      .low_sel       (edge_lo_lo),
      .high_sel      (edge_lo_hi),
      .has_sel       (1'b1),
      .ref_ok        (ref_ok_q[PAR_THL]),
      .seek          (seek_q[PAR_THL]),
      .ref_dist      (ref_dist_thl_q),
      .mode_s4       (lo_mode_s4),
      .plus_s4       (lo_plus_s4),
      .minus_s4      (lo_minus_s4),
      .dist_s4       (lo_dist_s4),
      .by_ref_s4     (lo_by_ref_s4),
      .floor_s4      (lo_floor_s4),
      .same_s4       (lo_same_s4),
      .up_ok_s5      (lo_up_ok_s5),
      .down_ok_s5    (lo_down_ok_s5),
      .up_s5         (lo_up_s5),
      .down_s5       (lo_down_s5)
  );

  // ==========================================================================
  // Probe register
  // ==========================================================================
  reg rolled_q;
  reg prb_on_q;
  reg by_ref_q;
  reg side_ok_q;
  reg rail_ok_q;
  reg held_q;
  reg same_q;
  reg [VW-1:0] dist_q;
  reg part_q;
  reg [2:0] mode_q;
  reg [1:0] par_q;

  wire part_d = !dead && !rolled_q && has_sel;
  wire probe_d = part_d && (mode_s4 != MODE_NONE) && (mode_s4 != MODE_LIMIT);
  wire joint_d = sel_q == PAR_THU;
  wire lo_part_d = !dead && !rolled_q;
  wire lo_probe_d = lo_part_d && (lo_mode_s4 != MODE_NONE) && (lo_mode_s4 != MODE_LIMIT);

  // Lower threshold of a threshold pair
  reg joint_q;
  reg lo_on_q;
  reg [PK_DAC_W-1:0] lo_value_q;
  reg lo_by_ref_q;
  reg lo_side_ok_q;
  reg lo_rail_ok_q;
  reg lo_held_q;
  reg lo_same_q;
  reg [PK_DAC_W-1:0] lo_dist_q;
  reg lo_part_q;
  reg [2:0] lo_mode_q;

  // Only the enables see drop and restore. The values load on the set
  // strobes alone, which keeps the abort off their many enables.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_on_q <= 1'b0;
      lo_on_q  <= 1'b0;
    end else if (drop || restore) begin
      prb_on_q <= 1'b0;
      lo_on_q  <= 1'b0;
    end else if (set_plus) begin
      prb_on_q <= probe_d;
      lo_on_q  <= joint_d && lo_probe_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joint_q      <= 1'b0;
      lo_value_q   <= {PK_DAC_W{1'b0}};
      lo_by_ref_q  <= 1'b0;
      lo_side_ok_q <= 1'b0;
      lo_rail_ok_q <= 1'b0;
      lo_held_q    <= 1'b0;
      lo_same_q    <= 1'b0;
      lo_dist_q    <= {PK_DAC_W{1'b0}};
      lo_part_q    <= 1'b0;
      lo_mode_q    <= MODE_NONE;
      prb_value    <= {VW{1'b0}};
      by_ref_q     <= 1'b0;
      side_ok_q    <= 1'b0;
      rail_ok_q    <= 1'b0;
      held_q       <= 1'b0;
      same_q       <= 1'b0;
      dist_q       <= {VW{1'b0}};
      part_q       <= 1'b0;
      mode_q       <= MODE_NONE;
      par_q        <= PAR_RXPH;
    end else if (set_plus) begin
      joint_q      <= joint_d;
      lo_value_q   <= lo_plus_s4;
      lo_by_ref_q  <= lo_by_ref_s4;
      lo_side_ok_q <= lo_by_ref_s4 && (avg_left_q[2*PAR_THL+:2] == 2'd0);
      lo_rail_ok_q <= lo_by_ref_s4 && !lo_floor_s4;
      lo_held_q    <= (lo_mode_s4 == MODE_LIMIT) || lo_floor_s4;
      lo_same_q    <= lo_same_s4;
      lo_dist_q    <= lo_dist_s4;
      lo_part_q    <= joint_d && lo_part_d;
      lo_mode_q    <= lo_mode_s4;
      prb_value    <= plus_s4;
      by_ref_q     <= by_ref_s4;
      side_ok_q    <= by_ref_s4 && (avg_left_q[2*sel_q+:2] == 2'd0);
      rail_ok_q    <= by_ref_s4 && !floor_s4;
      held_q       <= (mode_s4 == MODE_LIMIT) || floor_s4;
      same_q       <= same_s4;
      dist_q       <= dist_s4;
      part_q       <= part_d;
      mode_q       <= mode_s4;
      par_q        <= sel_q;
    end else if (set_minus) begin
      lo_value_q <= lo_minus_s4;
      prb_value  <= minus_s4;
    end
  end

  assign prb_en_rxph   = prb_on_q && (par_q == PAR_RXPH);
  assign prb_en_thu    = prb_on_q && (par_q == PAR_THU);
  assign prb_en_thl    = (prb_on_q && (par_q == PAR_THL)) || lo_on_q;
  assign prb_en_txph   = prb_on_q && (par_q == PAR_TXPH);
  assign prb_value_thl = lo_on_q ? lo_value_q : prb_value[PK_DAC_W-1:0];

  // ==========================================================================
  // Error sums
  // ==========================================================================
  reg [SUM_W-1:0] sum_centre_q;
  reg [SUM_W-1:0] sum_loop_q;
  reg [SUM_W-1:0] sum_plus_q;
  reg [SUM_W-1:0] sum_minus_q;
  reg [SUM_W-1:0] lo_sum_plus_q;
  reg [SUM_W-1:0] lo_sum_minus_q;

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
      sum_centre_q   <= {SUM_W{1'b0}};
      sum_loop_q     <= {SUM_W{1'b0}};
      sum_plus_q     <= {SUM_W{1'b0}};
      sum_minus_q    <= {SUM_W{1'b0}};
      lo_sum_plus_q  <= {SUM_W{1'b0}};
      lo_sum_minus_q <= {SUM_W{1'b0}};
    end else begin
      if (gap_clear) begin
        sum_centre_q <= {SUM_W{1'b0}};
        sum_loop_q   <= {SUM_W{1'b0}};
      end else begin
        if (add_centre) sum_centre_q <= sat_add(sum_centre_q, sym_err);
        if (add_loop) sum_loop_q <= sat_add(sum_loop_q, sym_err);
      end

      if (set_plus) begin
        sum_plus_q     <= {SUM_W{1'b0}};
        sum_minus_q    <= {SUM_W{1'b0}};
        lo_sum_plus_q  <= {SUM_W{1'b0}};
        lo_sum_minus_q <= {SUM_W{1'b0}};
      end else begin
        if (add_plus) sum_plus_q <= sat_add(sum_plus_q, err_sel);
        if (add_minus) sum_minus_q <= sat_add(sum_minus_q, err_sel);
        if (add_plus && joint_q) lo_sum_plus_q <= sat_add(lo_sum_plus_q, lo_err);
        if (add_minus && joint_q) lo_sum_minus_q <= sat_add(lo_sum_minus_q, lo_err);
      end
    end
  end

  // ==========================================================================
  // Verify against the baselines
  // ==========================================================================
  reg  [SUM_W-1:0] base_rx_q;
  reg  [SUM_W-1:0] base_tx_q;
  reg              base_rx_load_q;
  reg              base_tx_load_q;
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
  // A retrain returns both baselines to that state. The baselines load one
  // clock after the verify, from sums that no longer change, so the verify
  // strobe reaches single flops only.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_rx_q      <= {SUM_W{1'b0}};
      base_tx_q      <= {SUM_W{1'b0}};
      base_rx_load_q <= 1'b0;
      base_tx_load_q <= 1'b0;
      rollback       <= 1'b0;
      rolled_q       <= 1'b0;
    end else begin
      rollback <= roll_d;
      if (gap_clear) begin
        rolled_q <= 1'b0;
      end else if (roll_d) begin
        rolled_q <= 1'b1;
      end

      base_rx_load_q <= verify_go && base_update && !roll_d && centre_meas;
      base_tx_load_q <= verify_go && base_update && !roll_d && loop_meas;
      if (forget) begin
        base_rx_q <= {SUM_W{1'b0}};
        base_tx_q <= {SUM_W{1'b0}};
      end else begin
        if (base_rx_load_q) base_rx_q <= sum_centre_q;
        if (base_tx_load_q) base_tx_q <= sum_loop_q;
      end
    end
  end

  // ==========================================================================
  // Sign-sign decision
  // ==========================================================================
  // A threshold pair is decided in two clocks: the upper threshold with the
  // sequencer's decide strobe and the lower one in the next clock.
  reg [ACC_W*PAR_N-1:0] acc_q;
  reg [      PAR_N-1:0] pend_q;
  reg [      PAR_N-1:0] clamp_q;
  reg [      PAR_N-1:0] limit_q;
  reg                   up_ok_q;
  reg                   down_ok_q;
  reg [         VW-1:0] up_q;
  reg [         VW-1:0] down_q;
  reg                   lo_up_ok_q;
  reg                   lo_down_ok_q;
  reg [   PK_DAC_W-1:0] lo_up_q;
  reg [   PK_DAC_W-1:0] lo_down_q;
  reg                   decide_hi_q;
  reg                   decide_lo_q;

  // The step targets of the probed parameters are kept from the first
  // point, so the stages can fill for the next parameter meanwhile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_ok_q      <= 1'b0;
      down_ok_q    <= 1'b0;
      up_q         <= {VW{1'b0}};
      down_q       <= {VW{1'b0}};
      lo_up_ok_q   <= 1'b0;
      lo_down_ok_q <= 1'b0;
      lo_up_q      <= {PK_DAC_W{1'b0}};
      lo_down_q    <= {PK_DAC_W{1'b0}};
    end else if (set_plus) begin
      up_ok_q      <= up_ok_s5;
      down_ok_q    <= down_ok_s5;
      up_q         <= up_s5;
      down_q       <= down_s5;
      lo_up_ok_q   <= lo_up_ok_s5;
      lo_down_ok_q <= lo_down_ok_s5;
      lo_up_q      <= lo_up_s5;
      lo_down_q    <= lo_down_s5;
    end
  end

  // The decide strobe is registered, so the probed parameter is decided
  // one clock after it and the lower threshold one clock after that
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_hi_q <= 1'b0;
      decide_lo_q <= 1'b0;
    end else begin
      decide_hi_q <= decide && !drop;
      decide_lo_q <= decide_hi_q && joint_q && !drop;
    end
  end

  // Both votes are formed every clock from registers, so the decide strobe
  // stays off the adders: the probed parameter's vote is taken in the clock
  // of decide and the lower threshold's one clock later. One-sided votes
  // meet the reference with twice the pair's dead band, because they weigh
  // twice the bursts, and a one-sided sum with no reference casts no vote.
  // A one-sided sum of no errors also votes away from the rail, because a
  // reference summed from quiet pairs can be one or two, which the dead band
  // alone would never undercut. A setting at the floor casts no vote toward
  // its end, and a reference still taking its first sums casts none at all.
  // The gates are flops set with the probe, so they add at most one AND
  // behind the compares.
  wire [REF_W-1:0] ref_sel = ref_q[REF_W*par_q+:REF_W];
  wire [REF_W-1:0] ref_lo = ref_q[REF_W*PAR_THL+:REF_W];
  wire [REF_W-1:0] both_sum = {1'b0, sum_plus_q} + {1'b0, sum_minus_q};
  wire [REF_W-1:0] lo_both_sum = {1'b0, lo_sum_plus_q} + {1'b0, lo_sum_minus_q};

  // Vote +1 moves toward the plus side, -1 toward the minus side
  function automatic [1:0] vote_of;
    input [2:0] mode;
    input by_ref;
    input rail_ok;
    input [SUM_W-1:0] plus;
    input [SUM_W-1:0] minus;
    input [REF_W-1:0] both;
    input [REF_W-1:0] ref_sum;
    reg [SUM_W:0] plus_dead;
    reg [SUM_W:0] minus_dead;
    reg [REF_W:0] both_dead;
    reg [REF_W:0] ref_dead;
    reg           more_than_ref;
    reg           less_than_ref;
    reg           no_errors;
    begin
      plus_dead     = {1'b0, plus} + {1'b0, VOTE_DEAD};
      minus_dead    = {1'b0, minus} + {1'b0, VOTE_DEAD};
      both_dead     = {1'b0, both} + {1'b0, VOTE_DEAD, 1'b0};
      ref_dead      = {1'b0, ref_sum} + {1'b0, VOTE_DEAD, 1'b0};
      more_than_ref = {1'b0, both} > ref_dead;
      no_errors     = (plus == {SUM_W{1'b0}}) && (minus == {SUM_W{1'b0}});
      less_than_ref = (both_dead < {1'b0, ref_sum}) || (no_errors && (ref_sum != {REF_W{1'b0}}));
      case (mode)
        MODE_PAIR:    vote_of = {{1'b0, minus} > plus_dead, {1'b0, plus} > minus_dead};
        // Errors at the lower side mean the eye has moved up
        MODE_EDGE_LO: vote_of = {rail_ok && more_than_ref, by_ref && less_than_ref};
        MODE_EDGE_HI: vote_of = {by_ref && less_than_ref, rail_ok && more_than_ref};
        default:      vote_of = 2'b00;
      endcase
    end
  endfunction

  wire [1:0] vote = vote_of(
      mode_q, side_ok_q, rail_ok_q && side_ok_q, sum_plus_q, sum_minus_q, both_sum, ref_sel
  );
  wire [1:0] lo_vote = vote_of(
      lo_mode_q,
      lo_side_ok_q,
      lo_rail_ok_q && lo_side_ok_q,
      lo_sum_plus_q,
      lo_sum_minus_q,
      lo_both_sum,
      ref_lo
  );

  reg vote_up_q;
  reg vote_down_q;
  reg lo_vote_up_q;
  reg lo_vote_down_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_up_q      <= 1'b0;
      vote_down_q    <= 1'b0;
      lo_vote_up_q   <= 1'b0;
      lo_vote_down_q <= 1'b0;
    end else begin
      vote_up_q      <= vote[1];
      vote_down_q    <= vote[0];
      lo_vote_up_q   <= lo_vote[1];
      lo_vote_down_q <= lo_vote[0];
    end
  end

  // Decision of the parameter in hand
  wire             decision = decide_hi_q || decide_lo_q;
  wire [      1:0] d_par = decide_lo_q ? PAR_THL : par_q;
  wire [      2:0] d_mode = decide_lo_q ? lo_mode_q : mode_q;
  wire             d_part = decide_lo_q ? lo_part_q : part_q;
  wire             d_held = decide_lo_q ? lo_held_q : held_q;
  wire             d_up_ok = decide_lo_q ? lo_up_ok_q : up_ok_q;
  wire             d_down_ok = decide_lo_q ? lo_down_ok_q : down_ok_q;
  wire [   VW-1:0] d_up = decide_lo_q ? {{(VW - PK_DAC_W) {1'b0}}, lo_up_q} : up_q;
  wire [   VW-1:0] d_down = decide_lo_q ? {{(VW - PK_DAC_W) {1'b0}}, lo_down_q} : down_q;
  wire [REF_W-1:0] d_ref = ref_q[REF_W*d_par+:REF_W];
  wire [REF_W-1:0] d_both = decide_lo_q ? lo_both_sum : both_sum;
  wire             d_by_ref = decide_lo_q ? lo_by_ref_q : by_ref_q;
  wire             d_side_ok = decide_lo_q ? lo_side_ok_q : side_ok_q;
  wire             d_same = decide_lo_q ? lo_same_q : same_q;
  wire [   VW-1:0] d_dist = decide_lo_q ? {{(VW - PK_DAC_W) {1'b0}}, lo_dist_q} : dist_q;

  wire [ACC_W-1:0] hyst = (cfg_trk_hyst == 3'd0) ? 4'd1 : {1'b0, cfg_trk_hyst};

  // Both accumulators step every clock into registers, and decide_lo_q
  // picks the result. The accumulator select and its adder so stay off the
  // step targets and the shadow values. An accumulator filled at a higher
  // HYSTERESIS can stand past a lowered level, so a step needs a vote in its
  // own direction, and a count left past the level is cut to the level less
  // one with its sign kept.
  function automatic [ACC_W+1:0] acc_step;
    input [ACC_W-1:0] acc;
    input up;
    input down;
    input [ACC_W-1:0] needed;
    reg [ACC_W-1:0] next;
    begin
      next = up ? acc + 4'd1 : down ? acc - 4'd1 : acc;
      acc_step = {
        up && !next[ACC_W-1] && (next >= needed),
        down && next[ACC_W-1] && ((ACC_ZERO - next) >= needed),
        (!next[ACC_W-1] && (next >= needed)) ? needed - 4'd1 :
        (next[ACC_W-1] && ((ACC_ZERO - next) >= needed)) ? ACC_ZERO - needed + 4'd1 : next
      };
    end
  endfunction

  reg [ACC_W+1:0] hi_step_q;
  reg [ACC_W+1:0] lo_step_q;
  reg             hi_voted_q;
  reg             lo_voted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_step_q  <= {(ACC_W + 2) {1'b0}};
      lo_step_q  <= {(ACC_W + 2) {1'b0}};
      hi_voted_q <= 1'b0;
      lo_voted_q <= 1'b0;
    end else begin
      hi_step_q  <= acc_step(acc_q[ACC_W*par_q+:ACC_W], vote_up_q, vote_down_q, hyst);
      lo_step_q  <= acc_step(acc_q[ACC_W*PAR_THL+:ACC_W], lo_vote_up_q, lo_vote_down_q, hyst);
      hi_voted_q <= vote_up_q || vote_down_q;
      lo_voted_q <= lo_vote_up_q || lo_vote_down_q;
    end
  end

  wire [ACC_W+1:0] d_step = decide_lo_q ? lo_step_q : hi_step_q;
  wire [ACC_W-1:0] acc_next = d_step[ACC_W-1:0];
  wire step_up = d_step[ACC_W+1];
  wire step_down = d_step[ACC_W];
  wire active = d_part && ((d_mode == MODE_PAIR) || (d_mode == MODE_EDGE_LO) ||
      (d_mode == MODE_EDGE_HI));
  wire take = decision && active;
  wire [REF_W:0] ref_total = {1'b0, d_ref} + {1'b0, d_both} + {{REF_W{1'b0}}, 1'b1};
  wire [REF_W-1:0] ref_avg = ref_total[REF_W:1];
  wire unused_round = ref_total[0];
  wire clamped = (step_up && !d_up_ok) || (step_down && !d_down_ok);
  wire moves = (step_up && d_up_ok) || (step_down && d_down_ok);
  wire [VW-1:0] target = step_up ? d_up : d_down;
  wire at_limit = decision && d_part && d_held;

  // A pair off the centre by e sums the errors at D + e and D - e, which
  // grow steeply with e, so only a pair that casts no vote feeds the
  // reference. A quiet pair of no errors starts no reference, so none is
  // zero. A one-sided sum with no reference to meet becomes it, because
  // references are only dropped at a retrain and the setting is then the
  // trained one. A first sum of SEEK_MAX or less was taken inside the eye,
  // and the next one is taken a step further out instead. A single sum of
  // eight bursts is too noisy to hold a setting by, so the next AVG_SUMS
  // one-sided sums average into the new reference as quiet pairs do.
  wire hi_no_errors = (sum_plus_q == {SUM_W{1'b0}}) && (sum_minus_q == {SUM_W{1'b0}});
  wire lo_no_errors = (lo_sum_plus_q == {SUM_W{1'b0}}) && (lo_sum_minus_q == {SUM_W{1'b0}});
  wire d_no_errors = decide_lo_q ? lo_no_errors : hi_no_errors;
  wire d_voted = decide_lo_q ? lo_voted_q : hi_voted_q;
  wire quiet_pair = (d_mode == MODE_PAIR) && !d_voted && (d_same || !d_no_errors);
  wire first_side = ((d_mode == MODE_EDGE_LO) || (d_mode == MODE_EDGE_HI)) && !d_by_ref;
  wire first_small = d_both <= SEEK_MAX;
  wire ref_load = take && !ref_hold && (quiet_pair || (first_side && !first_small));
  wire seek_load = take && !ref_hold && first_side && first_small;
  wire fresh_side = ((d_mode == MODE_EDGE_LO) || (d_mode == MODE_EDGE_HI)) && d_by_ref && !d_side_ok;
  wire avg_load = take && !ref_hold && fresh_side;

  // The distance registers load one clock after the decision, which keeps
  // the seek step and its limit off the decision path
  reg next_load_q;
  reg next_seek_q;
  reg [1:0] next_par_q;
  reg [VW-1:0] next_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_load_q <= 1'b0;
      next_seek_q <= 1'b0;
      next_par_q  <= PAR_RXPH;
      next_base_q <= {VW{1'b0}};
    end else begin
      next_load_q <= ref_load || seek_load;
      next_seek_q <= seek_load;
      next_par_q  <= d_par;
      next_base_q <= d_dist;
    end
  end

  wire [       VW-1:0] seek_dist = next_base_q + {{(VW - 1) {1'b0}}, 1'b1};
  wire [       VW-1:0] load_dist = next_seek_q ? seek_dist : next_base_q;
  wire                 dac_over = load_dist[VW-1:PK_DAC_W] != {(VW - PK_DAC_W) {1'b0}};
  wire                 tx_over = load_dist[VW-1:PK_TXPH_W] != {(VW - PK_TXPH_W) {1'b0}};
  wire [ PK_DAC_W-1:0] dist_dac = dac_over ? PK_DAC_MAX[PK_DAC_W-1:0] : load_dist[PK_DAC_W-1:0];
  wire [PK_TXPH_W-1:0] dist_tx = tx_over ? PK_TXPH_MAX[PK_TXPH_W-1:0] : load_dist[PK_TXPH_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q           <= {ACC_W * PAR_N{1'b0}};
      ref_q           <= {REF_W * PAR_N{1'b0}};
      ref_ok_q        <= {PAR_N{1'b0}};
      seek_q          <= {PAR_N{1'b0}};
      avg_left_q      <= {2 * PAR_N{1'b0}};
      ref_dist_rxph_q <= {VW{1'b0}};
      ref_dist_thu_q  <= {PK_DAC_W{1'b0}};
      ref_dist_thl_q  <= {PK_DAC_W{1'b0}};
      ref_dist_txph_q <= {PK_TXPH_W{1'b0}};
      pend_q          <= {PAR_N{1'b0}};
      clamp_q         <= {PAR_N{1'b0}};
      limit_q         <= {PAR_N{1'b0}};
      sh_rxph         <= {VW{1'b0}};
      sh_thu          <= {PK_DAC_W{1'b0}};
      sh_thl          <= {PK_DAC_W{1'b0}};
      sh_txph         <= {PK_TXPH_W{1'b0}};
      clamp_evt       <= 1'b0;
      limit_evt       <= 1'b0;
    end else begin
      clamp_evt <= take && clamped && !clamp_q[d_par];
      limit_evt <= at_limit && !limit_q[d_par];

      if (rollback || forget) begin
        acc_q <= {ACC_W * PAR_N{1'b0}};
      end else if (take) begin
        acc_q[ACC_W*d_par+:ACC_W] <= (step_up || step_down) ? ACC_ZERO : acc_next;
      end

      // A setting at the floor may step back from its end, so its limit
      // bit is kept until reset
      if (at_limit) begin
        limit_q[d_par] <= 1'b1;
      end

      // Reference for one-sided votes, averaged over the quiet pairs at the
      // same D or over the first one-sided sums
      if (relearn) begin
        ref_ok_q <= {PAR_N{1'b0}};
        seek_q   <= {PAR_N{1'b0}};
      end else if (ref_load) begin
        ref_q[REF_W*d_par+:REF_W] <= (quiet_pair && d_same) ? ref_avg : d_both;
        ref_ok_q[d_par]           <= 1'b1;
        seek_q[d_par]             <= 1'b0;
        avg_left_q[2*d_par+:2]    <= first_side ? AVG_SUMS : 2'd0;
      end else if (avg_load) begin
        ref_q[REF_W*d_par+:REF_W] <= ref_avg;
        avg_left_q[2*d_par+:2]    <= avg_left_q[2*d_par+:2] - 2'd1;
      end else if (seek_load) begin
        ref_ok_q[d_par] <= 1'b0;
        seek_q[d_par]   <= 1'b1;
      end

      // The seek distance stops at the range end, where the points no
      // longer fit and the next first sum is taken at D again
      if (next_load_q) begin
        case (next_par_q)
          PAR_THU:  ref_dist_thu_q <= dist_dac;
          PAR_THL:  ref_dist_thl_q <= dist_dac;
          PAR_TXPH: ref_dist_txph_q <= dist_tx;
          default:  ref_dist_rxph_q <= load_dist;
        endcase
      end

      if (take && clamped) begin
        clamp_q[d_par] <= 1'b1;
      end else if (take && moves) begin
        clamp_q[d_par] <= 1'b0;
      end

      // Steps wait for the end of the gap. Only the pending bits decide what
      // is posted, so the values load without the abort on their enables.
      if (post || drop) begin
        pend_q <= {PAR_N{1'b0}};
      end else if (take && moves) begin
        pend_q[d_par] <= 1'b1;
      end

      if (take && moves) begin
        case (d_par)
          PAR_THU:  sh_thu <= target[PK_DAC_W-1:0];
          PAR_THL:  sh_thl <= target[PK_DAC_W-1:0];
          PAR_TXPH: sh_txph <= target[PK_TXPH_W-1:0];
          default:  sh_rxph <= target;
        endcase
      end
    end
  end

  // The lower threshold is decided in the clock that may end the gap, so
  // its step joins the pending ones there
  wire [PAR_N-1:0] post_par = pend_q | ({{(PAR_N - 1) {1'b0}}, take && moves} << d_par);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_we_rxph <= 1'b0;
      sh_we_thu  <= 1'b0;
      sh_we_thl  <= 1'b0;
      sh_we_txph <= 1'b0;
    end else begin
      sh_we_rxph <= post && post_par[PAR_RXPH] && !dead;
      sh_we_thu  <= post && post_par[PAR_THU] && !dead;
      sh_we_thl  <= post && post_par[PAR_THL] && !dead;
      sh_we_txph <= post && post_par[PAR_TXPH] && !dead;
    end
  end

  // ==========================================================================
  // Status flags
  // ==========================================================================
  // The flags are registered after the dead mask, so the mask input reaches
  // no output of the tracker in its own clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp <= 1'b0;
      limit <= 1'b0;
    end else begin
      clamp <= (clamp_q != {PAR_N{1'b0}}) && !dead;
      limit <= (limit_q != {PAR_N{1'b0}}) && !dead;
    end
  end

endmodule
