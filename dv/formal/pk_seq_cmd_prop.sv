// ============================================================================
// pk_seq_cmd_prop.sv : formal wrapper of the command path
// ============================================================================

module pk_seq_cmd_prop #(
    parameter int TREFI_MAX = 6
) (
    input logic clk,
    input logic rst_n,

    input logic        dfi_cmd_valid,
    input logic [ 2:0] dfi_cmd_op,
    input logic [31:0] dfi_cmd_addr,
    input logic        dfi_rddata_en,
    input logic        dfi_wrdata_en,

    input logic [ 3:0] cfg_wl,
    input logic [15:0] cfg_trfc,
    input logic [ 3:0] cfg_ack_latency,

    input logic slice_own,
    input logic ref_en,

    input logic        pat_cmd_valid,
    input logic [ 2:0] pat_cmd_op,
    input logic [31:0] pat_cmd_addr,
    input logic        mrw_valid,
    input logic [31:0] mrw_addr,
    input logic        eng_valid,
    input logic [ 2:0] eng_op,
    input logic [31:0] eng_addr
);

`include "pk_defs.vh"

  localparam int DELAY_MAX = 8;
  localparam int GAP_W = 4;

  // Settings take any value at the start and hold it. Software may write
  // TIMING and REFRESH at any time, so a change while commands run is left
  // to the simulation copy of these properties.
  logic [ 3:0] cfg_cmd_delay;
  logic [15:0] cfg_trefi;

  always_ff @(posedge clk) begin
    cfg_cmd_delay <= cfg_cmd_delay;
    cfg_trefi     <= cfg_trefi;
  end

  logic        pat_cmd_ready;
  logic        mrw_ready;
  logic        eng_ready;
  logic        iss_valid;
  logic [ 2:0] iss_op;
  logic        ctrl_cmd;
  logic        dram_cmd_valid;
  logic [ 2:0] dram_cmd_op;
  logic [31:0] dram_cmd_addr;
  logic        txpat_req;
  logic        ref_due;
  logic        ref_trfc_done;
  logic        hand_ok;
  logic        hand_ref;
  logic        init_ok;
  logic        init_ref;
  logic        evt_rddata;
  logic        evt_wrdata;

  pk_seq_cmd u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dfi_cmd_valid  (dfi_cmd_valid),
      .dfi_cmd_op     (dfi_cmd_op),
      .dfi_cmd_addr   (dfi_cmd_addr),
      .dfi_rddata_en  (dfi_rddata_en),
      .dfi_wrdata_en  (dfi_wrdata_en),
      .cfg_cmd_delay  (cfg_cmd_delay),
      .cfg_wl         (cfg_wl),
      .cfg_trefi      (cfg_trefi),
      .cfg_trfc       (cfg_trfc),
      .cfg_ack_latency(cfg_ack_latency),
      .slice_own      (slice_own),
      .ref_en         (ref_en),
      .pat_cmd_valid  (pat_cmd_valid),
      .pat_cmd_op     (pat_cmd_op),
      .pat_cmd_addr   (pat_cmd_addr),
      .pat_cmd_ready  (pat_cmd_ready),
      .mrw_valid      (mrw_valid),
      .mrw_addr       (mrw_addr),
      .mrw_ready      (mrw_ready),
      .eng_valid      (eng_valid),
      .eng_op         (eng_op),
      .eng_addr       (eng_addr),
      .eng_ready      (eng_ready),
      .iss_valid      (iss_valid),
      .iss_op         (iss_op),
      .ctrl_cmd       (ctrl_cmd),
      .dram_cmd_valid (dram_cmd_valid),
      .dram_cmd_op    (dram_cmd_op),
      .dram_cmd_addr  (dram_cmd_addr),
      .txpat_req      (txpat_req),
      .ref_due        (ref_due),
      .ref_trfc_done  (ref_trfc_done),
      .hand_ok        (hand_ok),
      .hand_ref       (hand_ref),
      .init_ok        (init_ok),
      .init_ref       (init_ref),
      .evt_rddata     (evt_rddata),
      .evt_wrdata     (evt_wrdata)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init = 1'b1;
  logic run_q = 1'b0;

  always_ff @(posedge clk) begin
    init  <= 1'b0;
    run_q <= rst_n;
  end

  // CMD_DELAY keeps the register's range, which the simulation copy checks
  // as a_settings_range. tREFI is cut to TREFI_MAX to keep the proof short.
  always_comb begin
    if (init) assume (!rst_n);
    assume (cfg_cmd_delay >= 1 && cfg_cmd_delay <= DELAY_MAX);
    assume (cfg_trefi >= 1 && cfg_trefi <= TREFI_MAX);
  end

  // ==========================================================================
  // Expected head
  // ==========================================================================
  wire ctrl_live = dfi_cmd_valid && dfi_cmd_op != PK_OP_NOP && dfi_cmd_op != 3'd7;
  wire ref_wanted = ref_due && ref_en && slice_own;
  wire any_ready = pat_cmd_ready || mrw_ready || eng_ready;
  wire slice_ref = iss_valid && !ctrl_cmd && !any_ready;

  logic [2:0] owners;
  assign owners = 3'(ctrl_cmd) + 3'(pat_cmd_ready) + 3'(mrw_ready) + 3'(eng_ready);

  // Address of the command taken, where it has a source
  logic        addr_known;
  logic [31:0] addr_taken;

  always_comb begin
    addr_known = 1'b1;
    addr_taken = '0;
    if (ctrl_cmd) addr_taken = dfi_cmd_addr;
    else if (pat_cmd_ready) addr_taken = pat_cmd_addr;
    else if (mrw_ready) addr_taken = mrw_addr;
    else if (eng_ready) addr_taken = eng_addr;
    else addr_known = 1'b0;
  end

  // ==========================================================================
  // Reference command delay
  // ==========================================================================
  // Entry k holds the head of k + 1 clocks ago.
  logic [DELAY_MAX-1:0]     line_valid_q;
  logic [DELAY_MAX-1:0]     line_known_q;
  logic [DELAY_MAX*3-1:0]   line_op_q;
  logic [DELAY_MAX*32-1:0]  line_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      line_known_q <= '0;
      line_op_q    <= '0;
      line_addr_q  <= '0;
    end else begin
      line_valid_q <= {line_valid_q[DELAY_MAX-2:0], iss_valid};
      line_known_q <= {line_known_q[DELAY_MAX-2:0], iss_valid && addr_known};
      line_op_q    <= {line_op_q[(DELAY_MAX-1)*3-1:0], iss_op};
      line_addr_q  <= {line_addr_q[(DELAY_MAX-1)*32-1:0], addr_taken};
    end
  end

  wire [2:0] delay_index = 3'(cfg_cmd_delay - 4'd1);
  wire        due_valid = line_valid_q[delay_index];
  wire        due_known = line_known_q[delay_index];
  wire [ 2:0] due_op = line_op_q[delay_index*3+:3];
  wire [31:0] due_addr = line_addr_q[delay_index*32+:32];

  // Clocks since the last REF taken, or since reset
  logic [GAP_W-1:0] since_ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_ref_q <= '0;
    end else if (iss_valid && iss_op == PK_OP_REF) begin
      since_ref_q <= GAP_W'(1);
    end else if (since_ref_q != '1) begin
      since_ref_q <= since_ref_q + GAP_W'(1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Every command taken reaches the port exactly CMD_DELAY clocks later,
      // unchanged, and the port carries nothing else
      a_delay_valid : assert (dram_cmd_valid == due_valid);
      a_delay_op : assert (!due_valid || dram_cmd_op == due_op);
      a_delay_addr : assert (!due_known || dram_cmd_addr == due_addr);

      // The controller's command always wins the head
      a_ctrl_taken : assert (ctrl_cmd == ctrl_live);
      a_ctrl_wins : assert (!ctrl_live || (iss_valid && iss_op == dfi_cmd_op && !any_ready));

      // One owner's command a clock
      a_one_owner : assert (owners <= 3'd1);
      a_slice_owns : assert (!iss_valid || ctrl_cmd || slice_own);

      // Ready only in the clock the command is taken, and then issued as given
      a_pat_taken : assert (!pat_cmd_ready || (pat_cmd_valid && iss_valid && iss_op == pat_cmd_op));
      a_mrw_taken : assert (!mrw_ready || (mrw_valid && iss_valid && iss_op == PK_OP_MRW));
      a_eng_taken : assert (!eng_ready || (eng_valid && iss_valid && iss_op == eng_op));

      // Priority below the controller: slice REF, pattern MRW, sequencer MRW,
      // owner, and a free head is never left unused
      a_ref_first : assert (!slice_ref || (iss_op == PK_OP_REF && ref_wanted));
      a_ref_taken : assert (!(ref_wanted && !ctrl_live) || slice_ref);
      a_pat_order : assert (pat_cmd_ready == (pat_cmd_valid && slice_own && !ctrl_live &&
                                              !ref_wanted));
      a_mrw_order : assert (mrw_ready == (mrw_valid && slice_own && !ctrl_live && !ref_wanted &&
                                          !pat_cmd_valid));
      a_eng_order : assert (eng_ready == (eng_valid && slice_own && !ctrl_live && !ref_wanted &&
                                          !pat_cmd_valid && !mrw_valid));

      // A REF is due tREFI clocks after the last one from any source
      a_ref_due : assert (ref_due == (since_ref_q >= cfg_trefi));

      // The port is quiet in the first clock after reset, as the gate
      // delay line's proof assumes
      a_port_reset : assert (run_q || !dram_cmd_valid);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_longest : cover (cfg_cmd_delay == 4'd8 && dram_cmd_valid && dram_cmd_op == PK_OP_MRW);
      c_ctrl_over_owner : cover (ctrl_cmd && eng_valid && slice_own);
      c_ref_over_pattern : cover (slice_ref && pat_cmd_valid);
    end
  end

endmodule
