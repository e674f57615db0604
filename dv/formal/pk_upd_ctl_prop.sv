// ============================================================================
// pk_upd_ctl_prop.sv : formal wrapper of the update handshake
// ============================================================================

module pk_upd_ctl_prop #(
    // 0: any controller. 1: a prompt controller and idle lanes, for progress.
    parameter bit PROMPT = 1'b0,

    parameter int RESP_TIMEOUT  = 6,
    parameter int WIN_DEADLINE  = 4,
    parameter int ACK_LATENCY   = 2,
    parameter int BACKOFF       = 3,
    parameter int MIN_INTERVAL  = 2,
    parameter int RETRAIN_LIMIT = 2,
    parameter int SETTLE_MAX    = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        dfi_phyupd_ack,
    input logic        seq_init_complete,
    input logic        seq_retrain_done,
    input logic        seq_gap_start,
    input logic        seq_gap_active,
    input logic [17:0] aln_pin_busy,
    input logic        seq_iss_valid,
    input logic [ 2:0] seq_iss_op,
    input logic        mon_retrain_req,
    input logic        mon_all_clear,
    input logic        reg_update_req,
    input logic        reg_train_start,
    input logic        reg_eye_start,
    input logic        track_diff,
    input logic        train_load
);

`include "pk_defs.vh"

  localparam int CNT_W = 5;
  localparam logic [CNT_W-1:0] CNT_TOP = '1;

  // A zero in these fields acts as one
  localparam int RESP_CLOCKS = (RESP_TIMEOUT == 0) ? 1 : RESP_TIMEOUT;
  localparam int DEADLINE_CLOCKS = (WIN_DEADLINE == 0) ? 1 : WIN_DEADLINE;
  localparam int ACK_CLOCKS = (ACK_LATENCY == 0) ? 1 : ACK_LATENCY;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Latencies take any value at the start and hold it. A later TIMING or
  // TRACK write is left to the simulation copy, which also checks the
  // register ranges below as a_settings_range. SETTLE_MAX keeps the proof
  // short.
  logic [3:0] cfg_settle;
  logic [3:0] cfg_cmd_delay;
  logic [4:0] cfg_rl;
  logic [3:0] cfg_wl;
  logic       cfg_trk_en;

  always_ff @(posedge clk) begin
    cfg_settle    <= cfg_settle;
    cfg_cmd_delay <= cfg_cmd_delay;
    cfg_rl        <= cfg_rl;
    cfg_wl        <= cfg_wl;
    cfg_trk_en    <= cfg_trk_en;
  end

  always_comb begin
    assume (cfg_settle <= SETTLE_MAX);
    assume (cfg_cmd_delay >= 1 && cfg_cmd_delay <= 8);
    assume (cfg_rl >= 4 && cfg_rl <= 16);
    assume (cfg_wl >= 1 && cfg_wl <= 8);
  end

  // Hold after the swap, max(2, SETTLE + 1 - CMD_DELAY - min(RL, WL))
  int pin_min;
  int hold;
  assign pin_min = int'(cfg_cmd_delay) + ((cfg_rl < 5'(cfg_wl)) ? int'(cfg_rl) : int'(cfg_wl));
  assign hold = (int'(cfg_settle) + 1 - pin_min > 2) ? int'(cfg_settle) + 1 - pin_min : 2;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic       dfi_phyupd_req;
  logic [1:0] dfi_phyupd_type;
  logic       swap;
  logic       upd_bus_own;
  logic       upd_retrain_go;
  logic       upd_scan_go;
  logic       upd_trk_hold;
  logic       upd_window_active;
  logic [1:0] upd_retrain_state;
  logic [7:0] upd_evt;

  pk_upd_ctl u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dfi_phyupd_req    (dfi_phyupd_req),
      .dfi_phyupd_type   (dfi_phyupd_type),
      .dfi_phyupd_ack    (dfi_phyupd_ack),
      .cfg_settle        (cfg_settle),
      .cfg_cmd_delay     (cfg_cmd_delay),
      .cfg_rl            (cfg_rl),
      .cfg_wl            (cfg_wl),
      .cfg_resp_timeout  (16'(RESP_TIMEOUT)),
      .cfg_win_deadline  (8'(WIN_DEADLINE)),
      .cfg_ack_latency   (4'(ACK_LATENCY)),
      .cfg_backoff       (16'(BACKOFF)),
      .cfg_min_interval  (16'(MIN_INTERVAL)),
      .cfg_retrain_limit (4'(RETRAIN_LIMIT)),
      .cfg_trk_en        (cfg_trk_en),
      .seq_init_complete (seq_init_complete),
      .seq_retrain_done  (seq_retrain_done),
      .seq_gap_start     (seq_gap_start),
      .seq_gap_active    (seq_gap_active),
      .aln_pin_busy      (aln_pin_busy),
      .seq_iss_valid     (seq_iss_valid),
      .seq_iss_op        (seq_iss_op),
      .mon_retrain_req   (mon_retrain_req),
      .mon_all_clear     (mon_all_clear),
      .reg_update_req    (reg_update_req),
      .reg_train_start   (reg_train_start),
      .reg_eye_start     (reg_eye_start),
      .track_diff        (track_diff),
      .train_load        (train_load),
      .swap              (swap),
      .upd_bus_own       (upd_bus_own),
      .upd_retrain_go    (upd_retrain_go),
      .upd_scan_go       (upd_scan_go),
      .upd_trk_hold      (upd_trk_hold),
      .upd_window_active (upd_window_active),
      .upd_retrain_state (upd_retrain_state),
      .upd_evt           (upd_evt)
  );

  // ==========================================================================
  // Handshake as seen on the ports
  // ==========================================================================
  wire req = dfi_phyupd_req;
  wire ack = dfi_phyupd_ack;
  wire grant = req && ack;
  wire track = dfi_phyupd_type == PK_UPD_TRACK;
  wire iss_burst = seq_iss_valid && (seq_iss_op == PK_OP_RD || seq_iss_op == PK_OP_RDTR ||
                                     seq_iss_op == PK_OP_WR || seq_iss_op == PK_OP_WRTR);

  logic init = 1'b1;
  logic             req_q;
  logic             ack_q;
  logic [1:0]       type_q;
  logic             granted_q;
  logic             swapped_q;
  logic [CNT_W-1:0] quiet_q;
  logic [CNT_W-1:0] wait_q;
  logic [CNT_W-1:0] since_rise_q;
  logic [CNT_W-1:0] since_grant_q;
  logic [CNT_W-1:0] since_swap_q;
  logic [CNT_W-1:0] since_fall_q;
  logic             done_q;
  logic             backoff_due_q;
  logic [1:0]       fallen_type_q;

  always_ff @(posedge clk) init <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q         <= 1'b0;
      ack_q         <= 1'b0;
      type_q        <= 2'd0;
      granted_q     <= 1'b0;
      swapped_q     <= 1'b0;
      quiet_q       <= '0;
      wait_q        <= '0;
      since_rise_q  <= '0;
      since_grant_q <= '0;
      since_swap_q  <= '0;
      since_fall_q  <= '0;
      done_q        <= 1'b0;
      backoff_due_q <= 1'b0;
      fallen_type_q <= 2'd0;
    end else begin
      done_q <= seq_retrain_done;
      req_q  <= req;
      ack_q  <= ack;
      type_q <= dfi_phyupd_type;

      if (!req) begin
        granted_q <= 1'b0;
        swapped_q <= 1'b0;
      end else begin
        if (ack) granted_q <= 1'b1;
        if (swap) swapped_q <= 1'b1;
      end

      if (!req && !ack) begin
        if (quiet_q != CNT_TOP) quiet_q <= quiet_q + 1'b1;
      end else begin
        quiet_q <= '0;
      end

      if (!req) wait_q <= '0;
      else if (!granted_q && !ack && wait_q != CNT_TOP) wait_q <= wait_q + 1'b1;

      if (!req) since_rise_q <= '0;
      else if (since_rise_q != CNT_TOP) since_rise_q <= since_rise_q + 1'b1;

      if (!req || !granted_q) since_grant_q <= '0;
      else if (since_grant_q != CNT_TOP) since_grant_q <= since_grant_q + 1'b1;
      if (req && !granted_q && ack) since_grant_q <= CNT_W'(1);

      if (swap) since_swap_q <= CNT_W'(1);
      else if (since_swap_q != CNT_TOP && since_swap_q != '0) since_swap_q <= since_swap_q + 1'b1;

      if (req) since_fall_q <= '0;
      else if (since_fall_q != CNT_TOP) since_fall_q <= since_fall_q + 1'b1;

      // A timeout or a deadline owes BACKOFF clocks after the quiet interval
      if (!req && req_q) begin
        backoff_due_q <= upd_evt[0] || upd_evt[1];
        fallen_type_q <= type_q;
      end
    end
  end

  wire rise = req && !req_q;
  wire fall = !req && req_q;

  // ==========================================================================
  // Retrain count
  // ==========================================================================
  // A retrain or eye scan runs from the clock after its grant while its
  // request is high. Its end adds one to the count if an alarm caused it.
  wire running = req && granted_q && !track;
  wire counted_end = seq_retrain_done && u_dut.run_counted_q &&
                     dfi_phyupd_type == PK_UPD_RETRAIN;

  logic [3:0] count_q;
  logic [3:0] count_next_q;
  logic       stop_q;
  logic       running_q;
  logic       all_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= 4'd0;
      count_next_q <= 4'd0;
      stop_q       <= 1'b0;
      running_q    <= 1'b0;
      all_clear_q  <= 1'b0;
    end else begin
      count_q      <= u_dut.retrain_count_q;
      count_next_q <= (counted_end && u_dut.retrain_count_q != 4'hF) ?
                      u_dut.retrain_count_q + 4'd1 : u_dut.retrain_count_q;
      stop_q       <= u_dut.esc_stop_q;
      running_q    <= running;
      all_clear_q  <= mon_all_clear;
    end
  end

  wire count_cleared = (u_dut.retrain_count_q < count_q) || (stop_q && !u_dut.esc_stop_q);

  // A retrain cuts short the backoff of a tracking or eye-scan request
  wire backoff_cut = dfi_phyupd_type == PK_UPD_RETRAIN && fallen_type_q != PK_UPD_RETRAIN;

  // ==========================================================================
  // Environment
  // ==========================================================================
  always_comb begin
    if (init) assume (!rst_n);
  end

  // Progress is shown for a controller that answers within ACK_LATENCY,
  // holds the acknowledge to the end of the window and drops it within
  // ACK_LATENCY after, on idle lanes with no retrain or eye scan asked.
  generate
    if (PROMPT) begin : g_prompt
      always_comb begin
        if (rst_n) begin
          if (req && !granted_q && since_rise_q >= CNT_W'(ACK_CLOCKS)) assume (ack);
          if (req && granted_q) assume (ack);
          if (!req && !(ack_q && since_fall_q < CNT_W'(ACK_CLOCKS))) assume (!ack);
          assume (aln_pin_busy == 18'd0);
          assume (!iss_burst);
          assume (!mon_retrain_req);
          assume (!reg_train_start);
          assume (!reg_eye_start);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n && !init) begin
      a_type_stable : assert (!(req && req_q) || dfi_phyupd_type == type_q);

      // H1: a request rises only after ACK_LATENCY clocks of low acknowledge
      // with the request low
      a_quiet : assert (!rise || quiet_q >= CNT_W'(ACK_CLOCKS));

      // H4: after a timeout or a deadline the next request waits BACKOFF
      // clocks more
      a_backoff : assert (!(rise && backoff_due_q && !backoff_cut) ||
                          since_fall_q >= CNT_W'(ACK_CLOCKS + BACKOFF));

      // A swap happens only in a granted tracking window, with every lane
      // idle, no burst command in its clock and the acknowledge still high
      a_swap_window : assert (!swap || (req && track && granted_q && ack));
      a_swap_idle : assert (!swap || (aln_pin_busy == 18'd0 && !iss_burst));
      a_swap_once : assert (!(swap && swapped_q));

      // Every request ends. Without a grant it lasts at most RESP_TIMEOUT
      // clocks, and a timeout is flagged.
      a_response_bound : assert (!(req && !granted_q) || wait_q < CNT_W'(RESP_CLOCKS));
      a_timeout_event : assert (upd_evt[0] == (fall && !granted_q &&
                                               wait_q == CNT_W'(RESP_CLOCKS)));

      // A granted tracking window swaps within WIN_DEADLINE clocks and holds
      // the request H clocks after the swap, or ends without a swap, flagged
      a_window_bound : assert (!(req && track && granted_q && !swapped_q) ||
                               since_grant_q <= CNT_W'(DEADLINE_CLOCKS));
      a_hold : assert (!(req && swapped_q) || since_swap_q <= CNT_W'(hold));
      a_hold_end : assert (!(fall && swapped_q) || since_swap_q == CNT_W'(hold + 1));
      a_deadline_event : assert (upd_evt[1] == (fall && granted_q && track && !swapped_q));
      a_swap_event : assert (upd_evt[4] == (since_swap_q == CNT_W'(1)));

      // A granted retrain or eye scan ends only after the job is done
      a_run_end : assert (!(fall && granted_q && !track) || done_q);

      // H5: the slice owns the bus through the window and the acknowledge
      a_bus_own : assert (!(ack || (req && granted_q)) || upd_bus_own);

      // The all-clear never clears the count while a retrain or eye scan
      // runs, and nothing else clears it
      a_count_kept : assert (!running_q || (u_dut.retrain_count_q == count_next_q &&
                                            !(stop_q && !u_dut.esc_stop_q)));
      a_count_clear : assert (!count_cleared || (all_clear_q && !running_q &&
                                                 u_dut.retrain_count_q == 4'd0 &&
                                                 !u_dut.esc_stop_q));
    end
  end

  generate
    if (PROMPT) begin : g_progress
      always_comb begin
        if (rst_n && !init) begin
          // Granted and swapped within ACK_LATENCY + 1 clocks of the rise,
          // so the whole window lasts at most ACK_LATENCY + H + 2 clocks
          a_progress : assert (!(req && track && !swapped_q) ||
                               since_rise_q <= CNT_W'(ACK_CLOCKS + 1));
          a_no_timeout : assert (!upd_evt[0] && !upd_evt[1]);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reachability
  // ==========================================================================
  generate
    if (PROMPT) begin : g_cover_prompt
      always_comb begin
        if (rst_n && !init) begin
          // The progress bound is reached, so it is tight
          c_slowest_swap : cover (swap && since_rise_q == CNT_W'(ACK_CLOCKS + 1));
        end
      end
    end else begin : g_cover
      always_comb begin
        if (rst_n && !init) begin
          c_swap : cover (swap && cfg_settle == 4'd8 && cfg_cmd_delay == 4'd1 && cfg_wl == 4'd6);
          c_timeout : cover (upd_evt[0]);
          c_deadline : cover (upd_evt[1]);
          c_retrain_end : cover (fall && granted_q && dfi_phyupd_type == PK_UPD_RETRAIN);
          c_quick_request : cover (rise && quiet_q == CNT_W'(ACK_CLOCKS));
          c_backoff : cover (rise && backoff_due_q && !backoff_cut);
          c_backoff_cut : cover (rise && backoff_due_q && backoff_cut);
          c_count_kept : cover (running_q && all_clear_q && count_q != 4'd0);
        end
      end
    end
  endgenerate

endmodule
