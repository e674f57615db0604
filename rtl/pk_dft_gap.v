// ============================================================================
// pk_dft_gap.v : drift tracker refresh-gap sequencer
// ============================================================================

module pk_dft_gap (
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
    input wire cfg_trk_en,

    // Lanes, results and the settings store
    input wire [17:0] aln_busy,
    input wire        pat_mode_done,
    input wire        upd_trk_hold,
    input wire        upd_swap_evt,
    input wire        upd_retrain_go,
    input wire        retune,
    input wire        tx_changed,
    input wire        rolled_back,

    // Timing and budget
    input wire [3:0] lead_rd,
    input wire [3:0] lead_wr,
    input wire       crc_clear,
    input wire       fit_rx,
    input wire       fit_wr,
    input wire       fit_centre,
    input wire       room,
    input wire       over,
    input wire       near_end,
    input wire [3:0] loop_pend,

    // Burst tags
    input  wire       q_empty,
    output wire [2:0] push_tag,
    output wire       abort_now,

    // Gap in hand, for the budget and the idle times
    output wire write_gap,
    output wire do_centre,
    output wire do_loop,
    output wire mode_loop,
    output wire drained,

    // Commands and pattern mode
    output wire       dft_cmd_valid,
    output wire [2:0] dft_cmd_op,
    input  wire       dft_cmd_ready,
    output wire       dft_pat_valid,
    output wire [1:0] dft_pat_mode,

    // Lane control
    output wire [1:0] sel,
    output wire       gap_clear,
    output wire       set_plus,
    output wire       set_minus,
    output wire       restore,
    output wire       drop,
    output wire       forget,
    output wire       revote,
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
  `include "pk_dft.vh"

  localparam integer RXL = PK_RX_LANES;

  // --------------------------------------------------------------------------
  // Gap plan
  // --------------------------------------------------------------------------
  localparam [3:0] BURSTS_N = PK_DFT_BURSTS[3:0];
  localparam [3:0] POINT_N = PK_DFT_POINT_BURSTS[3:0];
  // Clocks for the lanes' probe stages to fill after a parameter change, or
  // after a rollback has changed live
  localparam [3:0] PREP_CLOCKS = 4'd6;
  localparam [15:0] SHORT_GAP = 16'd8;
  // Gaps after a verify-only gap that keep their steps for the next post.
  // With one pair to a gap the read phase, the thresholds and the write
  // phase are then each probed once per swap.
  localparam [1:0] HOLD_GAPS = 2'd2;

  // Gap kinds, in the fixed order of the cycle
  localparam [1:0] KIND_RX_UP = 2'd0;
  localparam [1:0] KIND_WR_LAST = 2'd3;

  // Parameters, as the lanes number them
  localparam [1:0] PAR_RXPH = 2'd0;
  localparam [1:0] PAR_THU = 2'd1;
  localparam [1:0] PAR_TXPH = 2'd3;

  // Burst tags, in issue order
  localparam integer TAG_W = PK_DFT_TAG_W;
  localparam [TAG_W-1:0] TAG_IGNORE = PK_DFT_TAG_IGNORE;
  localparam [TAG_W-1:0] TAG_CENTRE = PK_DFT_TAG_CENTRE;
  localparam [TAG_W-1:0] TAG_LOOP = PK_DFT_TAG_LOOP;
  localparam [TAG_W-1:0] TAG_PLUS = PK_DFT_TAG_PLUS;
  localparam [TAG_W-1:0] TAG_MINUS = PK_DFT_TAG_MINUS;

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

  reg  [      3:0] state_q;
  reg  [      1:0] kind_q;
  reg              order_q;
  reg              write_gap_q;
  reg              do_centre_q;
  reg              do_loop_q;
  reg              verify_q;
  reg              hold_q;
  reg              swap_seen_q;
  reg              abandon_q;
  reg              checked_q;
  reg              loop_wr_q;
  reg              loop_rd_q;
  reg              centre_rd_q;
  reg              pair_q;
  reg              decided_q;
  reg              one_pair_q;
  reg              probed_q;
  reg              both_q;
  reg              verified_q;
  reg              split_q;
  reg              held_q;
  reg  [      1:0] keep_q;
  reg  [      1:0] sel_q;
  reg  [      1:0] second_q;
  reg              slot_q;
  reg  [      3:0] count_q;
  reg  [      2:0] iss_op_q;
  reg  [      3:0] iss_left_q;
  reg  [TAG_W-1:0] iss_tag_q;
  reg              readback_q;
  reg  [      3:0] ret_q;
  reg  [      1:0] mode_cur_q;
  reg              pat_valid_q;
  reg  [      1:0] pat_mode_q;
  reg              swap_pend_q;
  reg              forget_q;
  reg              revote_q;
  reg              revoke_q;
  reg  [      3:0] age_q;

  wire             all_idle = aln_busy == {RXL{1'b0}};
  reg              idle_q;
  wire             take = dft_cmd_valid && dft_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= all_idle;
    end
  end

  // ==========================================================================
  // Lane strobes
  // ==========================================================================
  wire start = (state_q == ST_IDLE) && seq_gap_start && own;
  wire active = state_q != ST_IDLE;

  assign abort_now = active && (seq_abort || !own || !seq_gap_active);

  wire run = active && !abort_now;
  wire emergency = run && over && (state_q != ST_END);
  wire step = run && !emergency;

  // Probe writes, restores and decisions leave the abort out of their
  // strobes. The lanes' drop wins over all of them in the clock of an abort.
  wire planned = active && !over;

  assign gap_clear = start && cfg_trk_en;
  // SET and POINT follow a clock that issued nothing, so idle one clock
  // earlier means idle now, and the busy bits stay off the strobe paths.
  assign set_plus  = planned && (state_q == ST_SET) && idle_q && !slot_q;
  assign set_minus = planned && (state_q == ST_SET) && idle_q && slot_q;
  assign restore   = active && (over ? (state_q != ST_END) : (state_q == ST_POINT) && slot_q);
  assign verify_go = step && (state_q == ST_VERIFY) && room;
  assign decide    = planned && (state_q == ST_DECIDE) && !decided_q;
  // The end takes the idle flag of the clock before, because the busy
  // inputs would otherwise reach every lane's probe registers through drop.
  // Nothing is issued in ST_END, so the lanes are still idle.
  wire end_ready = (state_q == ST_END) && ((q_empty && idle_q) || near_end);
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
  wire [3:0] lead_left = (write_gap_q ? lead_wr : lead_rd) - 4'd2;
  wire [2:0] point_op = write_gap_q ? PK_OP_WRTR : PK_OP_RDTR;
  wire [TAG_W-1:0] point_tag = slot_q ? TAG_MINUS : TAG_PLUS;
  wire pair_fit = write_gap_q ? fit_wr : fit_rx;
  wire flush_due = do_loop_q && !loop_wr_q && (mode_cur_q == PK_PM_LOOP) && (loop_pend != 4'd0);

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

      // The lanes' votes and baselines belong to the live values before a
      // retrain, and are cleared from its grant up to the start of the next
      // tracked gap. Disabled tracking keeps neither.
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

      // A TRACK change lets the gap in hand run on, so the gap kinds keep
      // their order, but it posts nothing, because its lanes decide from
      // both settings
      if (active) begin
        hold_q      <= hold_q || upd_trk_hold;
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
              hold_q      <= upd_trk_hold;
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
            if (!pat_valid_q && (all_idle || (crc_clear && do_centre_q))) state_q <= ST_CENTRE;
          end

          // ------------------------------------------------------------------
          // Live centre: verify and baseline
          // ------------------------------------------------------------------
          ST_CENTRE: begin
            if (swap_seen_q) begin
              state_q   <= ST_END;
              abandon_q <= 1'b1;
            end else if (!checked_q) begin
              if (fit_centre) begin
                checked_q <= 1'b1;
              end else begin
                state_q   <= ST_END;
                abandon_q <= 1'b1;
              end
            end else if (flush_due) begin
              // Bursts that an aborted gap left in the training FIFO
              state_q    <= ST_ISSUE;
              iss_op_q   <= PK_OP_RDTR;
              iss_left_q <= loop_pend;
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
            verified_q <= room && verify_on;
            if (!room || hold_q || swap_seen_q) begin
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
  // Commands and pattern mode
  // ==========================================================================
  wire [TAG_W-1:0] back_tag = (iss_left_q > POINT_N) ? TAG_PLUS : TAG_MINUS;

  assign push_tag      = readback_q ? back_tag : iss_tag_q;
  assign drained       = step && (state_q == ST_WAIT_IDLE) && all_idle;
  assign write_gap     = write_gap_q;
  assign do_centre     = do_centre_q;
  assign do_loop       = do_loop_q;
  assign mode_loop     = mode_cur_q == PK_PM_LOOP;

  // Valid leaves out own, so no path runs from an input to an output. In
  // the clock in which the bus is taken away, the sequencer takes no
  // command from the tracker, and the abort returns it to idle in the next.
  assign dft_cmd_valid = (state_q == ST_ISSUE);
  assign dft_cmd_op    = iss_op_q;
  assign dft_pat_valid = pat_valid_q;
  assign dft_pat_mode  = pat_mode_q;

  assign sel           = sel_q;
  assign base_update   = !stale;

endmodule
