// ============================================================================
// pk_seq_cmd.v : command arbitration, delay line and refresh timers
// ============================================================================

module pk_seq_cmd (
    input wire clk,
    input wire rst_n,

    // Controller
    input wire        dfi_cmd_valid,
    input wire [ 2:0] dfi_cmd_op,
    input wire [31:0] dfi_cmd_addr,
    input wire        dfi_rddata_en,
    input wire        dfi_wrdata_en,

    // Configuration
    input wire [ 3:0] cfg_cmd_delay,
    input wire [ 3:0] cfg_wl,
    input wire [15:0] cfg_trefi,
    input wire [15:0] cfg_trfc,
    input wire [ 3:0] cfg_ack_latency,

    // Ownership and refresh enable from the sequencer
    input wire slice_own,
    input wire ref_en,

    // Pattern-register MRW
    input  wire        pat_cmd_valid,
    input  wire [ 2:0] pat_cmd_op,
    input  wire [31:0] pat_cmd_addr,
    output wire        pat_cmd_ready,

    // Sequencer MRW
    input  wire        mrw_valid,
    input  wire [31:0] mrw_addr,
    output wire        mrw_ready,

    // Owner engine, already selected
    input  wire        eng_valid,
    input  wire [ 2:0] eng_op,
    input  wire [31:0] eng_addr,
    output wire        eng_ready,

    // Issue clock
    output wire       iss_valid,
    output wire [2:0] iss_op,
    output wire       ctrl_cmd,

    // DRAM port
    output reg        dram_cmd_valid,
    output reg [ 2:0] dram_cmd_op,
    output reg [31:0] dram_cmd_addr,

    // Write-training data request
    output reg txpat_req,

    // Refresh status
    output reg ref_due,
    output reg ref_trfc_done,

    // Hand-back of the bus, and a REF it relies on
    output wire hand_ok,
    output wire hand_ref,
    output wire init_ok,
    output wire init_ref,

    // Controller rule events, registered
    output reg evt_rddata,
    output reg evt_wrdata
);

  `include "pk_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer DELAY_MAX = 8;
  localparam integer LINE_LEN = DELAY_MAX - 1;
  localparam integer CMD_W = 1 + PK_OP_W + PK_ADDR_W;
  // Sized for a command delay of 8 and WL 15, so every tap is in range
  localparam integer TXPAT_LEN = 18;
  localparam integer WRLAT_LEN = 17;
  localparam integer TIMER_W = 16;
  localparam integer TAP_W = 5;

  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};
  localparam [TIMER_W-1:0] TIMER_ONE = {{(TIMER_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Head of the command path
  // ==========================================================================
  wire ctrl_op_live = (dfi_cmd_op != PK_OP_NOP) && (dfi_cmd_op != 3'd7);

  assign ctrl_cmd = dfi_cmd_valid && ctrl_op_live;
  wire slice_ref = ref_due && ref_en && slice_own && !ctrl_cmd;

  wire take_pat = pat_cmd_valid && slice_own && !ctrl_cmd && !slice_ref;
  wire take_mrw = mrw_valid && slice_own && !ctrl_cmd && !slice_ref && !pat_cmd_valid;
  wire take_eng = eng_valid && slice_own && !ctrl_cmd && !slice_ref && !pat_cmd_valid && !mrw_valid;

  assign pat_cmd_ready = take_pat;
  assign mrw_ready = take_mrw;
  assign eng_ready = take_eng;

  assign iss_valid = ctrl_cmd || slice_ref || take_pat || take_mrw || take_eng;

  assign iss_op = ctrl_cmd  ? dfi_cmd_op :
                  slice_ref ? PK_OP_REF :
                  take_pat  ? pat_cmd_op :
                  take_mrw  ? PK_OP_MRW :
                  take_eng  ? eng_op : PK_OP_NOP;

  wire [PK_ADDR_W-1:0] iss_addr = ctrl_cmd  ? dfi_cmd_addr :
                    slice_ref ? {PK_ADDR_W{1'b0}} :
                    take_pat  ? pat_cmd_addr :
                    take_mrw  ? mrw_addr :
                    take_eng  ? eng_addr : {PK_ADDR_W{1'b0}};

  // ==========================================================================
  // Command delay line
  // ==========================================================================
  // Entry k of the line holds the command issued k + 1 clocks ago. The
  // output register takes tap CMD_DELAY - 1, where tap 0 is the head itself.
  wire [3:0] delay_eff = (cfg_cmd_delay == 4'd0) ? 4'd1 :
                         (cfg_cmd_delay > DELAY_MAX[3:0]) ? DELAY_MAX[3:0] : cfg_cmd_delay;

  wire [CMD_W-1:0] head = {iss_valid, iss_op, iss_addr};

  reg [CMD_W*LINE_LEN-1:0] line_q;
  wire [CMD_W*DELAY_MAX-1:0] taps = {line_q, head};
  wire [2:0] tap_sel = delay_eff[2:0] - 3'd1;
  wire [CMD_W-1:0] tap = taps[tap_sel*CMD_W+:CMD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q         <= {CMD_W * LINE_LEN{1'b0}};
      dram_cmd_valid <= 1'b0;
      dram_cmd_op    <= PK_OP_NOP;
      dram_cmd_addr  <= {PK_ADDR_W{1'b0}};
    end else begin
      line_q         <= {line_q[CMD_W*(LINE_LEN-1)-1:0], head};
      dram_cmd_valid <= tap[CMD_W-1];
      dram_cmd_op    <= tap[PK_ADDR_W+:PK_OP_W];
      dram_cmd_addr  <= tap[PK_ADDR_W-1:0];
    end
  end

  // ==========================================================================
  // WRTR data request and controller write latency
  // ==========================================================================
  // Both lines hold flags of commands issued k + 1 clocks ago in bit k. The
  // WRTR request is registered, so its tap is one entry earlier. TIMING
  // refuses CMD_DELAY + WL below 5, so neither tap falls before the head.
  wire [     TAP_W-1:0] lat_sum = {1'b0, delay_eff} + {1'b0, cfg_wl};
  wire                  wrlat_zero = lat_sum == 5'd5;
  wire                  txpat_next = lat_sum == 5'd5;
  wire [     TAP_W-1:0] txpat_idx = lat_sum - 5'd6;
  wire [     TAP_W-1:0] wrlat_idx = lat_sum - 5'd6;

  wire                  iss_wrtr = iss_valid && (iss_op == PK_OP_WRTR);
  wire                  ctrl_wr = ctrl_cmd && (dfi_cmd_op == PK_OP_WR);
  wire                  ctrl_rd = ctrl_cmd && (dfi_cmd_op == PK_OP_RD);

  reg  [ TXPAT_LEN-1:0] wrtr_line_q;
  reg  [ WRLAT_LEN-1:0] wr_line_q;

  // Padded to the index range so that every tap reads a defined bit
  wire [(1<<TAP_W)-1:0] wrtr_taps = {{((1 << TAP_W) - TXPAT_LEN) {1'b0}}, wrtr_line_q};
  wire [(1<<TAP_W)-1:0] wr_taps = {{((1 << TAP_W) - WRLAT_LEN) {1'b0}}, wr_line_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrtr_line_q <= {TXPAT_LEN{1'b0}};
      wr_line_q   <= {WRLAT_LEN{1'b0}};
      txpat_req   <= 1'b0;
    end else begin
      txpat_req   <= txpat_next ? iss_wrtr : wrtr_taps[txpat_idx];
      wrtr_line_q <= {wrtr_line_q[TXPAT_LEN-2:0], iss_wrtr};
      wr_line_q   <= {wr_line_q[WRLAT_LEN-2:0], ctrl_wr};
    end
  end

  wire wrdata_expect = wrlat_zero ? ctrl_wr : wr_taps[wrlat_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_rddata <= 1'b0;
      evt_wrdata <= 1'b0;
    end else begin
      evt_rddata <= dfi_rddata_en != ctrl_rd;
      evt_wrdata <= dfi_wrdata_en != wrdata_expect;
    end
  end

  // ==========================================================================
  // Refresh timers
  // ==========================================================================
  // ref_due is high in every clock at least tREFI after the last REF issued
  // from any source, and ref_trfc_done once tRFC has passed since it. Both
  // compare the counts with the live REFRESH fields in the same clock, so a
  // REFRESH write takes effect at once, including a tREFI below the count
  // already reached.
  wire               iss_ref = iss_valid && (iss_op == PK_OP_REF);

  reg  [TIMER_W-1:0] since_ref_q;
  reg  [TIMER_W-1:0] since_own_q;

  wire [TIMER_W-1:0] since_ref_inc = (since_ref_q == TIMER_MAX) ? TIMER_MAX : since_ref_q + 1'b1;
  wire [TIMER_W-1:0] since_own_inc = (since_own_q == TIMER_MAX) ? TIMER_MAX : since_own_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_ref_q <= {TIMER_W{1'b0}};
      since_own_q <= TIMER_MAX;
    end else begin
      since_ref_q <= iss_ref ? TIMER_ONE : since_ref_inc;
      since_own_q <= slice_ref ? TIMER_ONE : since_own_inc;
    end
  end

  always @(*) begin
    ref_due       = since_ref_q >= cfg_trefi;
    ref_trfc_done = since_ref_q >= cfg_trfc;
  end

  wire               ref_need = ref_due && ref_trfc_done;

  // ==========================================================================
  // Hand-back thresholds
  // ==========================================================================
  // The limits are counted from the clock t in which the sequencer ends its
  // job, and from the head clock h of the last REF. The request falls in
  // t + 2 and dfi_init_complete rises in t + 1.
  //
  // The thresholds are registered in two stages from the live fields, and
  // the hand-back waits in the two clocks in which they lag a REFRESH or
  // PHYUPD write.
  reg  [TIMER_W-1:0] trefi_q;
  reg  [TIMER_W-1:0] trfc_q;
  reg  [        3:0] ack_q;
  reg                settled_q;

  wire [        3:0] ack_eff = (cfg_ack_latency == 4'd0) ? 4'd1 : cfg_ack_latency;

  wire               trefi_moved = cfg_trefi != trefi_q;
  wire               trfc_moved = cfg_trfc != trfc_q;
  wire               ack_moved = cfg_ack_latency != ack_q;
  wire               cfg_moved = trefi_moved || trfc_moved || ack_moved;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trefi_q   <= {TIMER_W{1'b0}};
      trfc_q    <= {TIMER_W{1'b0}};
      ack_q     <= 4'd0;
      settled_q <= 1'b0;
    end else begin
      trefi_q   <= cfg_trefi;
      trfc_q    <= cfg_trfc;
      ack_q     <= cfg_ack_latency;
      settled_q <= !cfg_moved;
    end
  end

  wire settled = settled_q && !cfg_moved;

  // ==========================================================================
  // Hand-back
  // ==========================================================================
  // A job ends once tRFC has passed since the slice's last REF while the
  // next REF is still far enough off. Where tREFI is too short for that, it
  // ends j clocks before a REF falls due, and the sequencer keeps the REF
  // enabled for those clocks. With no clock that meets both rules it ends
  // once tRFC has passed, within tRFC + 3 clocks of the last REF.
  pk_seq_hand #(
      .TIMER_W(TIMER_W),
      .MARGIN (4),
      .OFFSET (2)
  ) u_hand (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_trefi (cfg_trefi),
      .cfg_trfc  (cfg_trfc),
      .margin_add(ack_eff),
      .trefi_q   (trefi_q),
      .settled   (settled),
      .since_ref (since_ref_q),
      .since_own (since_own_q),
      .ref_need  (ref_need),
      .hand_ok   (hand_ok),
      .hand_ref  (hand_ref)
  );

  // Initialization leaves no acknowledge latency and is one clock sooner
  pk_seq_hand #(
      .TIMER_W(TIMER_W),
      .MARGIN (4),
      .OFFSET (1)
  ) u_init (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_trefi (cfg_trefi),
      .cfg_trfc  (cfg_trfc),
      .margin_add(4'd0),
      .trefi_q   (trefi_q),
      .settled   (settled),
      .since_ref (since_ref_q),
      .since_own (since_own_q),
      .ref_need  (ref_need),
      .hand_ok   (init_ok),
      .hand_ref  (init_ref)
  );

endmodule
