// ============================================================================
// pk_reg_irq.v : interrupts, rule violations and status words
// ============================================================================

module pk_reg_irq (
    input wire clk,
    input wire rst_n,

    // Register file
    input wire [10:0] irq_enable,
    input wire [10:0] irq_clr,
    input wire [ 4:0] proto_clr,
    input wire [ 3:0] cfg_cmd_delay,
    input wire [ 3:0] cfg_wl,

    // Interrupt and status words
    output wire        irq,
    output reg  [10:0] irq_status_q,
    output reg  [ 4:0] proto_q,
    output wire [31:0] status_word,
    output wire [31:0] latency_word,

    // Events
    input wire [7:0] seq_proto_evt,
    input wire       seq_done_evt,
    input wire       seq_dead_evt,
    input wire       aln_tag_err,
    input wire       cod_wq_err,
    input wire [7:0] upd_evt,
    input wire       mon_alarm_evt,
    input wire       dft_clamp_evt,
    input wire       dft_limit_evt,
    input wire       dft_rollback_evt,
    input wire       eye_done,

    // Status
    input wire       seq_init_complete,
    input wire       seq_train_active,
    input wire [3:0] seq_step,
    input wire       upd_window_active,
    input wire [1:0] upd_retrain_state,
    input wire [5:0] upd_gate,
    input wire       eye_busy
);

  `include "pk_defs.vh"
  `include "pk_reg_map.vh"

  // Interrupt causes
  localparam integer IRQ_TRAIN_DONE = 0;
  localparam integer IRQ_DEAD_LANE = 1;
  localparam integer IRQ_PROTO = 2;
  localparam integer IRQ_UPD_TIMEOUT = 3;
  localparam integer IRQ_UPD_DEADLINE = 4;
  localparam integer IRQ_CLAMP = 5;
  localparam integer IRQ_LIMIT = 6;
  localparam integer IRQ_ALARM = 7;
  localparam integer IRQ_ESCALATION = 8;
  localparam integer IRQ_EYE_DONE = 9;
  localparam integer IRQ_ROLLBACK = 10;

  // Update controller events
  localparam integer UEVT_TIMEOUT = 0;
  localparam integer UEVT_DEADLINE = 1;
  localparam integer UEVT_ACK_NO_REQ = 2;
  localparam integer UEVT_ESCALATION = 3;

  // The DFI input register adds one clock to the command path
  localparam [31:0] WR_PATH = PK_LAT_WR_AFE;
  localparam [31:0] RDOUT_LAT = PK_LAT_RDOUT + 1;

  // ==========================================================================
  // Interrupts and rule violations
  // ==========================================================================
  wire [PK_PROTO_W-1:0] proto_evt = {
    upd_evt[UEVT_ACK_NO_REQ],
    aln_tag_err,
    seq_proto_evt[2] | cod_wq_err,
    seq_proto_evt[1],
    seq_proto_evt[0]
  };

  // Bits 3 and up of the sequencer's event bus are reserved
  wire unused_proto = |seq_proto_evt[7:3];

  wire [PK_IRQ_W-1:0] irq_evt;
  assign irq_evt[IRQ_TRAIN_DONE]   = seq_done_evt;
  assign irq_evt[IRQ_DEAD_LANE]    = seq_dead_evt;
  assign irq_evt[IRQ_PROTO]        = |proto_evt;
  assign irq_evt[IRQ_UPD_TIMEOUT]  = upd_evt[UEVT_TIMEOUT];
  assign irq_evt[IRQ_UPD_DEADLINE] = upd_evt[UEVT_DEADLINE];
  assign irq_evt[IRQ_CLAMP]        = dft_clamp_evt;
  assign irq_evt[IRQ_LIMIT]        = dft_limit_evt;
  assign irq_evt[IRQ_ALARM]        = mon_alarm_evt;
  assign irq_evt[IRQ_ESCALATION]   = upd_evt[UEVT_ESCALATION];
  assign irq_evt[IRQ_EYE_DONE]     = eye_done;
  assign irq_evt[IRQ_ROLLBACK]     = dft_rollback_evt;

  reg irq_q;

  // An event in the clock of its clearing write leaves the bit set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {PK_IRQ_W{1'b0}};
      proto_q      <= {PK_PROTO_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clr) | irq_evt;
      proto_q      <= (proto_q & ~proto_clr) | proto_evt;
      irq_q        <= |(irq_status_q & irq_enable);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Published latencies
  // ==========================================================================
  // TIMING refuses a sum below the write path, so the difference is never
  // negative
  wire [3:0] wrlat_sum = cfg_cmd_delay + cfg_wl;
  wire [3:0] wrlat = wrlat_sum - WR_PATH[3:0];
  wire [6:0] rdlat = {3'd0, cfg_cmd_delay} + {1'b0, upd_gate} + RDOUT_LAT[6:0];

  // LATENCY keeps its reset value of zero until dfi_init_complete rises,
  // because GATE and tRDLAT mean nothing before training or a restore.
  assign latency_word = seq_init_complete ? {9'd0, rdlat, 2'd0, upd_gate, 4'd0, wrlat} : 32'd0;

  // ==========================================================================
  // Status
  // ==========================================================================
  assign status_word = {
    20'd0,
    eye_busy,
    upd_retrain_state,
    upd_window_active,
    seq_step,
    2'd0,
    seq_train_active,
    seq_init_complete
  };

endmodule
