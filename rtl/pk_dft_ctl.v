// ============================================================================
// pk_dft_ctl.v : drift tracker gap sequencer and burst bookkeeping
// ============================================================================

module pk_dft_ctl (
    input wire clk,
    input wire rst_n,

    // Gap ownership
    input  wire        own,
    input  wire        seq_gap_start,
    input  wire        seq_gap_active,
    input  wire [15:0] seq_gap_left,
    input  wire        seq_abort,
    output reg         dft_gap_done,

    // Configuration
    input wire       cfg_trk_en,
    input wire [3:0] cfg_settle,
    input wire [3:0] cfg_cmd_delay,
    input wire [4:0] cfg_rl,
    input wire [3:0] cfg_wl,
    input wire [3:0] cfg_wcrcl,

    // Lanes, results and the settings store
    input wire [17:0] aln_busy,
    input wire        pat_mode_done,
    input wire        pat_res_valid,
    input wire        upd_trk_hold,
    input wire        upd_swap_evt,
    input wire        upd_retrain_go,
    input wire        retune,
    input wire        tx_changed,
    input wire        rolled_back,

    // Commands and pattern mode
    output wire        dft_cmd_valid,
    output wire [ 2:0] dft_cmd_op,
    output wire [31:0] dft_cmd_addr,
    input  wire        dft_cmd_ready,
    output wire        dft_pat_valid,
    output wire [ 1:0] dft_pat_mode,

    // Lane control
    output wire [1:0] sel,
    output wire       gap_clear,
    output wire       set_plus,
    output wire       set_minus,
    output wire       restore,
    output wire       drop,
    output wire       forget,
    output wire       revote,
    output wire       add_centre,
    output wire       add_loop,
    output wire       add_plus,
    output wire       add_minus,
    output wire       verify_go,
    output wire       verify_on,
    output wire       base_update,
    output wire       centre_meas,
    output wire       loop_meas,
    output wire       decide,
    output wire       post
);

  `include "pk_defs.vh"
  `include "pk_pat.vh"

  localparam integer RXL = PK_RX_LANES;

  // --------------------------------------------------------------------------
  // Gap plan
  // --------------------------------------------------------------------------
  // Bursts per centre measurement and per dither point. Four bursts a
  // point keep the vote's count noise below one step at the edges, and a
  // write pair still fits the DRAM's training FIFO.
  localparam integer BURSTS = 2;
  localparam integer POINT_BURSTS = 4;
  // Clocks for the lanes' probe stages to fill after a parameter change, or
  // after a rollback has changed live
  localparam [3:0] PREP_CLOCKS = 4'd6;
  // A burst issued in the clock after its probe write would be in flight
  // when the AFE code changes, so every lead is at least two clocks.
  localparam integer LEAD_MIN = 2;
  // Probes are restored one clock ahead of the read bound
  localparam integer RESTORE_MIN = 4;
  // Budget terms, in clocks. A receive pair restores its probes three
  // clocks after its last idle wait and hands the gap back five clocks
  // later, with two clocks of the gap still left. The fit flags lag the gap
  // count by two clocks.
  localparam integer RESTORE_TAIL = 3;
  localparam integer DONE_TAIL = 10;
  localparam integer WRITE_TAIL = 13;
  localparam integer CENTRE_TAIL = 16;
  localparam integer FIT_LAG = 2;
  localparam integer MODE_SWITCH = 8;
  localparam [15:0] SHORT_GAP = 16'd8;
  // Gaps after a verify-only gap that keep their steps for the next post.
  // With one pair to a gap the read phase, the thresholds and the write
  // phase are then each probed once per swap.
  localparam [1:0] HOLD_GAPS = 2'd2;

  localparam integer IDLE_W = 7;
  localparam integer COST_W = 11;
  // Until a gap has measured them, the idle times are taken as the pin
  // latency plus this, which is more than the framing and check take
  localparam [IDLE_W-1:0] IDLE_SLACK = 7'd16;
  localparam [IDLE_W-1:0] IDLE_MAX = {IDLE_W{1'b1}};
  localparam [3:0] BURSTS_N = BURSTS[3:0];
  localparam [3:0] POINT_N = POINT_BURSTS[3:0];
  localparam [3:0] LOOP_FULL = PK_PAT_FIFO_DEPTH[3:0];

  // Gap kinds, in the fixed order of the cycle
  localparam [1:0] KIND_RX_UP = 2'd0;
  localparam [1:0] KIND_WR_LAST = 2'd3;

  // Parameters, as the lanes number them
  localparam [1:0] PAR_RXPH = 2'd0;
  localparam [1:0] PAR_THU = 2'd1;
  localparam [1:0] PAR_TXPH = 2'd3;

  // Burst tags, in issue order
  localparam integer TAG_W = 3;
  localparam [TAG_W-1:0] TAG_IGNORE = 3'd0;
  localparam [TAG_W-1:0] TAG_CENTRE = 3'd1;
  localparam [TAG_W-1:0] TAG_LOOP = 3'd2;
  localparam [TAG_W-1:0] TAG_PLUS = 3'd3;
  localparam [TAG_W-1:0] TAG_MINUS = 3'd4;

  localparam integer Q_DEPTH = 16;
  localparam integer Q_PTR_W = 4;

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DRAIN = 4'd1;
  localparam [3:0] ST_CENTRE = 4'd2;
  localparam [3:0] ST_MODE = 4'd3;
  localparam [3:0] ST_RESULTS = 4'd4;
  localparam [3:0] ST_VERIFY = 4'd5;
  localparam [3:0] ST_PREP = 4'd6;
  localparam [3:0] ST_SET = 4'd7;
  localparam [3:0] ST_LEAD = 4'd8;
  localparam [3:0] ST_ISSUE = 4'd9;
  localparam [3:0] ST_GUARD = 4'd10;
  localparam [3:0] ST_WAIT_IDLE = 4'd11;
  localparam [3:0] ST_POINT = 4'd12;
  localparam [3:0] ST_DECIDE_WAIT = 4'd13;
  localparam [3:0] ST_DECIDE = 4'd14;
  localparam [3:0] ST_END = 4'd15;

  reg  [       3:0] state_q;
  reg  [       1:0] kind_q;
  reg               order_q;
  reg               write_gap_q;
  reg               do_centre_q;
  reg               do_loop_q;
  reg               verify_q;
  reg               hold_q;
  reg               swap_seen_q;
  reg               abandon_q;
  reg               checked_q;
  reg               loop_wr_q;
  reg               loop_rd_q;
  reg               centre_rd_q;
  reg               pair_q;
  reg               decided_q;
  reg               one_pair_q;
  reg               probed_q;
  reg               both_q;
  reg               verified_q;
  reg               split_q;
  reg               held_q;
  reg  [       1:0] keep_q;
  reg  [       1:0] sel_q;
  reg  [       1:0] second_q;
  reg               slot_q;
  reg  [       3:0] count_q;
  reg  [       2:0] iss_op_q;
  reg  [       3:0] iss_left_q;
  reg  [ TAG_W-1:0] iss_tag_q;
  reg               readback_q;
  reg  [       3:0] ret_q;
  reg  [IDLE_W-1:0] since_q;
  reg  [IDLE_W-1:0] idle_rd_q;
  reg  [IDLE_W-1:0] idle_wr_q;
  reg               idle_rd_seen_q;
  reg               idle_wr_seen_q;
  reg  [       3:0] loop_pend_q;
  reg  [       1:0] mode_cur_q;
  reg               pat_valid_q;
  reg  [       1:0] pat_mode_q;
  reg               swap_pend_q;
  reg               forget_q;
  reg               revote_q;
  reg               revoke_q;
  reg  [       3:0] age_q;

  wire              all_idle = aln_busy == {RXL{1'b0}};
  reg               idle_q;
  wire              take = dft_cmd_valid && dft_cmd_ready;
  wire              take_rd = take && (iss_op_q == PK_OP_RDTR);
  wire              take_wr = take && (iss_op_q == PK_OP_WRTR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= all_idle;
    end
  end

  // ==========================================================================
  // Timing from the settle time and the latencies
  // ==========================================================================
  // A read is sampled from CMD_DELAY + RL - 1 clocks after its issue clock
  // on (a lane early by up to a symbol), and a write word leaves the TX
  // register at CMD_DELAY + WL - 1. The AFE code follows a probe write by
  // two clocks. A command leaves lead clocks after the write, so its burst
  // meets the code settled, and the probes are restored with at least
  // margin clocks of the gap left, so the controller's first RD or WR at
  // the end of tRFC meets them settled too, with one clock to spare.
  localparam integer CODE_LAG = 2;
  localparam integer LAT_W = 6;
  localparam [3:0] LEAD_LO = LEAD_MIN[3:0];
  localparam [LAT_W-1:0] MARGIN_LO = RESTORE_MIN[LAT_W-1:0];
  localparam [LAT_W-1:0] LEAD_MAX = 6'd15;

  reg  [LAT_W-1:0] pin_rd_q;
  reg  [LAT_W-1:0] pin_wr_q;
  reg  [LAT_W-1:0] pin_min_q;
  reg  [LAT_W-1:0] ready_q;
  reg  [      3:0] lead_rd_q;
  reg  [      3:0] lead_wr_q;
  reg  [LAT_W-1:0] margin_q;

  wire [LAT_W-1:0] lat_base = {2'b00, cfg_cmd_delay} - {{(LAT_W - 1) {1'b0}}, 1'b1};
  wire [LAT_W-1:0] need_lead_rd = ready_q - pin_rd_q;
  wire [LAT_W-1:0] need_lead_wr = ready_q - pin_wr_q;
  wire [LAT_W-1:0] need_margin = ready_q + {{(LAT_W - 1) {1'b0}}, 1'b1} - pin_min_q;
  wire             lead_rd_big = (ready_q > pin_rd_q) && (need_lead_rd > {2'b00, LEAD_LO});
  wire             lead_wr_big = (ready_q > pin_wr_q) && (need_lead_wr > {2'b00, LEAD_LO});
  wire             margin_big = (ready_q >= pin_min_q) && (need_margin > MARGIN_LO);

  // The CRC of a WR on the DRAM port in clock c is framed as a read in
  // clock c + WL + WCRCL - RL would be. With WL + WCRCL at most RL it
  // frames before any burst issued after the REF, so an RDTR need not wait
  // for the controller's bursts to drain.
  reg              crc_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_clear_q <= 1'b0;
    end else begin
      crc_clear_q <= ({1'b0, cfg_wl} + {1'b0, cfg_wcrcl}) <= cfg_rl;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_rd_q  <= {LAT_W{1'b0}};
      pin_wr_q  <= {LAT_W{1'b0}};
      pin_min_q <= {LAT_W{1'b0}};
      ready_q   <= {LAT_W{1'b0}};
      lead_rd_q <= LEAD_LO;
      lead_wr_q <= LEAD_LO;
      margin_q  <= MARGIN_LO;
    end else begin
      pin_rd_q  <= lat_base + {1'b0, cfg_rl};
      pin_wr_q  <= lat_base + {2'b00, cfg_wl};
      pin_min_q <= (pin_rd_q < pin_wr_q) ? pin_rd_q : pin_wr_q;
      ready_q   <= {2'b00, cfg_settle} + CODE_LAG[LAT_W-1:0];
      lead_rd_q <= !lead_rd_big ? LEAD_LO : (need_lead_rd > LEAD_MAX) ? 4'd15 : need_lead_rd[3:0];
      lead_wr_q <= !lead_wr_big ? LEAD_LO : (need_lead_wr > LEAD_MAX) ? 4'd15 : need_lead_wr[3:0];
      margin_q  <= margin_big ? need_margin : MARGIN_LO;
    end
  end

  // ==========================================================================
  // Budget checks
  // ==========================================================================
  // Each check is the gap left against the clocks a step needs, with the
  // idle times measured on this gap's own bursts. A step that does not fit
  // is dropped, never shortened.
  wire [COST_W-1:0] lead_rd_c = {{(COST_W - 4) {1'b0}}, lead_rd_q};
  wire [COST_W-1:0] lead_wr_c = {{(COST_W - 4) {1'b0}}, lead_wr_q};
  wire [COST_W-1:0] margin_c = {{(COST_W - LAT_W) {1'b0}}, margin_q};
  wire [IDLE_W-1:0] idle_rd_est = {1'b0, pin_rd_q} + IDLE_SLACK;
  wire [IDLE_W-1:0] idle_wr_est = {1'b0, pin_wr_q} + IDLE_SLACK;
  wire [IDLE_W-1:0] idle_rd = idle_rd_seen_q ? idle_rd_q : idle_rd_est;
  wire [IDLE_W-1:0] idle_wr = idle_wr_seen_q ? idle_wr_q : idle_wr_est;
  wire [COST_W-1:0] idle_rd_c = {{(COST_W - IDLE_W) {1'b0}}, idle_rd};
  wire [COST_W-1:0] idle_wr_c = {{(COST_W - IDLE_W) {1'b0}}, idle_wr};
  wire [COST_W-1:0] pend_c = {{(COST_W - 4) {1'b0}}, loop_pend_q};
  wire [COST_W-1:0] bursts_c = BURSTS[COST_W-1:0];
  wire [COST_W-1:0] point_c = POINT_BURSTS[COST_W-1:0];
  wire [COST_W-1:0] restore_c = RESTORE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] done_c = DONE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] write_c = WRITE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] centre_c = CENTRE_TAIL[COST_W-1:0];
  wire [COST_W-1:0] lag_c = FIT_LAG[COST_W-1:0];
  wire [COST_W-1:0] mode_c = MODE_SWITCH[COST_W-1:0];

  reg  [COST_W-1:0] point_rd_q;
  reg  [COST_W-1:0] point_wr_q;
  reg  [COST_W-1:0] tail_rx_q;
  reg  [COST_W-1:0] centre_loop_q;
  reg  [COST_W-1:0] centre_prbs_q;
  reg  [COST_W-1:0] need_rx_q;
  reg  [COST_W-1:0] need_wr_q;
  reg  [COST_W-1:0] need_centre_q;
  reg               fit_rx_q;
  reg               fit_wr_q;
  reg               fit_centre_q;
  reg               room_q;
  reg               over_q;
  reg               near_end_q;

  wire [COST_W-1:0] flush_c = (loop_pend_q == 4'd0) ? {COST_W{1'b0}} : pend_c + idle_rd_c + lag_c;
  wire [COST_W-1:0] restore_need = margin_c + restore_c;
  wire [COST_W-1:0] loop_cost = (bursts_c << 1) + idle_wr_c + idle_rd_c + flush_c;
  wire [      15:0] gap_left = seq_gap_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_rd_q    <= {COST_W{1'b1}};
      point_wr_q    <= {COST_W{1'b1}};
      tail_rx_q     <= {COST_W{1'b1}};
      centre_loop_q <= {COST_W{1'b1}};
      centre_prbs_q <= {COST_W{1'b1}};
      need_rx_q     <= {COST_W{1'b1}};
      need_wr_q     <= {COST_W{1'b1}};
      need_centre_q <= {COST_W{1'b1}};
      fit_rx_q      <= 1'b0;
      fit_wr_q      <= 1'b0;
      fit_centre_q  <= 1'b0;
      room_q        <= 1'b0;
      over_q        <= 1'b0;
      near_end_q    <= 1'b0;
    end else begin
      // Points, tails and centre measurements
      point_rd_q <= lead_rd_c + point_c + idle_rd_c;
      point_wr_q <= lead_wr_c + point_c + idle_wr_c;
      tail_rx_q <= (restore_need > done_c) ? restore_need : done_c;
      centre_loop_q <= do_loop_q ? loop_cost : {COST_W{1'b0}};
      centre_prbs_q <= (do_centre_q ? bursts_c + idle_rd_c : {COST_W{1'b0}}) +
          ((do_loop_q && !write_gap_q) ? mode_c : {COST_W{1'b0}});

      // Whole steps up to the hand-back
      need_rx_q <= (point_rd_q << 1) + tail_rx_q + lag_c;
      need_wr_q <= (point_wr_q << 1) + (point_c << 1) + idle_rd_c + write_c + lag_c;
      need_centre_q <= centre_loop_q + centre_prbs_q + margin_c + centre_c;

      fit_rx_q <= {{(16 - COST_W) {1'b0}}, need_rx_q} <= gap_left;
      fit_wr_q <= {{(16 - COST_W) {1'b0}}, need_wr_q} <= gap_left;
      fit_centre_q <= {{(16 - COST_W) {1'b0}}, need_centre_q} <= gap_left;
      room_q <= {{(16 - COST_W) {1'b0}}, restore_need + lag_c} < gap_left;
      over_q <= {{(16 - COST_W) {1'b0}}, margin_c} >= gap_left;
      near_end_q <= gap_left <= 16'd5;
    end
  end

  // ==========================================================================
  // Queue of burst tags
  // ==========================================================================
  // One tag per RDTR in issue order. Results come back in the same order,
  // so the head names the slot of every result. An abort turns every tag in
  // flight into IGNORE.
  reg [TAG_W*Q_DEPTH-1:0] tag_mem_q;
  reg [Q_DEPTH-1:0] tag_live_q;
  reg [Q_PTR_W-1:0] wr_ptr_q;
  reg [Q_PTR_W-1:0] rd_ptr_q;
  reg [Q_PTR_W:0] q_count_q;
  reg [TAG_W-1:0] head_tag_q;

  wire abort_now;
  wire q_empty = q_count_q == {(Q_PTR_W + 1) {1'b0}};
  wire pop = pat_res_valid && !q_empty;
  wire [TAG_W-1:0] back_tag = (iss_left_q > POINT_N) ? TAG_PLUS : TAG_MINUS;
  wire [TAG_W-1:0] push_tag = readback_q ? back_tag : iss_tag_q;

  // Head of the next clock, picked from both candidates after the pop
  wire [Q_PTR_W-1:0] rd_next = rd_ptr_q + 1'b1;
  wire [Q_PTR_W-1:0] head_ptr = pop ? rd_next : rd_ptr_q;
  wire [TAG_W-1:0] tag_here = tag_live_q[rd_ptr_q] ? tag_mem_q[TAG_W*rd_ptr_q+:TAG_W] : TAG_IGNORE;
  wire [TAG_W-1:0] tag_after = tag_live_q[rd_next] ? tag_mem_q[TAG_W*rd_next+:TAG_W] : TAG_IGNORE;
  wire head_push = take_rd && (wr_ptr_q == head_ptr);
  wire [TAG_W-1:0] head_d = head_push ? push_tag : pop ? tag_after : tag_here;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_mem_q  <= {TAG_W * Q_DEPTH{1'b0}};
      tag_live_q <= {Q_DEPTH{1'b0}};
      wr_ptr_q   <= {Q_PTR_W{1'b0}};
      rd_ptr_q   <= {Q_PTR_W{1'b0}};
      q_count_q  <= {(Q_PTR_W + 1) {1'b0}};
      head_tag_q <= TAG_IGNORE;
    end else begin
      if (abort_now) begin
        tag_live_q <= {Q_DEPTH{1'b0}};
        head_tag_q <= TAG_IGNORE;
      end else begin
        if (take_rd) begin
          tag_mem_q[TAG_W*wr_ptr_q+:TAG_W] <= push_tag;
          tag_live_q[wr_ptr_q]             <= 1'b1;
        end
        head_tag_q <= head_d;
      end

      if (take_rd) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_next;

      if (take_rd && !pop) begin
        q_count_q <= q_count_q + 1'b1;
      end else if (pop && !take_rd) begin
        q_count_q <= q_count_q - 1'b1;
      end
    end
  end

  assign add_centre = pop && (head_tag_q == TAG_CENTRE);
  assign add_loop   = pop && (head_tag_q == TAG_LOOP);
  assign add_plus   = pop && (head_tag_q == TAG_PLUS);
  assign add_minus  = pop && (head_tag_q == TAG_MINUS);

  // ==========================================================================
  // Lane strobes
  // ==========================================================================
  wire start = (state_q == ST_IDLE) && seq_gap_start && own;
  wire active = state_q != ST_IDLE;

  assign abort_now = active && (seq_abort || !own || !seq_gap_active);

  wire run = active && !abort_now;
  wire emergency = run && over_q && (state_q != ST_END);
  wire step = run && !emergency;

  // Probe writes, restores and decisions leave the abort out of their
  // strobes. The lanes' drop wins over all of them in the clock of an abort.
  wire planned = active && !over_q;

  assign gap_clear = start && cfg_trk_en;
  // SET and POINT follow a clock that issued nothing, so idle one clock
  // earlier means idle now, and the busy bits stay off the strobe paths.
  assign set_plus  = planned && (state_q == ST_SET) && idle_q && !slot_q;
  assign set_minus = planned && (state_q == ST_SET) && idle_q && slot_q;
  assign restore   = active && (over_q ? (state_q != ST_END) : (state_q == ST_POINT) && slot_q);
  assign verify_go = step && (state_q == ST_VERIFY) && room_q;
  assign decide    = planned && (state_q == ST_DECIDE) && !decided_q;
  // The end takes the idle flag of the clock before, because the busy
  // inputs would otherwise reach every lane's probe registers through drop.
  // Nothing is issued in ST_END, so the lanes are still idle.
  wire end_ready = (state_q == ST_END) && ((q_empty && idle_q) || near_end_q);
  wire end_now = run && end_ready;
  // A retrain grant ends the gap in hand as a swap does, and a gap that
  // ends in the grant clock posts nothing either
  wire stale = swap_seen_q || upd_retrain_go;
  wire post_ok = end_now && !abandon_q && !stale;
  wire keep = keep_q != 2'd0;
  // Held steps belong to the live values and TRACK settings before a swap,
  // a retrain or a change, so any of them or a disable between gaps drops
  // them
  wire discard = !active && (upd_retrain_go ||
      (held_q && (upd_swap_evt || retune || revoke_q || !cfg_trk_en)));
  assign post        = post_ok && !keep;
  assign drop        = abort_now || (end_ready && (abandon_q || stale)) || discard;
  assign forget      = forget_q;
  assign revote      = revote_q;

  assign verify_on   = verify_q && !stale;
  assign centre_meas = do_centre_q && centre_rd_q;
  assign loop_meas   = do_loop_q && loop_rd_q;

  // ==========================================================================
  // Gap sequencer
  // ==========================================================================
  wire kind_write = kind_q[0];
  // A threshold pair probes the lower threshold with the upper one
  wire [1:0] kind_thr = PAR_THU;
  wire [1:0] first_par = kind_write ? PAR_TXPH : order_q ? kind_thr : PAR_RXPH;
  wire [1:0] second_par = order_q ? PAR_RXPH : kind_thr;
  wire [3:0] lead_left = (write_gap_q ? lead_wr_q : lead_rd_q) - 4'd2;
  wire [2:0] point_op = write_gap_q ? PK_OP_WRTR : PK_OP_RDTR;
  wire [TAG_W-1:0] point_tag = slot_q ? TAG_MINUS : TAG_PLUS;
  wire pair_fit = write_gap_q ? fit_wr_q : fit_rx_q;
  wire flush_due = do_loop_q && !loop_wr_q && (mode_cur_q == PK_PM_LOOP) && (loop_pend_q != 4'd0);

  wire [1:0] kind_next = kind_q + 2'd1;
  wire verify_only = verified_q && !probed_q;
  wire half_rx = !write_gap_q && probed_q && !both_q && !split_q;
  wire short_gap = seq_gap_left <= SHORT_GAP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      kind_q       <= KIND_RX_UP;
      order_q      <= 1'b0;
      write_gap_q  <= 1'b0;
      do_centre_q  <= 1'b0;
      do_loop_q    <= 1'b0;
      verify_q     <= 1'b0;
      hold_q       <= 1'b0;
      swap_seen_q  <= 1'b0;
      abandon_q    <= 1'b0;
      checked_q    <= 1'b0;
      loop_wr_q    <= 1'b0;
      loop_rd_q    <= 1'b0;
      centre_rd_q  <= 1'b0;
      pair_q       <= 1'b0;
      decided_q    <= 1'b0;
      one_pair_q   <= 1'b0;
      probed_q     <= 1'b0;
      both_q       <= 1'b0;
      verified_q   <= 1'b0;
      split_q      <= 1'b0;
      held_q       <= 1'b0;
      keep_q       <= 2'd0;
      sel_q        <= PAR_RXPH;
      second_q     <= PAR_RXPH;
      slot_q       <= 1'b0;
      count_q      <= 4'd0;
      iss_op_q     <= PK_OP_RDTR;
      iss_left_q   <= 4'd0;
      iss_tag_q    <= TAG_IGNORE;
      readback_q   <= 1'b0;
      ret_q        <= ST_IDLE;
      pat_valid_q  <= 1'b0;
      pat_mode_q   <= PK_PM_PRBS;
      mode_cur_q   <= PK_PM_PRBS;
      swap_pend_q  <= 1'b0;
      forget_q     <= 1'b0;
      revote_q     <= 1'b0;
      revoke_q     <= 1'b0;
      age_q        <= 4'd0;
      dft_gap_done <= 1'b0;
    end else begin
      dft_gap_done <= 1'b0;

      // Clocks since the lanes' probe stages last saw a new parameter or a
      // rollback
      if (rolled_back) begin
        age_q <= 4'd0;
      end else if (age_q != PREP_CLOCKS) begin
        age_q <= age_q + 4'd1;
      end

      // Pattern mode handshake
      if (pat_valid_q && pat_mode_done) begin
        pat_valid_q <= 1'b0;
        mode_cur_q  <= pat_mode_q;
      end

      // A swap makes a verify due in the next gap. A retrain loads new live
      // values and leaves nothing to verify, and with tracking disabled no
      // verify is kept for later.
      if (!cfg_trk_en || upd_retrain_go) begin
        swap_pend_q <= 1'b0;
      end else if (upd_swap_evt) begin
        swap_pend_q <= cfg_trk_en;
      end else if (verify_go && verify_on) begin
        swap_pend_q <= 1'b0;
      end

      // The lanes' votes, references and baselines belong to the live
      // values before a retrain, and are cleared from its grant up to the
      // start of the next tracked gap. Disabled tracking keeps none of them.
      if (upd_retrain_go || !cfg_trk_en) begin
        forget_q <= 1'b1;
      end else if (gap_clear) begin
        forget_q <= 1'b0;
      end

      // A change in the clock that ends a gap may leave steps held, and
      // they are dropped in the next clock
      revoke_q <= retune || !cfg_trk_en;

      // Votes and references gathered under other TRACK settings
      if (retune) begin
        revote_q <= 1'b1;
      end else if (gap_clear) begin
        revote_q <= 1'b0;
      end

      // A TRACK change leaves the gap in hand to finish its verify and
      // post nothing, because its lanes decide from both settings
      if (active) begin
        hold_q      <= hold_q || upd_trk_hold || retune;
        swap_seen_q <= swap_seen_q || upd_swap_evt || upd_retrain_go || !cfg_trk_en;
        abandon_q   <= abandon_q || retune;
      end

      // Kind of the next gap. A gap that only verified its swap leaves the
      // kind as it was. A receive gap with room for one pair leaves the
      // other pair to the next gap, which is a receive gap too.
      if (abort_now || (end_now && !verify_only && !half_rx)) begin
        kind_q  <= kind_next;
        order_q <= order_q ^ (kind_q == KIND_WR_LAST);
        split_q <= 1'b0;
      end else if (end_now && half_rx) begin
        order_q <= !order_q;
        split_q <= 1'b1;
      end

      // Steps held in the lanes
      if (post || drop) begin
        held_q <= 1'b0;
      end else if (post_ok) begin
        held_q <= 1'b1;
      end

      if (end_now && verify_only && !stale) begin
        keep_q <= HOLD_GAPS;
      end else if (drop) begin
        keep_q <= 2'd0;
      end else if (post_ok && keep) begin
        keep_q <= keep_q - 2'd1;
      end

      if (abort_now) begin
        state_q     <= ST_IDLE;
        pat_valid_q <= 1'b0;
      end else if (emergency) begin
        state_q   <= ST_END;
        abandon_q <= 1'b1;
      end else begin
        case (state_q)

          // ------------------------------------------------------------------
          // Gap start
          // ------------------------------------------------------------------
          ST_IDLE: begin
            // A gap too short for any step is handed back at once, so the
            // hand-back lands before the gap ends even at the smallest tRFC
            if (start && (!cfg_trk_en || short_gap)) begin
              dft_gap_done <= 1'b1;
            end else if (start) begin
              state_q     <= ST_DRAIN;
              // The live centre is measured only to verify a swap, and that
              // measurement is the baseline of the next verify. After a swap
              // that moved a write phase, a receive gap measures it with
              // WRTR then RDTR only. Those bursts cross both the TX and the
              // RX settings of every DQ lane, so they verify the whole swap
              // against the write baseline.
              write_gap_q <= kind_write;
              do_centre_q <= swap_pend_q && !kind_write && !tx_changed;
              do_loop_q   <= swap_pend_q && (kind_write || tx_changed);
              verify_q    <= swap_pend_q;
              hold_q      <= upd_trk_hold || retune;
              swap_seen_q <= upd_retrain_go;
              abandon_q   <= retune;
              checked_q   <= 1'b0;
              loop_wr_q   <= 1'b0;
              loop_rd_q   <= 1'b0;
              centre_rd_q <= 1'b0;
              pair_q      <= 1'b0;
              decided_q   <= 1'b0;
              one_pair_q  <= kind_write;
              probed_q    <= 1'b0;
              both_q      <= 1'b0;
              verified_q  <= 1'b0;
              sel_q       <= first_par;
              second_q    <= second_par;
              age_q       <= 4'd0;
              slot_q      <= 1'b0;
              pat_valid_q <= 1'b1;
              pat_mode_q  <= (kind_write || (swap_pend_q && tx_changed)) ? PK_PM_LOOP : PK_PM_PRBS;
            end
          end

          // Reads issued before the REF drain while the mode is set
          // A verify RDTR may follow the controller's last reads at once
          // when no write CRC can return after it, and otherwise waits
          ST_DRAIN: begin
            if (!pat_valid_q && (all_idle || (crc_clear_q && do_centre_q))) state_q <= ST_CENTRE;
          end

          // ------------------------------------------------------------------
          // Live centre: verify and baseline
          // ------------------------------------------------------------------
          ST_CENTRE: begin
            if (swap_seen_q) begin
              state_q   <= ST_END;
              abandon_q <= 1'b1;
            end else if (!checked_q) begin
              if (fit_centre_q) begin
                checked_q <= 1'b1;
              end else begin
                state_q   <= ST_END;
                abandon_q <= 1'b1;
              end
            end else if (flush_due) begin
              // Bursts that an aborted gap left in the training FIFO
              state_q    <= ST_ISSUE;
              iss_op_q   <= PK_OP_RDTR;
              iss_left_q <= loop_pend_q;
              iss_tag_q  <= TAG_IGNORE;
              readback_q <= 1'b0;
              ret_q      <= ST_CENTRE;
            end else if (do_loop_q && !loop_wr_q) begin
              state_q    <= ST_ISSUE;
              iss_op_q   <= PK_OP_WRTR;
              iss_left_q <= BURSTS_N;
              iss_tag_q  <= TAG_IGNORE;
              readback_q <= 1'b0;
              ret_q      <= ST_CENTRE;
              loop_wr_q  <= 1'b1;
            end else if (do_loop_q && !loop_rd_q) begin
              state_q    <= ST_ISSUE;
              iss_op_q   <= PK_OP_RDTR;
              iss_left_q <= BURSTS_N;
              iss_tag_q  <= TAG_LOOP;
              readback_q <= 1'b0;
              ret_q      <= ST_CENTRE;
              loop_rd_q  <= 1'b1;
            end else if (!write_gap_q && (mode_cur_q != PK_PM_PRBS)) begin
              state_q <= ST_MODE;
            end else if (do_centre_q && !centre_rd_q) begin
              state_q     <= ST_ISSUE;
              iss_op_q    <= PK_OP_RDTR;
              iss_left_q  <= BURSTS_N;
              iss_tag_q   <= TAG_CENTRE;
              readback_q  <= 1'b0;
              ret_q       <= ST_CENTRE;
              centre_rd_q <= 1'b1;
            end else begin
              state_q <= ST_RESULTS;
            end
          end

          // The checker compares in the mode of the frame, so the mode
          // changes only with no RDTR in flight
          ST_MODE: begin
            if (!pat_valid_q && (mode_cur_q == PK_PM_PRBS)) begin
              state_q <= ST_CENTRE;
            end else if (!pat_valid_q && q_empty && all_idle) begin
              pat_valid_q <= 1'b1;
              pat_mode_q  <= PK_PM_PRBS;
            end
          end

          ST_RESULTS: begin
            if (q_empty && all_idle) state_q <= ST_VERIFY;
          end

          // Rollback pulses in the next clock, with every lane still idle
          ST_VERIFY: begin
            verified_q <= room_q && verify_on;
            if (!room_q || hold_q || swap_seen_q) begin
              state_q <= ST_END;
            end else begin
              state_q <= ST_PREP;
              if (verify_on) age_q <= 4'd0;
            end
          end

          // ------------------------------------------------------------------
          // Dither pairs
          // ------------------------------------------------------------------
          // A rollback restarts the stages, and so does a new parameter
          ST_PREP: begin
            if ((age_q == PREP_CLOCKS) && pair_fit) begin
              state_q <= ST_SET;
              slot_q  <= 1'b0;
            end else if (age_q == PREP_CLOCKS) begin
              state_q <= ST_END;
            end
          end

          ST_SET: begin
            if (idle_q) begin
              iss_op_q   <= point_op;
              iss_left_q <= POINT_N;
              iss_tag_q  <= point_tag;
              readback_q <= 1'b0;
              ret_q      <= ST_POINT;
              state_q    <= ST_LEAD;
              count_q    <= lead_left;
            end
          end

          ST_LEAD: begin
            if (count_q == 4'd0) begin
              state_q <= ST_ISSUE;
            end else begin
              count_q <= count_q - 4'd1;
            end
          end

          ST_POINT: begin
            if (!slot_q) begin
              state_q <= ST_SET;
              slot_q  <= 1'b1;
            end else if (write_gap_q) begin
              // Both points read back in write order after the restore
              state_q    <= ST_ISSUE;
              iss_op_q   <= PK_OP_RDTR;
              iss_left_q <= POINT_N << 1;
              iss_tag_q  <= TAG_IGNORE;
              readback_q <= 1'b1;
              ret_q      <= ST_DECIDE_WAIT;
            end else begin
              // The next parameter's stages fill while the results return
              state_q <= ST_DECIDE_WAIT;
              if (!one_pair_q && !pair_q) begin
                sel_q <= second_q;
                age_q <= 4'd0;
              end
            end
          end

          ST_DECIDE_WAIT: begin
            if (q_empty && all_idle) state_q <= ST_DECIDE;
          end

          // The lanes decide a threshold pair's lower threshold in the
          // second clock
          ST_DECIDE: begin
            decided_q <= !decided_q;
            probed_q  <= 1'b1;
            both_q    <= pair_q;
            if (!decided_q) begin
              state_q <= ST_DECIDE;
            end else if (!one_pair_q && !pair_q && !hold_q && !swap_seen_q) begin
              state_q <= ST_PREP;
              pair_q  <= 1'b1;
            end else begin
              state_q <= ST_END;
            end
          end

          // ------------------------------------------------------------------
          // Bursts
          // ------------------------------------------------------------------
          ST_ISSUE: begin
            if (take) begin
              iss_left_q <= iss_left_q - 4'd1;
              if (iss_left_q == 4'd1) state_q <= ST_GUARD;
            end
          end

          // Busy bits rise the clock after the issue clock
          ST_GUARD: begin
            state_q <= ST_WAIT_IDLE;
          end

          ST_WAIT_IDLE: begin
            if (all_idle) state_q <= ret_q;
          end

          // ------------------------------------------------------------------
          // Gap end: post steps and release the bus
          // ------------------------------------------------------------------
          default: begin
            if (end_now) begin
              dft_gap_done <= 1'b1;
              state_q      <= ST_IDLE;
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Idle times and the training FIFO
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q        <= {IDLE_W{1'b0}};
      idle_rd_q      <= {IDLE_W{1'b0}};
      idle_wr_q      <= {IDLE_W{1'b0}};
      idle_rd_seen_q <= 1'b0;
      idle_wr_seen_q <= 1'b0;
      loop_pend_q    <= 4'd0;
    end else begin
      if (take) begin
        since_q <= {IDLE_W{1'b0}};
      end else if (since_q != IDLE_MAX) begin
        since_q <= since_q + 1'b1;
      end

      if (step && (state_q == ST_WAIT_IDLE) && all_idle) begin
        if (iss_op_q == PK_OP_WRTR) begin
          idle_wr_q      <= since_q;
          idle_wr_seen_q <= 1'b1;
        end else begin
          idle_rd_q      <= since_q;
          idle_rd_seen_q <= 1'b1;
        end
      end

      // Entries this unit left in the DRAM's training FIFO
      if (take_wr && (loop_pend_q != LOOP_FULL)) begin
        loop_pend_q <= loop_pend_q + 4'd1;
      end else if (take_rd && (mode_cur_q == PK_PM_LOOP) && (loop_pend_q != 4'd0)) begin
        loop_pend_q <= loop_pend_q - 4'd1;
      end
    end
  end

  // ==========================================================================
  // Commands and pattern mode
  // ==========================================================================
  assign dft_cmd_valid = (state_q == ST_ISSUE) && own;
  assign dft_cmd_op    = iss_op_q;
  assign dft_cmd_addr  = {PK_ADDR_W{1'b0}};
  assign dft_pat_valid = pat_valid_q;
  assign dft_pat_mode  = pat_mode_q;

  assign sel           = sel_q;
  assign base_update   = !stale;

endmodule
