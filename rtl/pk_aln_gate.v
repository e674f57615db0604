// ============================================================================
// pk_aln_gate.v : read gate delay line with burst tags
// ============================================================================

module pk_aln_gate (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       dram_cmd_valid,
    input  wire [2:0] dram_cmd_op,
    input  wire [4:0] cfg_rl,
    input  wire [3:0] cfg_wl,
    input  wire [3:0] cfg_wcrcl,
    input  wire [5:0] upd_gate,
    output wire       aln_rx_valid,
    output wire [1:0] aln_rx_tag,
    output wire       aln_tag_err,
    output wire       rd_pending,
    output wire       wcrc_pending,
    output wire       rd_pos_hold,
    output wire       wcrc_pos_hold
);

  `include "pk_defs.vh"

  localparam integer RL_W = 5;
  localparam integer LAT_W = 4;
  localparam integer GW = PK_GATE_W;
  localparam integer TAG_W = 2;

  // Slot k holds the frame due k clocks from now. The deepest slot serves
  // the largest write CRC delay the latency fields can express.
  localparam integer SLOTS = 2 * ((1 << LAT_W) - 1) + (1 << GW) - 1;
  localparam integer SLOT_W = $clog2(SLOTS + 1);
  localparam integer SUM_W = 8;

  localparam [SLOT_W-1:0] SLOT_ONE = {{(SLOT_W - 1) {1'b0}}, 1'b1};
  localparam [GW-1:0] GATE_ONE = {{(GW - 1) {1'b0}}, 1'b1};

  // A tail above this puts the youngest frame's position clock, f - 5, two
  // or more clocks ahead
  localparam [SLOT_W-1:0] POS_TAIL = 7;

  // ==========================================================================
  // Insertion depths
  // ==========================================================================
  // Taken from the settings one clock before use. The command delay of at
  // least one clock hides this, so a changed gate applies to every command
  // issued after it. A depth below one clock is served at one clock.
  reg  [    GW-1:0] rd_slot_q;
  reg  [SLOT_W-1:0] wcrc_slot_q;

  wire [ SUM_W-1:0] wcrc_sum;

  assign wcrc_sum = {{(SUM_W - LAT_W) {1'b0}}, cfg_wl} + {{(SUM_W - LAT_W) {1'b0}}, cfg_wcrcl} +
                    {{(SUM_W - GW) {1'b0}}, upd_gate};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_q   <= {GW{1'b0}};
      wcrc_slot_q <= {SLOT_W{1'b0}};
    end else begin
      if (upd_gate == {GW{1'b0}}) begin
        rd_slot_q <= {GW{1'b0}};
      end else begin
        rd_slot_q <= upd_gate - GATE_ONE;
      end

      if (wcrc_sum > {{(SUM_W - RL_W) {1'b0}}, cfg_rl}) begin
        wcrc_slot_q <= wcrc_sum[SLOT_W-1:0] - {{(SLOT_W - RL_W) {1'b0}}, cfg_rl} - SLOT_ONE;
      end else begin
        wcrc_slot_q <= {SLOT_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Commands on the DRAM port
  // ==========================================================================
  wire port_rd = dram_cmd_valid && ((dram_cmd_op == PK_OP_RD) || (dram_cmd_op == PK_OP_RDTR));
  wire port_wr = dram_cmd_valid && (dram_cmd_op == PK_OP_WR);
  wire [TAG_W-1:0] rd_tag = (dram_cmd_op == PK_OP_RD) ? PK_TAG_DATA : PK_TAG_TRAIN;

  // ==========================================================================
  // Youngest frame of each kind
  // ==========================================================================
  // A tail counts down to the clock in which the youngest frame of its kind
  // leaves the line. A new frame goes no earlier than the slot after it, so
  // frames of one kind stay in order and never share a slot, even if a
  // latency setting changes with frames in flight.
  reg [SLOT_W-1:0] rd_tail_q;
  reg [SLOT_W-1:0] wcrc_tail_q;

  wire [SLOT_W-1:0] rd_tail_dec = (rd_tail_q == {SLOT_W{1'b0}}) ? rd_tail_q : rd_tail_q - SLOT_ONE;
  wire [SLOT_W-1:0] wcrc_tail_dec = (wcrc_tail_q == {SLOT_W{1'b0}}) ? wcrc_tail_q :
                                    wcrc_tail_q - SLOT_ONE;

  wire [SLOT_W-1:0] rd_slot_ext = {{(SLOT_W - GW) {1'b0}}, rd_slot_q};
  wire [SLOT_W-1:0] rd_slot = (rd_slot_ext > rd_tail_dec) ? rd_slot_ext : rd_tail_dec;
  wire [SLOT_W-1:0] wcrc_slot = (wcrc_slot_q > wcrc_tail_dec) ? wcrc_slot_q : wcrc_tail_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_tail_q   <= {SLOT_W{1'b0}};
      wcrc_tail_q <= {SLOT_W{1'b0}};
    end else begin
      rd_tail_q   <= port_rd ? rd_slot + SLOT_ONE : rd_tail_dec;
      wcrc_tail_q <= port_wr ? wcrc_slot + SLOT_ONE : wcrc_tail_dec;
    end
  end

  assign rd_pending    = (rd_tail_q != {SLOT_W{1'b0}});
  assign wcrc_pending  = (wcrc_tail_q != {SLOT_W{1'b0}});
  assign rd_pos_hold   = (rd_tail_q > POS_TAIL);
  assign wcrc_pos_hold = (wcrc_tail_q > POS_TAIL);

  // ==========================================================================
  // Time wheel
  // ==========================================================================
  // Every slot moves one step toward slot 0 each clock. A write CRC meeting
  // a read burst in one slot is framed as the read with the error flag set.
  // The slot decode uses registers only, so the port command enters late.
  reg     [SLOTS*TAG_W-1:0] tag_q;
  reg     [      SLOTS-2:0] err_q;
  reg     [SLOTS*TAG_W-1:0] tag_d;
  // The deepest slot's error bit is always zero and has no flop to load
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      SLOTS-1:0] err_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      SLOTS-1:0] err_line = {1'b0, err_q};

  reg     [      TAG_W-1:0] moved_tag;
  reg                       moved_err;
  reg                       rd_here;
  reg                       wr_here;
  integer                   slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot == SLOTS - 1) begin
        moved_tag = PK_TAG_NONE;
        moved_err = 1'b0;
      end else begin
        moved_tag = tag_q[(slot+1)*TAG_W+:TAG_W];
        moved_err = err_line[slot+1];
      end

      rd_here = port_rd && (rd_slot == slot[SLOT_W-1:0]);
      wr_here = port_wr && (wcrc_slot == slot[SLOT_W-1:0]);

      if (rd_here) begin
        tag_d[slot*TAG_W+:TAG_W] = rd_tag;
        err_d[slot]              = (moved_tag == PK_TAG_WCRC);
      end else if (wr_here && (moved_tag == PK_TAG_NONE)) begin
        tag_d[slot*TAG_W+:TAG_W] = PK_TAG_WCRC;
        err_d[slot]              = 1'b0;
      end else begin
        tag_d[slot*TAG_W+:TAG_W] = moved_tag;
        err_d[slot]              = moved_err || wr_here;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= {SLOTS * TAG_W{1'b0}};
      err_q <= {(SLOTS - 1) {1'b0}};
    end else begin
      tag_q <= tag_d;
      err_q <= err_d[SLOTS-2:0];
    end
  end

  assign aln_rx_valid = (tag_q[TAG_W-1:0] != PK_TAG_NONE);
  assign aln_rx_tag   = tag_q[TAG_W-1:0];
  assign aln_tag_err  = err_q[0];

endmodule
