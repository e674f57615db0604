// ============================================================================
// pk_upd_ctl.v : PHY-update handshake, window and retrain escalation
// ============================================================================

module pk_upd_ctl (
    input wire clk,
    input wire rst_n,

    // PHY-update handshake
    output reg        dfi_phyupd_req,
    output reg  [1:0] dfi_phyupd_type,
    input  wire       dfi_phyupd_ack,

    // Configuration
    input wire [ 3:0] cfg_settle,
    input wire [ 3:0] cfg_cmd_delay,
    input wire [ 4:0] cfg_rl,
    input wire [ 3:0] cfg_wl,
    input wire [15:0] cfg_resp_timeout,
    input wire [ 7:0] cfg_win_deadline,
    input wire [ 3:0] cfg_ack_latency,
    input wire [15:0] cfg_backoff,
    input wire [15:0] cfg_min_interval,
    input wire [ 3:0] cfg_retrain_limit,
    input wire        cfg_trk_en,

    // Slice state
    input wire        seq_init_complete,
    input wire        seq_retrain_done,
    input wire        seq_gap_start,
    input wire        seq_gap_active,
    input wire [17:0] aln_pin_busy,
    input wire        seq_iss_valid,
    input wire [ 2:0] seq_iss_op,
    input wire        mon_retrain_req,
    input wire        mon_all_clear,
    input wire        reg_update_req,
    input wire        reg_train_start,
    input wire        reg_eye_start,
    input wire        track_diff,
    input wire        train_load,

    // Window and status
    output wire       swap,
    output wire       upd_bus_own,
    output reg        upd_retrain_go,
    output reg        upd_scan_go,
    output wire       upd_trk_hold,
    output wire       upd_window_active,
    output reg  [1:0] upd_retrain_state,
    output wire [7:0] upd_evt
);

  `include "pk_defs.vh"

  // ==========================================================================
  // States
  // ==========================================================================
  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_REQ = 3'd1;
  localparam [ST_W-1:0] ST_WIN = 3'd2;
  localparam [ST_W-1:0] ST_HOLD = 3'd3;
  localparam [ST_W-1:0] ST_RUN = 3'd4;
  localparam [ST_W-1:0] ST_QUIET = 3'd5;
  localparam [ST_W-1:0] ST_BACKOFF = 3'd6;

  localparam integer CNT_W = 16;
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [3:0] LAT_ONE = 4'd1;

  // Event bits
  localparam integer EV_TIMEOUT = 0;
  localparam integer EV_DEADLINE = 1;
  localparam integer EV_STRAY = 2;
  localparam integer EV_ESCALATE = 3;
  localparam integer EV_SWAP = 4;

  reg [ST_W-1:0] state_q;
  reg [CNT_W-1:0] count_q;
  reg [CNT_W-1:0] interval_q;
  reg interval_clear_q;
  reg [3:0] since_fall_q;
  reg [3:0] ack_low_q;
  reg tail_q;
  reg backoff_q;
  reg retrain_need_q;
  reg scan_need_q;
  reg update_need_q;
  reg alarm_q;
  reg alarm_cause_q;
  reg run_counted_q;
  reg [3:0] retrain_count_q;
  reg esc_stop_q;
  reg verify_due_q;
  reg verify_armed_q;

  wire ack = dfi_phyupd_ack;
  // The busy bits rise the clock after a command's issue clock, so a burst
  // command issued in this clock also blocks the swap.
  wire             iss_burst = seq_iss_valid && ((seq_iss_op == PK_OP_RD) ||
                                                 (seq_iss_op == PK_OP_RDTR) ||
                                                 (seq_iss_op == PK_OP_WR) ||
                                                 (seq_iss_op == PK_OP_WRTR));
  wire lanes_idle = (aln_pin_busy == 18'd0) && !iss_burst;
  wire type_track = dfi_phyupd_type == PK_UPD_TRACK;
  wire type_retrain = dfi_phyupd_type == PK_UPD_RETRAIN;
  wire granted = (state_q == ST_WIN) || (state_q == ST_HOLD) || (state_q == ST_RUN);
  wire retrain_running = (state_q == ST_RUN) && type_retrain;

  // ==========================================================================
  // Limits
  // ==========================================================================
  // Request held after the swap so that a command in the first clock with
  // the request low is issued after the AFE output has changed, two clocks
  // after the swap, and reaches its pin after the settle time.
  localparam [5:0] HOLD_MIN = 6'd2;

  wire [4:0] pin_lat = (cfg_rl < {1'b0, cfg_wl}) ? cfg_rl : {1'b0, cfg_wl};
  wire [5:0] pin_min = {2'b00, cfg_cmd_delay} + {1'b0, pin_lat};
  wire [5:0] settle_end = {2'b00, cfg_settle} + 6'd1;

  // The hold ends once count_q reaches max(HOLD_MIN, settle_end - pin_min).
  // That bound is never above 16, so the count is compared by its low bits
  // with pin_min added to them, and no subtract or wide compare follows the
  // configuration.
  wire [6:0] hold_low_sum = {1'b0, count_q[5:0]} + {1'b0, pin_min};
  wire hold_done = (|count_q[CNT_W-1:6]) ||
                   ((count_q[5:0] >= HOLD_MIN) && (hold_low_sum >= {1'b0, settle_end}));

  wire [3:0] quiet_clocks = (cfg_ack_latency == 4'd0) ? LAT_ONE : cfg_ack_latency;

  // H1: the acknowledge has been low, with the request low, for
  // ACK_LATENCY clocks up to and including this one
  wire [4:0] ack_low_next = {1'b0, ack_low_q} + 5'd1;
  wire quiet_ok = !ack && !dfi_phyupd_req && (ack_low_next >= {1'b0, quiet_clocks});
  wire [CNT_W-1:0] count_inc = count_q + CNT_ONE;

  // Clocks since the last tracking request fell. The clear is registered,
  // because the fall comes late from the acknowledge, so the count holds
  // a stale value in the clock after a fall and reads as zero then. The
  // clear picks between the two compares last, off the front of the wide
  // compare.
  wire interval_ok = interval_clear_q ? (cfg_min_interval == {CNT_W{1'b0}}) :
                                        (interval_q >= cfg_min_interval);

  // ==========================================================================
  // Needs
  // ==========================================================================
  wire alarm_edge = mon_retrain_req && !alarm_q && seq_init_complete;
  wire alarm_take = alarm_edge && !retrain_running && !retrain_need_q && !esc_stop_q;
  wire escalate = alarm_take && (retrain_count_q >= cfg_retrain_limit);
  wire soft_retrain = reg_train_start && seq_init_complete;

  wire track_want = seq_init_complete && (update_need_q || (cfg_trk_en && track_diff));
  wire track_ok = track_want && interval_ok && !seq_gap_active && !verify_due_q;

  // A pending tracking or eye-scan request yields to a retrain
  wire yield = retrain_need_q && !type_retrain;

  // ==========================================================================
  // Window control
  // ==========================================================================
  reg [ST_W-1:0] state_d;
  reg [CNT_W-1:0] count_d;
  reg req_d;
  reg [1:0] type_d;
  reg backoff_d;
  reg grant;
  reg timeout;
  reg deadline;
  reg swap_d;

  always @(*) begin
    state_d   = state_q;
    count_d   = count_q;
    req_d     = dfi_phyupd_req;
    type_d    = dfi_phyupd_type;
    backoff_d = backoff_q;
    grant     = 1'b0;
    timeout   = 1'b0;
    deadline  = 1'b0;
    swap_d    = 1'b0;

    case (state_q)
      ST_IDLE: begin
        if (quiet_ok && (retrain_need_q || scan_need_q || track_ok)) begin
          state_d = ST_REQ;
          count_d = {CNT_W{1'b0}};
          req_d   = 1'b1;
          type_d  = retrain_need_q ? PK_UPD_RETRAIN : scan_need_q ? PK_UPD_SCAN : PK_UPD_TRACK;
        end
      end

      // Grant first, so it wins over a timeout in the same clock
      ST_REQ: begin
        if (ack) begin
          grant   = 1'b1;
          state_d = type_track ? ST_WIN : ST_RUN;
          count_d = {CNT_W{1'b0}};
        end else if (count_inc >= cfg_resp_timeout) begin
          timeout   = 1'b1;
          state_d   = ST_QUIET;
          count_d   = {CNT_W{1'b0}};
          req_d     = 1'b0;
          backoff_d = 1'b1;
        end else if (yield) begin
          state_d   = ST_QUIET;
          count_d   = {CNT_W{1'b0}};
          req_d     = 1'b0;
          backoff_d = 1'b0;
        end else begin
          count_d = count_inc;
        end
      end

      // Drain and swap. An acknowledge that falls early ends the window
      // like the deadline.
      ST_WIN: begin
        if (!ack || (!lanes_idle && (count_inc >= {8'd0, cfg_win_deadline}))) begin
          deadline  = 1'b1;
          state_d   = ST_QUIET;
          count_d   = {CNT_W{1'b0}};
          req_d     = 1'b0;
          backoff_d = 1'b1;
        end else if (lanes_idle) begin
          swap_d    = 1'b1;
          backoff_d = 1'b0;
          state_d   = ST_HOLD;
          count_d   = CNT_ONE;
        end else begin
          count_d = count_inc;
        end
      end

      ST_HOLD: begin
        if (hold_done) begin
          state_d = ST_QUIET;
          count_d = {CNT_W{1'b0}};
          req_d   = 1'b0;
        end else begin
          count_d = count_inc;
        end
      end

      ST_RUN: begin
        if (seq_retrain_done) begin
          state_d   = ST_QUIET;
          count_d   = {CNT_W{1'b0}};
          req_d     = 1'b0;
          backoff_d = 1'b0;
        end
      end

      // Quiet interval after every falling request
      ST_QUIET: begin
        if (quiet_ok) begin
          state_d = (backoff_q && !yield) ? ST_BACKOFF : ST_IDLE;
          count_d = {CNT_W{1'b0}};
        end
      end

      ST_BACKOFF: begin
        if (yield || (count_inc >= cfg_backoff)) begin
          state_d = ST_IDLE;
          count_d = {CNT_W{1'b0}};
        end else begin
          count_d = count_inc;
        end
      end

      default: begin
        state_d = ST_IDLE;
        count_d = {CNT_W{1'b0}};
        req_d   = 1'b0;
      end
    endcase
  end

  // The window's swap is the same as swap_d, written with the command of
  // this clock last because it comes late through the sequencer.
  wire swap_early = (state_q == ST_WIN) && ack && (aln_pin_busy == 18'd0);

  assign swap = swap_early && !iss_burst;

  // Release tail: the acknowledge still high from a grant, for at most
  // ACK_LATENCY clocks after the request falls
  wire tail_ok = tail_q && ack;
  wire stray = ack && !dfi_phyupd_req && !tail_ok;
  wire fall = dfi_phyupd_req && !req_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      count_q         <= {CNT_W{1'b0}};
      dfi_phyupd_req  <= 1'b0;
      dfi_phyupd_type <= PK_UPD_TRACK;
      backoff_q       <= 1'b0;
      since_fall_q    <= 4'd0;
      ack_low_q       <= 4'd0;
      tail_q          <= 1'b0;
      upd_retrain_go  <= 1'b0;
      upd_scan_go     <= 1'b0;
    end else begin
      state_q         <= state_d;
      count_q         <= count_d;
      dfi_phyupd_req  <= req_d;
      dfi_phyupd_type <= type_d;
      backoff_q       <= backoff_d;
      upd_retrain_go  <= grant && type_retrain;
      upd_scan_go     <= grant && !type_track && !type_retrain;

      if (ack || dfi_phyupd_req) begin
        ack_low_q <= 4'd0;
      end else if (ack_low_q != 4'hF) begin
        ack_low_q <= ack_low_q + 4'd1;
      end

      if (fall) begin
        since_fall_q <= 4'd0;
        tail_q       <= granted && ack;
      end else begin
        if (since_fall_q != 4'hF) since_fall_q <= since_fall_q + 4'd1;
        tail_q <= tail_ok && ((since_fall_q + LAT_ONE) < quiet_clocks);
      end
    end
  end

  // ==========================================================================
  // Update rate and verify
  // ==========================================================================
  // A swap makes a verify due until the end of the first refresh gap that
  // starts after it, and no tracking request is raised meanwhile. Only a gap
  // opened by a REF that kept the bus rules counts, because the tracker
  // verifies in no other.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q       <= {CNT_W{1'b0}};
      interval_clear_q <= 1'b0;
      update_need_q    <= 1'b0;
      verify_due_q     <= 1'b0;
      verify_armed_q   <= 1'b0;
    end else begin
      interval_clear_q <= fall && type_track;
      if (interval_clear_q) begin
        interval_q <= CNT_ONE;
      end else if (interval_q != {CNT_W{1'b1}}) begin
        interval_q <= interval_q + CNT_ONE;
      end

      if (reg_update_req) begin
        update_need_q <= 1'b1;
      end else if (swap_d) begin
        update_need_q <= 1'b0;
      end

      if (train_load) begin
        verify_due_q   <= 1'b0;
        verify_armed_q <= 1'b0;
      end else if (swap_d) begin
        verify_due_q   <= cfg_trk_en;
        verify_armed_q <= 1'b0;
      end else if (verify_due_q && !verify_armed_q) begin
        verify_armed_q <= seq_gap_start;
      end else if (verify_armed_q && !seq_gap_active) begin
        verify_due_q   <= 1'b0;
        verify_armed_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Retrain, eye scan and escalation
  // ==========================================================================
  wire retrain_end = retrain_running && seq_retrain_done;
  wire grant_retrain = grant && type_retrain;

  // The all-clear is ignored while a retrain or eye scan runs, up to and
  // including the clock in which it completes. The monitor sees no traffic
  // over that time, and its quiet count restarts only in the next clock.
  wire count_clear = mon_all_clear && (state_q != ST_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_q         <= 1'b0;
      retrain_need_q  <= 1'b0;
      scan_need_q     <= 1'b0;
      alarm_cause_q   <= 1'b0;
      run_counted_q   <= 1'b0;
      retrain_count_q <= 4'd0;
      esc_stop_q      <= 1'b0;
    end else begin
      alarm_q <= mon_retrain_req;

      if (grant_retrain) begin
        retrain_need_q <= 1'b0;
        alarm_cause_q  <= 1'b0;
        run_counted_q  <= alarm_cause_q;
      end else begin
        if ((alarm_take && !escalate) || soft_retrain) retrain_need_q <= 1'b1;
        if (alarm_take && !escalate) alarm_cause_q <= 1'b1;
      end

      if (grant && !type_track && !type_retrain) begin
        scan_need_q <= 1'b0;
      end else if (reg_eye_start && seq_init_complete) begin
        scan_need_q <= 1'b1;
      end

      // Count cleared after one alarm-free window of traffic
      if (count_clear) begin
        retrain_count_q <= 4'd0;
        esc_stop_q      <= 1'b0;
      end else begin
        if (retrain_end && run_counted_q && (retrain_count_q != 4'hF)) begin
          retrain_count_q <= retrain_count_q + 4'd1;
        end
        if (escalate) esc_stop_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign upd_bus_own       = granted || ack;
  assign upd_trk_hold      = dfi_phyupd_req && type_track;
  assign upd_window_active = granted;

  // The unused event bits are tied off, not registered, so every register
  // of the netlist has a partner in the equivalence check.
  localparam integer EV_USED = EV_SWAP + 1;

  reg [EV_USED-1:0] evt_q;

  assign upd_evt = {{(8 - EV_USED) {1'b0}}, evt_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_retrain_state <= 2'd0;
      evt_q             <= {EV_USED{1'b0}};
    end else begin
      if (esc_stop_q) begin
        upd_retrain_state <= 2'd3;
      end else if (retrain_running) begin
        upd_retrain_state <= 2'd2;
      end else if (retrain_need_q) begin
        upd_retrain_state <= 2'd1;
      end else begin
        upd_retrain_state <= 2'd0;
      end

      evt_q[EV_TIMEOUT]  <= timeout;
      evt_q[EV_DEADLINE] <= deadline;
      evt_q[EV_STRAY]    <= stray;
      evt_q[EV_ESCALATE] <= escalate;
      evt_q[EV_SWAP]     <= swap_d;
    end
  end

endmodule
