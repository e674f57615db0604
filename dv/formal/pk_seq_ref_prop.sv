// ============================================================================
// pk_seq_ref_prop.sv : formal wrapper of the sequencer's REF and hand-back rules
// ============================================================================

module pk_seq_ref_prop (
    input logic clk,
    input logic rst_n,

    // Controller
    input logic        dfi_cmd_valid,
    input logic [ 2:0] dfi_cmd_op,
    input logic [31:0] dfi_cmd_addr,
    input logic        dfi_rddata_en,
    input logic        dfi_wrdata_en,

    // Configuration
    input logic [ 3:0] cfg_cmd_delay,
    input logic [ 4:0] cfg_rl,
    input logic [ 3:0] cfg_wl,
    input logic [ 3:0] cfg_wcrcl,
    input logic [15:0] cfg_trefi,
    input logic [15:0] cfg_trfc,
    input logic [ 3:0] cfg_ack_latency,
    input logic [ 8:1] cfg_step_en,
    input logic [ 3:0] cfg_restart_step,
    input logic [ 3:0] cfg_retries,
    input logic        cfg_trk_en,

    // Requests
    input logic        reg_train_start,
    input logic        reg_restore_start,
    input logic        upd_bus_own,
    input logic        upd_retrain_go,
    input logic        upd_scan_go,

    // Command sources
    input logic        pat_cmd_valid,
    input logic [ 2:0] pat_cmd_op,
    input logic [31:0] pat_cmd_addr,
    input logic        thr_cmd_valid,
    input logic [ 2:0] thr_cmd_op,
    input logic [31:0] thr_cmd_addr,
    input logic        tim_cmd_valid,
    input logic [ 2:0] tim_cmd_op,
    input logic [31:0] tim_cmd_addr,
    input logic        eye_cmd_valid,
    input logic [ 2:0] eye_cmd_op,
    input logic [31:0] eye_cmd_addr,
    input logic        dft_cmd_valid,
    input logic [ 2:0] dft_cmd_op,
    input logic [31:0] dft_cmd_addr,

    // Engine completion
    input logic        thr_done,
    input logic [17:0] thr_pass,
    input logic        tim_done,
    input logic [17:0] tim_pass,
    input logic        eye_done,
    input logic        dft_gap_done,
    input logic [17:0] aln_busy
);

  `include "pk_defs.vh"

  localparam int AGE_W = 17;

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free. The settings take any value in any clock within
  // the ranges that the register unit lets through.
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
    assume (cfg_cmd_delay >= 4'd1 && cfg_cmd_delay <= 4'd8);
    assume (cfg_rl >= 5'd4 && cfg_rl <= 5'd16);
    assume (cfg_wl >= 4'd1 && cfg_wl <= 4'd8);
    assume (cfg_wcrcl >= 4'd1 && cfg_wcrcl <= 4'd8);
    assume (cfg_cmd_delay + cfg_wl >= 4'd5);
    assume (cfg_trefi != 16'd0);
    assume (cfg_trfc != 16'd0);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  `include "pk_seq_unit.svh"

  // ==========================================================================
  // Reference
  // ==========================================================================
  wire ctrl_cmd = dfi_cmd_valid && dfi_cmd_op != PK_OP_NOP && dfi_cmd_op != 3'd7;
  wire iss_ref = seq_iss_valid && seq_iss_op == PK_OP_REF;
  wire any_ready = pat_cmd_ready || thr_cmd_ready || tim_cmd_ready || eye_cmd_ready ||
      dft_cmd_ready || u_dut.mrw_ready;

  // The slice's own REF is the one of its refresh timer. An engine command
  // with the REF opcode, which no engine issues, counts as one from another
  // source.
  wire own_ref = iss_ref && !ctrl_cmd && !any_ready;
  wire other_ref = iss_ref && any_ready;
  // A grant that arrives, or waits for the job before it, keeps the slice's
  // REFs going
  wire grant = upd_retrain_go || upd_scan_go || u_dut.retrain_pend_q || u_dut.scan_pend_q;

  // Clocks since the last REF at the head from any source, counted from
  // reset, and since the slice's own last REF
  logic [AGE_W-1:0] ref_since_q;
  logic [AGE_W-1:0] own_since_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_since_q <= '0;
      own_since_q <= AGE_MAX;
    end else begin
      ref_since_q <= iss_ref ? AGE_W'(1) : ref_since_q + AGE_W'(ref_since_q != AGE_MAX);
      own_since_q <= own_ref ? AGE_W'(1) : own_since_q + AGE_W'(own_since_q != AGE_MAX);
    end
  end

  wire [AGE_W-1:0] ref_age = iss_ref ? '0 : ref_since_q;
  wire [AGE_W-1:0] own_age = own_ref ? '0 : own_since_q;

  // Settings, controller commands and grants of the two clocks before
  logic [ 1:0] run_q;
  logic [15:0] trefi_q[2];
  logic [15:0] trfc_q[2];
  logic [ 3:0] ack_q[2];
  logic [ 1:0] ctrl_q;
  logic [ 1:0] grant_q;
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
    grant_q         <= {grant_q[0], grant};
    other_q         <= {other_q[0], other_ref};
    retrain_done_q  <= seq_retrain_done;
    init_complete_q <= seq_init_complete;
  end

  wire [4:0] ack_eff = (cfg_ack_latency == 4'd0) ? 5'd1 : {1'b0, cfg_ack_latency};
  wire [AGE_W-1:0] trefi = {1'b0, cfg_trefi};
  wire [AGE_W-1:0] trfc = {1'b0, cfg_trfc};
  wire [AGE_W-1:0] hand_lead = AGE_W'(ack_eff) + AGE_W'(4);
  wire [AGE_W-1:0] init_lead = AGE_W'(4);

  // The request falls in the clock after seq_retrain_done, in which the job
  // ended two clocks back, and dfi_init_complete rises with
  // seq_init_complete, one clock after its job ended. The rules are checked
  // where REFRESH and PHYUPD held from the job's end, and no controller
  // command, engine REF or second grant came in that time, none of which
  // the slice can foresee.
  wire same_one = cfg_trefi == trefi_q[0] && cfg_trfc == trfc_q[0] &&
      cfg_ack_latency == ack_q[0];
  wire same_two = same_one && trefi_q[0] == trefi_q[1] && trfc_q[0] == trfc_q[1] &&
      ack_q[0] == ack_q[1];

  wire hand_back = rst_n && run_q >= 2'd2 && retrain_done_q && same_two && ctrl_q == 2'b00 &&
      !grant_q[0] && !grant && other_q == 2'b00;
  wire init_back = rst_n && run_q >= 2'd1 && seq_init_complete && !init_complete_q && same_one &&
      !ctrl_q[0] && !grant && !other_q[0];

  wire hand_fits = trefi >= trfc + hand_lead;
  wire init_fits = trefi >= trfc + init_lead;

  // The unit's timers saturate at 16 bits
  wire [15:0] ref_timer = ref_since_q > AGE_W'(16'hFFFF) ? 16'hFFFF : ref_since_q[15:0];
  wire [15:0] own_timer = own_since_q > AGE_W'(16'hFFFF) ? 16'hFFFF : own_since_q[15:0];

  // Job states, by the unit's own codes
  wire [3:0] state = u_dut.state_q;
  wire [2:0] job = u_dut.job_q;
  wire job_steps = job == 3'd1 || job == 3'd2 || job == 3'd3;
  wire job_scan = job == 3'd4;
  wire state_steps = state >= 4'd1 && state <= 4'd6 && state != 4'd5;

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // The command path's timers count from the REFs at the head, and the
      // sequencer's state matches its job. These also serve the induction.
      a_timer_ref : assert (u_dut.u_cmd.since_ref_q == ref_timer);
      a_timer_own : assert (u_dut.u_cmd.since_own_q == own_timer);
      a_job_state : assert ((state == 4'd0) == (job == 3'd0) && state <= 4'd8 &&
                            (!state_steps || job_steps) && (!(state >= 4'd7) || job_scan) &&
                            (state != 4'd5 || job_steps || job_scan) && job <= 3'd4);
      a_job_init : assert (!(job == 3'd2 || job == 3'd4) || seq_init_complete);
      a_train_init : assert (!(job == 3'd1 || job == 3'd3) || !seq_init_complete);
      a_pend_init : assert (!(u_dut.retrain_pend_q || u_dut.scan_pend_q) || seq_init_complete);

      // Slice REFs wait for tRFC and tREFI after the last REF from any source
      a_ref_trfc : assert (!own_ref || ref_since_q >= trfc);
      a_ref_trefi : assert (!own_ref || ref_since_q >= trefi);

      // While a job holds the bus, a REF goes out once both have passed,
      // unless the controller takes the clock
      a_ref_kept : assert (!(u_dut.job_active && !ctrl_cmd && ref_since_q >= trefi &&
                             ref_since_q >= trfc) || own_ref);

      // Request falls tRFC after the slice's last REF, with the next REF
      // ACK_LATENCY + 4 clocks off or more, or where no clock meets both,
      // within tRFC + 3 clocks of the last REF
      a_hand_trfc : assert (!hand_back || own_age >= trfc);
      a_hand_margin : assert (!(hand_back && hand_fits) || ref_age + hand_lead <= trefi);
      a_hand_late : assert (!(hand_back && !hand_fits) || ref_age <= trfc + AGE_W'(3));

      // dfi_init_complete rises on the same rules with a margin of 4
      a_init_trfc : assert (!init_back || own_age >= trfc);
      a_init_margin : assert (!(init_back && init_fits) || ref_age + init_lead <= trefi);
      a_init_late : assert (!(init_back && !init_fits) || ref_age <= trfc + AGE_W'(3));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_hand_fits : cover (hand_back && hand_fits && ref_age + hand_lead == trefi);
      c_hand_late : cover (hand_back && !hand_fits && ref_age == trfc + AGE_W'(3));
      c_hand_tail : cover (hand_back && hand_fits && ref_age == '0);
      c_init_fits : cover (init_back && init_fits && ref_age + init_lead == trefi);
      c_init_late : cover (init_back && !init_fits);
      c_ref_short : cover (own_ref && cfg_trefi < cfg_trfc && ref_since_q == trfc);
    end
  end

endmodule
