// ============================================================================
// pk_thr.v : slicer offset cancellation and threshold sweeps
// ============================================================================

module pk_thr (
    input wire clk,
    input wire rst_n,

    // Step control
    input  wire        own,
    input  wire        seq_start,
    input  wire [ 3:0] seq_step,
    input  wire [17:0] seq_lanes,
    input  wire        seq_abort,
    output reg         thr_done,
    output reg  [17:0] thr_pass,

    // Configuration
    input wire [3:0] cfg_settle,
    input wire [3:0] cfg_bursts_pp,
    input wire [7:0] cfg_pass_tol,
    input wire [7:0] cfg_min_width,
    input wire [6:0] cfg_half_level,
    input wire [4:0] cfg_rl,
    input wire [3:0] cfg_cmd_delay,

    // Lane state, raw symbols and burst results
    input wire [  17:0] aln_busy,
    input wire [1439:0] aln_raw_sym,
    input wire          pat_mode_done,
    input wire          pat_res_valid,
    // Symbol errors and live settings are part of the common engine bus,
    // which this engine does not need
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 107:0] pat_res_sym_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 107:0] pat_res_up_err,
    input wire [ 107:0] pat_res_lo_err,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 233:0] upd_live_rxph,
    input wire [ 125:0] upd_live_thu,
    input wire [ 125:0] upd_live_thl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commands and pattern mode
    output reg         thr_cmd_valid,
    output wire [ 2:0] thr_cmd_op,
    output wire [31:0] thr_cmd_addr,
    input  wire        thr_cmd_ready,
    output reg         thr_pat_valid,
    output wire [ 1:0] thr_pat_mode,

    // Probes
    output wire [233:0] thr_prb_rxph,
    output wire [ 17:0] thr_prb_rxph_en,
    output reg  [125:0] thr_prb_thu,
    output reg  [ 17:0] thr_prb_thu_en,
    output reg  [125:0] thr_prb_thl,
    output reg  [ 17:0] thr_prb_thl_en,
    output wire [159:0] thr_prb_txph,
    output wire [ 15:0] thr_prb_txph_en,
    output reg          thr_ld,
    output reg          thr_term_force,

    // Results
    output reg [125:0] thr_off_up,
    output reg [125:0] thr_off_lo,
    output reg [125:0] thr_edge_up_lo,
    output reg [125:0] thr_edge_up_hi,
    output reg [125:0] thr_edge_lo_lo,
    output reg [125:0] thr_edge_lo_hi
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer DW = PK_DAC_W;

  localparam [DW-1:0] DAC_MAX = PK_DAC_MAX[DW-1:0];

  // --------------------------------------------------------------------------
  // Offset search
  // --------------------------------------------------------------------------
  // Each of the seven trials counts 16 clocks of 40 samples per slicer. The
  // margin covers the probe, AFE output and RX input registers between a
  // code change and the first sample taken at the new code.
  localparam integer CNT_W = 10;
  localparam [4:0] OFS_CLOCKS = 5'd16;
  localparam [CNT_W-1:0] OFS_HALF = 10'd320;
  localparam [4:0] OFS_MARGIN = 5'd6;
  localparam [4:0] CNT_LAT = 5'd3;
  localparam [2:0] BIT_TOP = 3'd6;

  // --------------------------------------------------------------------------
  // Sweep timing
  // --------------------------------------------------------------------------
  // A busy bit may appear a clock after its command is taken, so the lanes
  // are sampled only after this guard. The settle wait allows two register
  // stages from the probe to the AFE code.
  localparam [4:0] BUSY_GUARD = 5'd2;
  localparam integer WAIT_W = 6;
  localparam [WAIT_W-1:0] PROBE_STAGES = 6'd2;
  // SETTLE 15 and the two stages make a wait of at most 17 clocks
  localparam integer SETTLE_W = 5;
  localparam [7:0] SWEEP_POINTS = 8'd128;

  // ==========================================================================
  // States
  // ==========================================================================
  localparam integer ST_W = 4;
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_OFS_SET = 4'd1;
  localparam [3:0] S_OFS_SETTLE = 4'd2;
  localparam [3:0] S_OFS_COUNT = 4'd3;
  localparam [3:0] S_OFS_WAIT = 4'd4;
  localparam [3:0] S_OFS_DECIDE = 4'd5;
  localparam [3:0] S_MODE = 4'd6;
  localparam [3:0] S_SW_SET = 4'd7;
  localparam [3:0] S_SW_SETTLE = 4'd8;
  localparam [3:0] S_SW_ISSUE = 4'd9;
  localparam [3:0] S_SW_FINISH = 4'd10;
  localparam [3:0] S_LOAD_SET = 4'd11;
  localparam [3:0] S_LOAD = 4'd12;
  localparam [3:0] S_DONE = 4'd13;
  localparam [3:0] S_CENTRE = 4'd14;

  reg [    ST_W-1:0] state_q;
  reg                sweep_q;
  reg                offset_q;
  reg [     RXL-1:0] lanes_q;
  reg [         4:0] timer_q;
  reg [SETTLE_W-1:0] settle_q;
  reg [         2:0] bit_q;
  reg [         6:0] point_q;
  reg [         3:0] burst_q;
  reg [  RXL*DW-1:0] res_up_q;
  reg [  RXL*DW-1:0] res_lo_q;

  // Fixed outputs
  assign thr_cmd_op      = PK_OP_RDTR;
  assign thr_cmd_addr    = {PK_ADDR_W{1'b0}};
  assign thr_pat_mode    = PK_PM_PRBS;
  assign thr_prb_rxph    = {RXL * PK_RXPH_W{1'b0}};
  assign thr_prb_rxph_en = {RXL{1'b0}};
  assign thr_prb_txph    = {DQL * PK_TXPH_W{1'b0}};
  assign thr_prb_txph_en = {DQL{1'b0}};

  wire                 stop = seq_abort || (state_q != S_IDLE && !own);
  wire                 lanes_quiet = (aln_busy & lanes_q) == {RXL{1'b0}};

  // ==========================================================================
  // Offset counts
  // ==========================================================================
  wire [RXL*CNT_W-1:0] cnt_up;
  wire [RXL*CNT_W-1:0] cnt_lo;

  pk_thr_cnt #(
      .CNT_W(CNT_W)
  ) u_cnt (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (state_q == S_OFS_SET),
      .count_en(state_q == S_OFS_COUNT),
      .raw_sym (aln_raw_sym),
      .cnt_up  (cnt_up),
      .cnt_lo  (cnt_lo)
  );

  // ==========================================================================
  // Sweep results
  // ==========================================================================
  wire [       7:0] points_done;
  wire [RXL*DW-1:0] run_up_lo;
  wire [ RXL*8-1:0] run_up_len;
  wire [RXL*DW-1:0] run_lo_lo;
  wire [ RXL*8-1:0] run_lo_len;
  wire [RXL*DW-1:0] cross_up_lo;
  wire [RXL*DW-1:0] cross_up_hi;
  wire [ RXL*8-1:0] cross_up_len;
  wire [   RXL-1:0] cross_up_top;
  wire [   RXL-1:0] cross_up_lo_half;
  wire [   RXL-1:0] cross_up_hi_half;
  wire [   RXL-1:0] cross_up_heavy;
  wire [RXL*DW-1:0] cross_lo_lo;
  wire [RXL*DW-1:0] cross_lo_hi;
  wire [ RXL*8-1:0] cross_lo_len;
  wire [   RXL-1:0] cross_lo_top;
  wire [   RXL-1:0] cross_lo_lo_half;
  wire [   RXL-1:0] cross_lo_hi_half;
  wire [   RXL-1:0] cross_lo_heavy;

  pk_thr_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (state_q == S_MODE),
      .enable          (sweep_q),
      .bursts          (cfg_bursts_pp),
      .pass_tol        (cfg_pass_tol),
      .pat_res_valid   (pat_res_valid),
      .pat_res_up_err  (pat_res_up_err),
      .pat_res_lo_err  (pat_res_lo_err),
      .points_done     (points_done),
      .up_lo           (run_up_lo),
      .up_len          (run_up_len),
      .lo_lo           (run_lo_lo),
      .lo_len          (run_lo_len),
      .up_cross_lo     (cross_up_lo),
      .up_cross_hi     (cross_up_hi),
      .up_cross_len    (cross_up_len),
      .up_cross_top    (cross_up_top),
      .up_cross_lo_half(cross_up_lo_half),
      .up_cross_hi_half(cross_up_hi_half),
      .up_cross_heavy  (cross_up_heavy),
      .lo_cross_lo     (cross_lo_lo),
      .lo_cross_hi     (cross_lo_hi),
      .lo_cross_len    (cross_lo_len),
      .lo_cross_top    (cross_lo_top),
      .lo_cross_lo_half(cross_lo_lo_half),
      .lo_cross_hi_half(cross_lo_hi_half),
      .lo_cross_heavy  (cross_lo_heavy)
  );

  // ==========================================================================
  // Per-lane decisions
  // ==========================================================================
  wire [    DW-1:0] bit_mask = {{(DW - 1) {1'b0}}, 1'b1} << bit_q;
  wire [       7:0] width_min = (cfg_min_width == 8'd0) ? 8'd1 : cfg_min_width;

  reg  [RXL*DW-1:0] trial_up;
  reg  [RXL*DW-1:0] trial_lo;
  reg  [RXL*DW-1:0] keep_up;
  reg  [RXL*DW-1:0] keep_lo;
  reg  [   RXL-1:0] ofs_pass;
  reg  [RXL*DW-1:0] ofs_thu;
  reg  [RXL*DW-1:0] ofs_thl;
  reg  [   RXL-1:0] sweep_pass;
  reg  [RXL*DW-1:0] up_hi;
  reg  [RXL*DW-1:0] lo_hi;
  reg  [RXL*DW-1:0] up_mid;
  reg  [RXL*DW-1:0] lo_mid;

  reg  [    DW-1:0] res_up;
  reg  [    DW-1:0] res_lo;
  reg  [      DW:0] sum_up;
  reg  [      DW:0] diff_lo;
  reg  [       7:0] len_up;
  reg  [       7:0] len_lo;
  reg  [       7:0] span_up;
  reg  [       7:0] span_lo;
  reg  [      DW:0] nominal_sum_up;
  reg  [      DW:0] nominal_diff_lo;
  reg  [    DW-1:0] nominal_up;
  reg  [    DW-1:0] nominal_lo;
  reg               offset_ok_up;
  reg               offset_ok_lo;
  reg  [RXL*DW-1:0] up_mid_q;
  reg  [RXL*DW-1:0] lo_mid_q;

  // --------------------------------------------------------------------------
  // Threshold centre of one slicer
  // --------------------------------------------------------------------------
  // The centre is the midpoint of the slicer's two crossings, each known to
  // half a code, rounded to the nearest code. In quarter codes the low
  // crossing is 4 lo - 3 + 2 lo_half and the high crossing 4 hi + 3 -
  // 2 hi_half, which gives the sums below. A slicer whose crossing run is
  // cut off by the end of the code range is set HALF_LEVEL from its offset
  // code, which sits on the middle level at the inner edge of both eyes.
  // Without a valid offset the other crossing and half the crossing width
  // of the lane's other slicer are used. The error-free run's middle is the
  // last resort, and also serves when PASS_TOL lies above the crossing level.
  function automatic [DW-1:0] centre;
    input [DW-1:0] free_mid;
    input [7:0] free_len;
    input [DW-1:0] own_lo;
    input [DW-1:0] own_hi;
    input [7:0] own_len;
    input own_top;
    input own_lo_half;
    input own_hi_half;
    input own_heavy;
    input [DW-1:0] other_lo;
    input [DW-1:0] other_hi;
    input [7:0] other_len;
    input other_top;
    input other_lo_half;
    input other_hi_half;
    input [DW-1:0] nominal;
    input nominal_ok;
    // The low bits only round the sums
    /* verilator lint_off UNUSEDSIGNAL */
    reg [9:0] both;
    reg [9:0] from_lo;
    reg [9:0] from_hi;
    reg [9:0] below;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [9:0] span2;
    reg [9:0] other_halves;
    reg       own_bottom;
    reg       own_cut;
    reg       own_ok;
    reg       other_ok;
    begin
      own_bottom = (own_lo == {DW{1'b0}});
      own_cut = (own_len != 8'd0) && (own_top || own_bottom);
      own_ok = (own_len != 8'd0) && (own_len >= free_len);
      other_ok = (other_len != 8'd0) && !other_top && (other_lo != {DW{1'b0}});

      // Each sum is four times the centre in codes plus 2, so its upper bits
      // round the centre to the nearest code
      span2 = {2'd0, other_hi, 1'b0} - {2'd0, other_lo, 1'b0};
      other_halves = {9'd0, other_lo_half} + {9'd0, other_hi_half};
      both         = {2'd0, own_lo, 1'b0} + {2'd0, own_hi, 1'b0} + 10'd2 +
          {9'd0, own_lo_half} - {9'd0, own_hi_half};
      from_lo = {1'b0, own_lo, 2'b00} + 10'd2 + {8'd0, own_lo_half, 1'b0} + span2 - other_halves;
      from_hi = {1'b0, own_hi, 2'b00} + 10'd2 - {8'd0, own_hi_half, 1'b0} + other_halves;
      below = from_hi - span2;

      // A midpoint exactly between two codes moves up when the low edge is
      // the heavier, or to the even code when the other slicer's width was
      // used
      centre = free_mid;
      if (own_ok && !own_top && !own_bottom) begin
        centre = both[8:2] - {{(DW - 1) {1'b0}}, (both[1:0] == 2'd0) && !own_heavy};
      end else if (own_cut && nominal_ok) begin
        centre = nominal;
      end else if (own_ok && other_ok && own_top && !own_bottom) begin
        centre = from_lo[9] ? DAC_MAX :
            from_lo[8:2] - {{(DW - 1) {1'b0}}, (from_lo[1:0] == 2'd0) && from_lo[2]};
      end else if (own_ok && other_ok && own_bottom && !own_top) begin
        centre = (from_hi < span2) ? {DW{1'b0}} :
            below[8:2] - {{(DW - 1) {1'b0}}, (below[1:0] == 2'd0) && below[2]};
      end
    end
  endfunction

  integer l;

  always @(*) begin
    for (l = 0; l < RXL; l = l + 1) begin
      res_up = res_up_q[l*DW+:DW];
      res_lo = res_lo_q[l*DW+:DW];

      // Successive approximation: keep the trial bit while the slicer is
      // high at least half the time, so the code settles at the midpoint
      trial_up[l*DW+:DW] = res_up | bit_mask;
      trial_lo[l*DW+:DW] = res_lo | bit_mask;
      keep_up[l*DW+:DW] = (cnt_up[l*CNT_W+:CNT_W] >= OFS_HALF) ? (res_up | bit_mask) : res_up;
      keep_lo[l*DW+:DW] = (cnt_lo[l*CNT_W+:CNT_W] >= OFS_HALF) ? (res_lo | bit_mask) : res_lo;

      // A search pinned at either rail never saw the slicer toggle
      ofs_pass[l] = (res_up != {DW{1'b0}}) && (res_up != DAC_MAX) &&
          (res_lo != {DW{1'b0}}) && (res_lo != DAC_MAX);

      // Nominal thresholds half a level either side of the offsets
      sum_up = {1'b0, res_up} + {1'b0, cfg_half_level};
      diff_lo = {1'b0, res_lo} - {1'b0, cfg_half_level};
      ofs_thu[l*DW+:DW] = sum_up[DW] ? DAC_MAX : sum_up[DW-1:0];
      ofs_thl[l*DW+:DW] = diff_lo[DW] ? {DW{1'b0}} : diff_lo[DW-1:0];

      // Centres from the stored offsets, for crossing runs cut by a range end
      nominal_sum_up = {1'b0, thr_off_up[l*DW+:DW]} + {1'b0, cfg_half_level};
      nominal_diff_lo = {1'b0, thr_off_lo[l*DW+:DW]} - {1'b0, cfg_half_level};
      nominal_up = nominal_sum_up[DW] ? DAC_MAX : nominal_sum_up[DW-1:0];
      nominal_lo = nominal_diff_lo[DW] ? {DW{1'b0}} : nominal_diff_lo[DW-1:0];
      offset_ok_up = (thr_off_up[l*DW+:DW] != {DW{1'b0}}) && (thr_off_up[l*DW+:DW] != DAC_MAX);
      offset_ok_lo = (thr_off_lo[l*DW+:DW] != {DW{1'b0}}) && (thr_off_lo[l*DW+:DW] != DAC_MAX);

      // Longest runs, their last codes and centres
      len_up = run_up_len[l*8+:8];
      len_lo = run_lo_len[l*8+:8];
      span_up = (len_up == 8'd0) ? 8'd0 : len_up - 8'd1;
      span_lo = (len_lo == 8'd0) ? 8'd0 : len_lo - 8'd1;
      up_hi[l*DW+:DW] = run_up_lo[l*DW+:DW] + span_up[DW-1:0];
      lo_hi[l*DW+:DW] = run_lo_lo[l*DW+:DW] + span_lo[DW-1:0];
      up_mid[l*DW+:DW] = centre(
        run_up_lo[l*DW+:DW] + span_up[DW:1],
        len_up,
        cross_up_lo[l*DW+:DW],
        cross_up_hi[l*DW+:DW],
        cross_up_len[l*8+:8],
        cross_up_top[l],
        cross_up_lo_half[l],
        cross_up_hi_half[l],
        cross_up_heavy[l],
        cross_lo_lo[l*DW+:DW],
        cross_lo_hi[l*DW+:DW],
        cross_lo_len[l*8+:8],
        cross_lo_top[l],
        cross_lo_lo_half[l],
        cross_lo_hi_half[l],
        nominal_up,
        offset_ok_up
      );
      lo_mid[l*DW+:DW] = centre(
        run_lo_lo[l*DW+:DW] + span_lo[DW:1],
        len_lo,
        cross_lo_lo[l*DW+:DW],
        cross_lo_hi[l*DW+:DW],
        cross_lo_len[l*8+:8],
        cross_lo_top[l],
        cross_lo_lo_half[l],
        cross_lo_hi_half[l],
        cross_lo_heavy[l],
        cross_up_lo[l*DW+:DW],
        cross_up_hi[l*DW+:DW],
        cross_up_len[l*8+:8],
        cross_up_top[l],
        cross_up_lo_half[l],
        cross_up_hi_half[l],
        nominal_lo,
        offset_ok_lo
      );
      sweep_pass[l] = (len_up >= width_min) && (len_lo >= width_min);
    end
  end

  // Wait after a code change so the next burst reaches the pins settled
  wire [WAIT_W-1:0] settle_sum = {2'b00, cfg_settle} + PROBE_STAGES;
  wire [WAIT_W-1:0] flight = {1'b0, cfg_rl} + {2'b00, cfg_cmd_delay};
  wire [SETTLE_W-1:0] rd_wait = (settle_sum > flight) ?
      settle_sum[SETTLE_W-1:0] - flight[SETTLE_W-1:0] : {SETTLE_W{1'b0}};

  wire [3:0] last_burst = (cfg_bursts_pp == 4'd0) ? 4'd0 : cfg_bursts_pp - 4'd1;
  wire is_offset = offset_q;

  // ==========================================================================
  // Step state machine
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= S_IDLE;
      sweep_q        <= 1'b0;
      offset_q       <= 1'b0;
      lanes_q        <= {RXL{1'b0}};
      timer_q        <= 5'd0;
      settle_q       <= {SETTLE_W{1'b0}};
      bit_q          <= 3'd0;
      point_q        <= 7'd0;
      burst_q        <= 4'd0;
      res_up_q       <= {RXL * DW{1'b0}};
      res_lo_q       <= {RXL * DW{1'b0}};
      thr_done       <= 1'b0;
      thr_pass       <= {RXL{1'b0}};
      thr_cmd_valid  <= 1'b0;
      thr_pat_valid  <= 1'b0;
      thr_prb_thu    <= {RXL * DW{1'b0}};
      thr_prb_thu_en <= {RXL{1'b0}};
      thr_prb_thl    <= {RXL * DW{1'b0}};
      thr_prb_thl_en <= {RXL{1'b0}};
      thr_ld         <= 1'b0;
      thr_term_force <= 1'b0;
      thr_off_up     <= {RXL * DW{1'b0}};
      thr_off_lo     <= {RXL * DW{1'b0}};
      thr_edge_up_lo <= {RXL * DW{1'b0}};
      thr_edge_up_hi <= {RXL * DW{1'b0}};
      thr_edge_lo_lo <= {RXL * DW{1'b0}};
      thr_edge_lo_hi <= {RXL * DW{1'b0}};
      up_mid_q       <= {RXL * DW{1'b0}};
      lo_mid_q       <= {RXL * DW{1'b0}};
    end else begin
      thr_done <= 1'b0;
      thr_ld   <= 1'b0;

      if (stop) begin
        state_q        <= S_IDLE;
        sweep_q        <= 1'b0;
        thr_cmd_valid  <= 1'b0;
        thr_pat_valid  <= 1'b0;
        thr_prb_thu_en <= {RXL{1'b0}};
        thr_prb_thl_en <= {RXL{1'b0}};
        thr_term_force <= 1'b0;
      end else if (seq_start && own) begin
        lanes_q        <= seq_lanes;
        offset_q       <= seq_step == PK_STEP_OFFSET;
        sweep_q        <= 1'b0;
        thr_cmd_valid  <= 1'b0;
        thr_prb_thu_en <= {RXL{1'b0}};
        thr_prb_thl_en <= {RXL{1'b0}};
        if (seq_step == PK_STEP_OFFSET) begin
          res_up_q       <= {RXL * DW{1'b0}};
          res_lo_q       <= {RXL * DW{1'b0}};
          bit_q          <= BIT_TOP;
          thr_term_force <= 1'b1;
          thr_pat_valid  <= 1'b0;
          state_q        <= S_OFS_SET;
        end else begin
          thr_term_force <= 1'b0;
          thr_pat_valid  <= 1'b1;
          state_q        <= S_MODE;
        end
      end else begin
        case (state_q)

          // ------------------------------------------------------------------
          // Step 2: offset search
          // ------------------------------------------------------------------
          S_OFS_SET: begin
            if (lanes_quiet) begin
              thr_prb_thu    <= trial_up;
              thr_prb_thl    <= trial_lo;
              thr_prb_thu_en <= lanes_q;
              thr_prb_thl_en <= lanes_q;
              timer_q        <= {1'b0, cfg_settle} + OFS_MARGIN;
              state_q        <= S_OFS_SETTLE;
            end
          end

          S_OFS_SETTLE: begin
            if (timer_q == 5'd0) begin
              timer_q <= OFS_CLOCKS - 5'd1;
              state_q <= S_OFS_COUNT;
            end else begin
              timer_q <= timer_q - 5'd1;
            end
          end

          S_OFS_COUNT: begin
            if (timer_q == 5'd0) begin
              timer_q <= CNT_LAT;
              state_q <= S_OFS_WAIT;
            end else begin
              timer_q <= timer_q - 5'd1;
            end
          end

          S_OFS_WAIT: begin
            if (timer_q == 5'd0) begin
              state_q <= S_OFS_DECIDE;
            end else begin
              timer_q <= timer_q - 5'd1;
            end
          end

          S_OFS_DECIDE: begin
            res_up_q <= keep_up;
            res_lo_q <= keep_lo;
            if (bit_q == 3'd0) begin
              state_q <= S_LOAD_SET;
            end else begin
              bit_q   <= bit_q - 3'd1;
              state_q <= S_OFS_SET;
            end
          end

          // ------------------------------------------------------------------
          // Step 5: threshold sweeps
          // ------------------------------------------------------------------
          S_MODE: begin
            if (pat_mode_done) begin
              thr_pat_valid <= 1'b0;
              sweep_q       <= 1'b1;
              point_q       <= 7'd0;
              timer_q       <= 5'd0;
              state_q       <= S_SW_SET;
            end
          end

          // Both slicers of every lane move to the same code at once
          S_SW_SET: begin
            if (timer_q != 5'd0) begin
              timer_q <= timer_q - 5'd1;
            end else if (lanes_quiet) begin
              thr_prb_thu    <= {RXL{point_q}};
              thr_prb_thl    <= {RXL{point_q}};
              thr_prb_thu_en <= lanes_q;
              thr_prb_thl_en <= lanes_q;
              settle_q       <= rd_wait;
              state_q        <= S_SW_SETTLE;
            end
          end

          S_SW_SETTLE: begin
            if (settle_q == {SETTLE_W{1'b0}}) begin
              thr_cmd_valid <= 1'b1;
              burst_q       <= 4'd0;
              state_q       <= S_SW_ISSUE;
            end else begin
              settle_q <= settle_q - 1'b1;
            end
          end

          S_SW_ISSUE: begin
            if (thr_cmd_ready) begin
              if (burst_q == last_burst) begin
                thr_cmd_valid <= 1'b0;
                timer_q       <= BUSY_GUARD;
                if (point_q == DAC_MAX) begin
                  state_q <= S_SW_FINISH;
                end else begin
                  point_q <= point_q + 7'd1;
                  state_q <= S_SW_SET;
                end
              end else begin
                burst_q <= burst_q + 4'd1;
              end
            end
          end

          S_SW_FINISH: begin
            if (points_done == SWEEP_POINTS) begin
              sweep_q <= 1'b0;
              state_q <= S_CENTRE;
            end
          end

          // The centres are registered before the load, off the result path
          S_CENTRE: begin
            up_mid_q <= up_mid;
            lo_mid_q <= lo_mid;
            state_q  <= S_LOAD_SET;
          end

          // ------------------------------------------------------------------
          // Load the results of passing lanes
          // ------------------------------------------------------------------
          S_LOAD_SET: begin
            if (lanes_quiet) begin
              for (l = 0; l < RXL; l = l + 1) begin
                if (lanes_q[l]) begin
                  if (is_offset) begin
                    thr_off_up[l*DW+:DW] <= res_up_q[l*DW+:DW];
                    thr_off_lo[l*DW+:DW] <= res_lo_q[l*DW+:DW];
                  end else begin
                    thr_edge_up_lo[l*DW+:DW] <= run_up_lo[l*DW+:DW];
                    thr_edge_up_hi[l*DW+:DW] <= up_hi[l*DW+:DW];
                    thr_edge_lo_lo[l*DW+:DW] <= run_lo_lo[l*DW+:DW];
                    thr_edge_lo_hi[l*DW+:DW] <= lo_hi[l*DW+:DW];
                  end
                end
              end
              thr_prb_thu    <= is_offset ? ofs_thu : up_mid_q;
              thr_prb_thl    <= is_offset ? ofs_thl : lo_mid_q;
              thr_prb_thu_en <= lanes_q & (is_offset ? ofs_pass : sweep_pass);
              thr_prb_thl_en <= lanes_q & (is_offset ? ofs_pass : sweep_pass);
              thr_pass       <= lanes_q & (is_offset ? ofs_pass : sweep_pass);
              state_q        <= S_LOAD;
            end
          end

          S_LOAD: begin
            thr_ld  <= 1'b1;
            state_q <= S_DONE;
          end

          S_DONE: begin
            thr_prb_thu_en <= {RXL{1'b0}};
            thr_prb_thl_en <= {RXL{1'b0}};
            thr_term_force <= 1'b0;
            thr_done       <= 1'b1;
            state_q        <= S_IDLE;
          end

          default: begin
            state_q <= S_IDLE;
          end
        endcase
      end
    end
  end

endmodule
