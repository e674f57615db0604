// ============================================================================
// pk_cover_chk.sv : cover points of the top-level test plan
// ============================================================================

// ============================================================================
// Update windows, retrain corner cases and escalation
// ============================================================================
module pk_cover_upd_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dfi_phyupd_req,
    input logic [1:0] dfi_phyupd_type,
    input logic       dfi_phyupd_ack,
    input logic       seq_init_complete,
    input logic       seq_gap_active,
    input logic       mon_retrain_req,
    input logic       upd_window_active,
    input logic [7:0] upd_evt
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int EV_TIMEOUT = 0;
  localparam int EV_DEADLINE = 1;
  localparam int EV_ESCALATE = 3;
  localparam int EV_SWAP = 4;

  // The type holds its value after the request falls, so it still names
  // the request in the clock of its event.
  wire tracking = dfi_phyupd_type == PK_UPD_TRACK;
  wire retrain = dfi_phyupd_type == PK_UPD_RETRAIN;
  wire crossing = mon_retrain_req && seq_init_complete;

  // Window outcomes
  c_win_swapped : cover property (upd_evt[EV_SWAP] && tracking);
  c_win_timeout : cover property (upd_evt[EV_TIMEOUT] && tracking);
  c_win_denied : cover property (upd_evt[EV_DEADLINE] && tracking && $past(!dfi_phyupd_ack));
  c_win_deadline : cover property (upd_evt[EV_DEADLINE] && tracking && $past(dfi_phyupd_ack));

  // Escalation stops the retrains
  c_escalation : cover property (upd_evt[EV_ESCALATE]);

  // Corner cases
  c_alarm_mid_update : cover property ($rose(crossing) && upd_window_active && tracking);
  c_update_refresh : cover property ($rose(seq_gap_active) && dfi_phyupd_req && tracking);
  c_retrain_in_denial :
  cover property ($rose(crossing) && dfi_phyupd_req && !upd_window_active && tracking);
  c_retrain_denied : cover property (upd_evt[EV_TIMEOUT] && retrain);

endmodule

bind pk_upd_ctl pk_cover_upd_chk u_pk_cover_upd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dfi_phyupd_req   (dfi_phyupd_req),
    .dfi_phyupd_type  (dfi_phyupd_type),
    .dfi_phyupd_ack   (dfi_phyupd_ack),
    .seq_init_complete(seq_init_complete),
    .seq_gap_active   (seq_gap_active),
    .mon_retrain_req  (mon_retrain_req),
    .upd_window_active(upd_window_active),
    .upd_evt          (upd_evt)
);

// ============================================================================
// Refresh gap kinds of the drift tracker
// ============================================================================
module pk_cover_gap_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       cfg_trk_en,
    input logic [1:0] kind_next
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire tracked = start && cfg_trk_en;

  c_gap_receive_upper : cover property (tracked && kind_next == 2'd0);
  c_gap_write_first : cover property (tracked && kind_next == 2'd1);
  c_gap_receive_lower : cover property (tracked && kind_next == 2'd2);
  c_gap_write_second : cover property (tracked && kind_next == 2'd3);

endmodule

bind pk_dft_gap pk_cover_gap_chk u_pk_cover_gap_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .cfg_trk_en(cfg_trk_en),
    .kind_next (kind_next)
);

// ============================================================================
// Retrain of the drift tracker
// ============================================================================
module pk_cover_hold_chk (
    input logic clk,
    input logic rst_n,
    input logic upd_retrain_go,
    input logic track_change,
    input logic active,
    input logic held_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_retrain_held : cover property (upd_retrain_go && held_q);

  // A TRACK field other than ENABLE changed with a gap in hand
  c_track_config_change : cover property (track_change && active);

endmodule

bind pk_dft pk_cover_hold_chk u_pk_cover_hold_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .upd_retrain_go(upd_retrain_go),
    .track_change  (track_in_q[22:0] != track_lane[22:0]),
    .active        (u_ctl.u_gap.active),
    .held_q        (u_ctl.u_gap.held_q)
);

// ============================================================================
// Probe clipping, range ends and rollback of one tracker lane
// ============================================================================
module pk_cover_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       decide,
    input logic       part_q,
    input logic [2:0] mode_q,
    input logic       held_q,
    input logic [1:0] par_q,
    input logic       rollback
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Probe modes and parameters as the lane numbers them
  localparam logic [2:0] MODE_EDGE_LO = 3'd3;
  localparam logic [2:0] MODE_EDGE_HI = 3'd4;
  localparam logic [1:0] PAR_THU = 2'd1;
  localparam logic [1:0] PAR_THL = 2'd2;

  wire decided = decide && part_q;
  wire threshold = par_q == PAR_THU || par_q == PAR_THL;

  // A side nearer its range end than the probe distance is not probed
  c_probe_clip : cover property (decided && (mode_q == MODE_EDGE_LO || mode_q == MODE_EDGE_HI));

  // A threshold driven to the end of its DAC range is flagged at the limit
  c_threshold_range_end : cover property (decided && held_q && threshold);

  c_rollback : cover property (rollback);

endmodule

bind pk_dft_lane pk_cover_lane_chk u_pk_cover_lane_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .decide  (decide),
    .part_q  (part_q),
    .mode_q  (mode_q),
    .held_q  (held_q),
    .par_q   (par_q),
    .rollback(rollback)
);

// ============================================================================
// Lane with both eyes closed
// ============================================================================
module pk_cover_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_dead_evt
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_lane_dead : cover property (seq_dead_evt);

endmodule

bind pk_seq pk_cover_seq_chk u_pk_cover_seq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .seq_dead_evt(seq_dead_evt)
);
