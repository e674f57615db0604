// ============================================================================
// pk_upd_ctl_prop_sva.sv : update handshake outcome and bound assertions
// ============================================================================

module pk_upd_ctl_prop_sva (
    input logic clk,
    input logic rst_n,

    input logic        dfi_phyupd_req,
    input logic [ 1:0] dfi_phyupd_type,
    input logic        dfi_phyupd_ack,

    input logic [ 3:0] cfg_settle,
    input logic [ 3:0] cfg_cmd_delay,
    input logic [ 4:0] cfg_rl,
    input logic [ 3:0] cfg_wl,
    input logic [15:0] cfg_resp_timeout,
    input logic [ 7:0] cfg_win_deadline,
    input logic [ 3:0] cfg_ack_latency,
    input logic [15:0] cfg_backoff,

    input logic        seq_retrain_done,
    input logic        mon_all_clear,
    input logic [17:0] aln_pin_busy,
    input logic        seq_iss_valid,
    input logic [ 2:0] seq_iss_op,
    input logic        mon_retrain_req,
    input logic        reg_train_start,
    input logic        reg_eye_start,

    input logic       swap,
    input logic       upd_bus_own,
    input logic [7:0] upd_evt,

    input logic [3:0] retrain_count_q,
    input logic       run_counted_q,
    input logic       esc_stop_q
);

`include "pk_defs.vh"

  // ==========================================================================
  // Limits from the settings
  // ==========================================================================
  // A zero in a count field acts as one.
  int ack_latency;
  int resp_timeout;
  int win_deadline;
  int pin_min;
  int hold;

  assign ack_latency  = (cfg_ack_latency == 0) ? 1 : int'(cfg_ack_latency);
  assign resp_timeout = (cfg_resp_timeout == 0) ? 1 : int'(cfg_resp_timeout);
  assign win_deadline = (cfg_win_deadline == 0) ? 1 : int'(cfg_win_deadline);
  assign pin_min = int'(cfg_cmd_delay) + ((cfg_rl < 5'(cfg_wl)) ? int'(cfg_rl) : int'(cfg_wl));
  assign hold = (int'(cfg_settle) + 1 - pin_min > 2) ? int'(cfg_settle) + 1 - pin_min : 2;

  // ==========================================================================
  // Handshake as seen on the ports
  // ==========================================================================
  wire req = dfi_phyupd_req;
  wire ack = dfi_phyupd_ack;
  wire track = dfi_phyupd_type == PK_UPD_TRACK;
  wire iss_burst = seq_iss_valid && (seq_iss_op == PK_OP_RD || seq_iss_op == PK_OP_RDTR ||
                                     seq_iss_op == PK_OP_WR || seq_iss_op == PK_OP_WRTR);
  wire lanes_idle = aln_pin_busy == 18'd0 && !iss_burst;
  wire retrain_cause = mon_retrain_req || reg_train_start || reg_eye_start;

  logic       req_q;
  logic [1:0] type_q;
  logic       backoff_due_q;
  logic [1:0] fallen_type_q;
  logic       granted_q;
  logic       swapped_q;
  logic       prompt_q;
  logic       cause_q;
  int         quiet_q;
  int         wait_q;
  int         since_rise_q;
  int         since_grant_q;
  int         since_swap_q;
  int         since_fall_q;

  wire rise = req && !req_q;
  wire fall = !req && req_q;

  // A retrain cuts short the backoff of a tracking or eye-scan request
  wire backoff_cut = dfi_phyupd_type == PK_UPD_RETRAIN && fallen_type_q != PK_UPD_RETRAIN;

  // Prompt answer in this clock: the acknowledge is up once ACK_LATENCY
  // clocks have passed, stays up through the window, lanes are idle and
  // nothing asks for a retrain or eye scan
  wire prompt_now = (granted_q || since_rise_q < ack_latency || ack) && (!granted_q || ack) &&
                    lanes_idle && !retrain_cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q         <= 1'b0;
      type_q        <= 2'd0;
      backoff_due_q <= 1'b0;
      fallen_type_q <= 2'd0;
      since_fall_q  <= 0;
      granted_q     <= 1'b0;
      swapped_q     <= 1'b0;
      prompt_q      <= 1'b0;
      cause_q       <= 1'b0;
      quiet_q       <= 0;
      wait_q        <= 0;
      since_rise_q  <= 0;
      since_grant_q <= 0;
      since_swap_q  <= 0;
    end else begin
      req_q   <= req;
      type_q  <= dfi_phyupd_type;
      cause_q <= retrain_cause;

      if (!req) begin
        granted_q <= 1'b0;
        swapped_q <= 1'b0;
      end else begin
        if (ack) granted_q <= 1'b1;
        if (swap) swapped_q <= 1'b1;
      end

      if (rise) prompt_q <= prompt_now && !cause_q;
      else prompt_q <= prompt_q && prompt_now;

      quiet_q <= (!req && !ack) ? quiet_q + 1 : 0;

      if (!req) wait_q <= 0;
      else if (!granted_q && !ack) wait_q <= wait_q + 1;

      since_rise_q <= req ? since_rise_q + 1 : 0;

      if (req && !granted_q && ack) since_grant_q <= 1;
      else if (req && granted_q) since_grant_q <= since_grant_q + 1;
      else since_grant_q <= 0;

      if (swap) since_swap_q <= 1;
      else if (since_swap_q != 0) since_swap_q <= since_swap_q + 1;

      since_fall_q <= req ? 0 : since_fall_q + 1;

      // A timeout or a deadline owes BACKOFF clocks after the quiet interval
      if (fall) begin
        backoff_due_q <= upd_evt[0] || upd_evt[1];
        fallen_type_q <= type_q;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  a_type_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req && req_q |-> $stable(dfi_phyupd_type));

  // H1: a request rises only after ACK_LATENCY clocks of low acknowledge
  // with the request low
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rise |-> quiet_q >= ack_latency);

  // H4: after a timeout or a deadline the next request waits BACKOFF clocks
  // more
  a_backoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      rise && backoff_due_q && !backoff_cut |-> since_fall_q >= ack_latency + int'(cfg_backoff));

  // Every request ends. Without a grant it lasts at most RESP_TIMEOUT
  // clocks, and a timeout is flagged.
  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req && !granted_q |-> wait_q < resp_timeout);

  a_timeout_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_evt[0] == (fall && !granted_q && wait_q == resp_timeout));

  // A granted retrain or eye scan ends only after the job is done
  a_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      fall && granted_q && !track |-> $past(seq_retrain_done));

  // H5: the slice owns the bus through the window and the acknowledge
  a_bus_own :
  assert property (@(posedge clk) disable iff (!rst_n) ack || (req && granted_q) |-> upd_bus_own);

  // ==========================================================================
  // Tracking window
  // ==========================================================================
  // A swap happens only in a granted tracking window, with every lane idle,
  // no burst command in its clock and the acknowledge still high
  a_swap_window :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> req && track && granted_q && ack);

  a_swap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> lanes_idle);

  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !swapped_q);

  a_swap_event :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> upd_evt[4]);

  a_swap_event_only :
  assert property (@(posedge clk) disable iff (!rst_n) upd_evt[4] |-> $past(swap));

  // Swapped within WIN_DEADLINE clocks of the grant, then the request held
  // H clocks, or the window ends without a swap and is flagged
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      req && track && granted_q && !swapped_q |-> since_grant_q <= win_deadline);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req && swapped_q |-> since_swap_q <= hold);

  a_hold_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      fall && swapped_q |-> since_swap_q == hold + 1);

  a_deadline_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_evt[1] == (fall && granted_q && track && !swapped_q));

  // Progress: with a prompt controller and idle lanes the swap comes within
  // ACK_LATENCY + 1 clocks of the rise
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      req && track && !swapped_q && prompt_q && prompt_now && resp_timeout > ack_latency |->
      since_rise_q <= ack_latency + 1);

  // ==========================================================================
  // Retrain count
  // ==========================================================================
  // A retrain or eye scan runs from the clock after its grant while its
  // request is high. The all-clear never clears the count in a run, and
  // nothing else clears it.
  wire running = req && granted_q && !track;
  wire counted_end = seq_retrain_done && run_counted_q && dfi_phyupd_type == PK_UPD_RETRAIN;

  logic [3:0] count_next;

  assign count_next = (counted_end && retrain_count_q != 4'hF) ? retrain_count_q + 4'd1 :
                                                                 retrain_count_q;

  a_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |=> retrain_count_q == $past(count_next) && !$fell(esc_stop_q));

  a_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      retrain_count_q < $past(retrain_count_q) || $fell(esc_stop_q) |->
      $past(mon_all_clear && !running) && retrain_count_q == 4'd0 && !esc_stop_q);

  // ==========================================================================
  // Settings within the ranges that the proof assumes
  // ==========================================================================
  // The register unit refuses a TIMING write with a field out of range.
  a_settings_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_cmd_delay >= 4'd1 && cfg_cmd_delay <= 4'd8 && cfg_rl >= 5'd4 && cfg_rl <= 5'd16 &&
      cfg_wl >= 4'd1 && cfg_wl <= 4'd8);

endmodule

bind pk_upd_ctl pk_upd_ctl_prop_sva u_pk_upd_ctl_prop_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .dfi_phyupd_req   (dfi_phyupd_req),
    .dfi_phyupd_type  (dfi_phyupd_type),
    .dfi_phyupd_ack   (dfi_phyupd_ack),
    .cfg_settle       (cfg_settle),
    .cfg_cmd_delay    (cfg_cmd_delay),
    .cfg_rl           (cfg_rl),
    .cfg_wl           (cfg_wl),
    .cfg_resp_timeout (cfg_resp_timeout),
    .cfg_win_deadline (cfg_win_deadline),
    .cfg_ack_latency  (cfg_ack_latency),
    .cfg_backoff      (cfg_backoff),
    .seq_retrain_done (seq_retrain_done),
    .mon_all_clear    (mon_all_clear),
    .aln_pin_busy     (aln_pin_busy),
    .seq_iss_valid    (seq_iss_valid),
    .seq_iss_op       (seq_iss_op),
    .mon_retrain_req  (mon_retrain_req),
    .reg_train_start  (reg_train_start),
    .reg_eye_start    (reg_eye_start),
    .swap             (swap),
    .upd_bus_own      (upd_bus_own),
    .upd_evt          (upd_evt),
    .retrain_count_q  (retrain_count_q),
    .run_counted_q    (run_counted_q),
    .esc_stop_q       (esc_stop_q)
);
