// ============================================================================
// pk_aln_gate_prop_sva.sv : gate delay line frame order assertions
// ============================================================================

module pk_aln_gate_prop_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       dram_cmd_valid,
    input logic [2:0] dram_cmd_op,
    input logic [4:0] cfg_rl,
    input logic [3:0] cfg_wl,
    input logic [3:0] cfg_wcrcl,
    input logic [5:0] upd_gate,
    input logic       aln_rx_valid,
    input logic [1:0] aln_rx_tag,
    input logic       aln_tag_err,
    input logic       rd_pending,
    input logic       wcrc_pending
);

`include "pk_defs.vh"

  // Longest depth the setting fields can express (WL 15, WCRCL 15, GATE 63)
  localparam int SLOTS = 15 + 15 + 63 + 1;

  // ==========================================================================
  // Reference frames
  // ==========================================================================
  // One line of slots per kind. Slot k holds a frame that leaves k clocks
  // from now.
  logic [SLOTS-1:0] ref_rd_q;
  logic [SLOTS-1:0] ref_rd_train_q;
  logic [SLOTS-1:0] ref_wcrc_q;
  logic             run_q;

  logic [4:0] rl_q;
  logic [3:0] wl_q;
  logic [3:0] wcrcl_q;
  logic [5:0] gate_q;

  always_ff @(posedge clk) begin
    rl_q    <= cfg_rl;
    wl_q    <= cfg_wl;
    wcrcl_q <= cfg_wcrcl;
    gate_q  <= upd_gate;
  end

  wire port_rd = dram_cmd_valid && (dram_cmd_op == PK_OP_RD || dram_cmd_op == PK_OP_RDTR);
  wire port_wr = dram_cmd_valid && dram_cmd_op == PK_OP_WR;

  int rd_nominal;
  int wcrc_nominal;
  int wcrc_sum;
  assign rd_nominal   = (gate_q == 0) ? 1 : int'(gate_q);
  assign wcrc_sum     = int'(wl_q) + int'(wcrcl_q) + int'(gate_q) - int'(rl_q);
  assign wcrc_nominal = (wcrc_sum < 1) ? 1 : wcrc_sum;

  int rd_youngest;
  int wcrc_youngest;
  always_comb begin
    rd_youngest   = -1;
    wcrc_youngest = -1;
    for (int k = 0; k < SLOTS; k++) begin
      if (ref_rd_q[k]) rd_youngest = k;
      if (ref_wcrc_q[k]) wcrc_youngest = k;
    end
  end

  int rd_leave;
  int wcrc_leave;
  assign rd_leave   = (rd_nominal > rd_youngest) ? rd_nominal : rd_youngest + 1;
  assign wcrc_leave = (wcrc_nominal > wcrc_youngest) ? wcrc_nominal : wcrc_youngest + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rd_q       <= '0;
      ref_rd_train_q <= '0;
      ref_wcrc_q     <= '0;
      run_q          <= 1'b0;
    end else begin
      run_q          <= 1'b1;
      ref_rd_q       <= ref_rd_q >> 1;
      ref_rd_train_q <= ref_rd_train_q >> 1;
      ref_wcrc_q     <= ref_wcrc_q >> 1;
      if (port_rd) begin
        ref_rd_q[rd_leave-1]       <= 1'b1;
        ref_rd_train_q[rd_leave-1] <= dram_cmd_op == PK_OP_RDTR;
      end
      if (port_wr) ref_wcrc_q[wcrc_leave-1] <= 1'b1;
    end
  end

  wire       ref_valid = ref_rd_q[0] || ref_wcrc_q[0];
  wire       ref_err = ref_rd_q[0] && ref_wcrc_q[0];
  wire [1:0] ref_tag = !ref_rd_q[0] ? (ref_wcrc_q[0] ? PK_TAG_WCRC : PK_TAG_NONE) :
                       ref_rd_train_q[0] ? PK_TAG_TRAIN : PK_TAG_DATA;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The port register is cleared by reset, so the line never sees a command
  // whose previous clock was in reset.
  a_port_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !run_q |-> !dram_cmd_valid);

  // ==========================================================================
  // Frames
  // ==========================================================================
  // Every command framed once, at its clock, and nothing else
  a_frame_clock :
  assert property (@(posedge clk) disable iff (!rst_n) ref_valid |-> aln_rx_valid);

  a_frame_clock_only :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_valid |-> ref_valid);

  // Frames of one kind in issue order, with their own tag
  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_valid |-> aln_rx_tag == ref_tag);

  // A write CRC meeting a read rides on the read as an error
  a_collision :
  assert property (@(posedge clk) disable iff (!rst_n) ref_err |-> aln_tag_err);

  a_collision_only :
  assert property (@(posedge clk) disable iff (!rst_n) aln_tag_err |-> ref_err);

  a_rd_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pending == (ref_rd_q != '0));

  a_wcrc_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wcrc_pending == (ref_wcrc_q != '0));

endmodule

bind pk_aln_gate pk_aln_gate_prop_sva u_pk_aln_gate_prop_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .dram_cmd_valid (dram_cmd_valid),
    .dram_cmd_op    (dram_cmd_op),
    .cfg_rl         (cfg_rl),
    .cfg_wl         (cfg_wl),
    .cfg_wcrcl      (cfg_wcrcl),
    .upd_gate       (upd_gate),
    .aln_rx_valid   (aln_rx_valid),
    .aln_rx_tag     (aln_rx_tag),
    .aln_tag_err    (aln_tag_err),
    .rd_pending     (rd_pending),
    .wcrc_pending   (wcrc_pending)
);
