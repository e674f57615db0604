// ============================================================================
// pk_seq_ref_prop_sva.sv : sequencer REF spacing and hand-back assertions
// ============================================================================

module pk_seq_ref_prop_sva (
    input logic clk,
    input logic rst_n,

    input logic        dfi_cmd_valid,
    input logic [ 2:0] dfi_cmd_op,
    input logic [15:0] cfg_trefi,
    input logic [15:0] cfg_trfc,
    input logic [ 3:0] cfg_ack_latency,
    input logic        upd_retrain_go,
    input logic        upd_scan_go,

    input logic        seq_iss_valid,
    input logic [ 2:0] seq_iss_op,
    input logic        pat_cmd_ready,
    input logic        thr_cmd_ready,
    input logic        tim_cmd_ready,
    input logic        eye_cmd_ready,
    input logic        dft_cmd_ready,
    input logic        mrw_ready,
    input logic        seq_init_complete,
    input logic        seq_retrain_done,

    input logic        job_active,
    input logic [ 3:0] state,
    input logic [ 2:0] job,
    input logic        retrain_pend,
    input logic        scan_pend,
    input logic [15:0] ref_timer,
    input logic [15:0] own_timer
);

`include "pk_defs.vh"

  localparam longint AGE_MAX = 64'h1_FFFF;

  // ==========================================================================
  // Reference
  // ==========================================================================
  wire ctrl_cmd = dfi_cmd_valid && dfi_cmd_op != PK_OP_NOP && dfi_cmd_op != 3'd7;
  wire iss_ref = seq_iss_valid && seq_iss_op == PK_OP_REF;
  wire any_ready = pat_cmd_ready || thr_cmd_ready || tim_cmd_ready || eye_cmd_ready ||
      dft_cmd_ready || mrw_ready;

  // The slice's own REF is the one of its refresh timer. An engine command
  // with the REF opcode counts as one from another source.
  wire own_ref = iss_ref && !ctrl_cmd && !any_ready;
  wire other_ref = iss_ref && any_ready;

  // A grant that arrives, or waits for the job before it
  wire grant = upd_retrain_go || upd_scan_go || retrain_pend || scan_pend;

  // Clocks since the last REF at the head from any source, counted from
  // reset, and since the slice's own last REF
  longint ref_since_q;
  longint own_since_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_since_q <= 0;
      own_since_q <= AGE_MAX;
    end else begin
      ref_since_q <= iss_ref ? 1 : (ref_since_q < AGE_MAX ? ref_since_q + 1 : AGE_MAX);
      own_since_q <= own_ref ? 1 : (own_since_q < AGE_MAX ? own_since_q + 1 : AGE_MAX);
    end
  end

  longint ref_age;
  longint own_age;
  longint trefi;
  longint trfc;
  longint ack_eff;
  longint hand_lead;
  longint init_lead;

  assign ref_age   = iss_ref ? 0 : ref_since_q;
  assign own_age   = own_ref ? 0 : own_since_q;
  assign trefi     = longint'(cfg_trefi);
  assign trfc      = longint'(cfg_trfc);
  assign ack_eff   = (cfg_ack_latency == 4'd0) ? 1 : longint'(cfg_ack_latency);
  assign hand_lead = ack_eff + 4;
  assign init_lead = 4;

  // Settings, controller commands and grants of the two clocks before
  logic [ 1:0] run_q;
  logic [15:0] trefi_q   [2];
  logic [15:0] trfc_q    [2];
  logic [ 3:0] ack_q     [2];
  logic [ 1:0] ctrl_q;
  logic        grant_q;
  logic [ 1:0] other_q;
  logic        retrain_done_q;
  logic        init_complete_q;

  always_ff @(posedge clk) begin
    run_q           <= !rst_n ? 2'd0 : run_q + 2'(run_q != 2'd3);
    trefi_q[0]      <= cfg_trefi;
    trefi_q[1]      <= trefi_q[0];
    trfc_q[0]       <= cfg_trfc;
    trfc_q[1]       <= trfc_q[0];
    ack_q[0]        <= cfg_ack_latency;
    ack_q[1]        <= ack_q[0];
    ctrl_q          <= {ctrl_q[0], ctrl_cmd};
    grant_q         <= grant;
    other_q         <= {other_q[0], other_ref};
    retrain_done_q  <= seq_retrain_done;
    init_complete_q <= seq_init_complete;
  end

  // The request falls in the clock after seq_retrain_done, and
  // dfi_init_complete rises with seq_init_complete. The rules are checked
  // where REFRESH and PHYUPD held from the job's end, and no controller
  // command, engine REF or second grant came in that time.
  wire same_one = cfg_trefi == trefi_q[0] && cfg_trfc == trfc_q[0] &&
      cfg_ack_latency == ack_q[0];
  wire same_two = same_one && trefi_q[0] == trefi_q[1] && trfc_q[0] == trfc_q[1] &&
      ack_q[0] == ack_q[1];

  wire hand_back = run_q >= 2'd2 && retrain_done_q && same_two && ctrl_q == 2'b00 &&
      !grant_q && !grant && other_q == 2'b00;
  wire init_back = run_q >= 2'd1 && seq_init_complete && !init_complete_q && same_one &&
      !ctrl_q[0] && !grant && !other_q[0];

  wire hand_fits = trefi >= trfc + hand_lead;
  wire init_fits = trefi >= trfc + init_lead;

  // The unit's timers saturate at 16 bits
  longint ref_expect;
  longint own_expect;

  assign ref_expect = ref_since_q > 64'hFFFF ? 64'hFFFF : ref_since_q;
  assign own_expect = own_since_q > 64'hFFFF ? 64'hFFFF : own_since_q;

  // ==========================================================================
  // Timers and job states
  // ==========================================================================
  a_timer_ref :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(ref_timer) == ref_expect);

  a_timer_own :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(own_timer) == own_expect);

  a_job_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == 4'd0) == (job == 3'd0) && state <= 4'd8 && job <= 3'd4 &&
      (!(state inside {4'd1, 4'd2, 4'd3, 4'd4, 4'd6}) || job inside {3'd1, 3'd2, 3'd3}) &&
      (!(state >= 4'd7) || job == 3'd4) && (state != 4'd5 || job != 3'd0));

  a_job_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      job == 3'd2 || job == 3'd4 |-> seq_init_complete);

  a_train_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      job == 3'd1 || job == 3'd3 |-> !seq_init_complete);

  a_pend_init :
  assert property (@(posedge clk) disable iff (!rst_n) retrain_pend || scan_pend |-> seq_init_complete);

  // ==========================================================================
  // REF spacing
  // ==========================================================================
  a_ref_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) own_ref |-> ref_since_q >= trfc);

  a_ref_trefi :
  assert property (@(posedge clk) disable iff (!rst_n) own_ref |-> ref_since_q >= trefi);

  a_ref_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active && !ctrl_cmd && ref_since_q >= trefi && ref_since_q >= trfc |-> own_ref);

  // ==========================================================================
  // Hand-back
  // ==========================================================================
  a_hand_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) hand_back |-> own_age >= trfc);

  a_hand_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_back && hand_fits |-> ref_age + hand_lead <= trefi);

  a_hand_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_back && !hand_fits |-> ref_age <= trfc + 3);

  a_init_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) init_back |-> own_age >= trfc);

  a_init_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_back && init_fits |-> ref_age + init_lead <= trefi);

  a_init_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_back && !init_fits |-> ref_age <= trfc + 3);

endmodule

bind pk_seq pk_seq_ref_prop_sva u_pk_seq_ref_prop_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .dfi_cmd_valid    (dfi_cmd_valid),
    .dfi_cmd_op       (dfi_cmd_op),
    .cfg_trefi        (cfg_trefi),
    .cfg_trfc         (cfg_trfc),
    .cfg_ack_latency  (cfg_ack_latency),
    .upd_retrain_go   (upd_retrain_go),
    .upd_scan_go      (upd_scan_go),
    .seq_iss_valid    (seq_iss_valid),
    .seq_iss_op       (seq_iss_op),
    .pat_cmd_ready    (pat_cmd_ready),
    .thr_cmd_ready    (thr_cmd_ready),
    .tim_cmd_ready    (tim_cmd_ready),
    .eye_cmd_ready    (eye_cmd_ready),
    .dft_cmd_ready    (dft_cmd_ready),
    .mrw_ready        (mrw_ready),
    .seq_init_complete(seq_init_complete),
    .seq_retrain_done (seq_retrain_done),
    .job_active       (job_active),
    .state            (state_q),
    .job              (job_q),
    .retrain_pend     (retrain_pend_q),
    .scan_pend        (scan_pend_q),
    .ref_timer        (u_cmd.since_ref_q),
    .own_timer        (u_cmd.since_own_q)
);
