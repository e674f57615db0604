// ============================================================================
// pk_aln_gate_prop.sv : formal wrapper of the gate delay line
// ============================================================================

module pk_aln_gate_prop #(
    parameter int GATE_MAX  = 5,
    parameter int RL_MIN    = 4,
    parameter int RL_MAX    = 7,
    parameter int WL_MAX    = 3,
    parameter int WCRCL_MAX = 3
) (
    input logic       clk,
    input logic       rst_n,
    input logic       dram_cmd_valid,
    input logic [2:0] dram_cmd_op,
    input logic [4:0] cfg_rl,
    input logic [3:0] cfg_wl,
    input logic [3:0] cfg_wcrcl,
    input logic [5:0] upd_gate
);

`include "pk_defs.vh"

  // Longest depth of either kind at these settings, and so the longest
  // remaining time of a frame in flight
  localparam int DEPTH_MAX = (GATE_MAX > WL_MAX + WCRCL_MAX + GATE_MAX - RL_MIN) ?
                             GATE_MAX : WL_MAX + WCRCL_MAX + GATE_MAX - RL_MIN;
  localparam int SLOTS = DEPTH_MAX + 1;

  logic       aln_rx_valid;
  logic [1:0] aln_rx_tag;
  logic       aln_tag_err;
  logic       rd_pending;
  logic       wcrc_pending;

  pk_aln_gate u_dut (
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

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init = 1'b1;
  logic run_q = 1'b0;

  always_ff @(posedge clk) begin
    init  <= 1'b0;
    run_q <= rst_n;
  end

  // The gate delay and the latencies are cut to small ranges to keep the
  // proof short. Larger values run only in simulation.
  always_comb begin
    if (init) assume (!rst_n);
    assume (upd_gate <= GATE_MAX);
    assume (cfg_rl >= RL_MIN && cfg_rl <= RL_MAX);
    assume (cfg_wl >= 1 && cfg_wl <= WL_MAX);
    assume (cfg_wcrcl >= 1 && cfg_wcrcl <= WCRCL_MAX);
  end

  // The DRAM port is a register that reset clears, so no command reaches it
  // in the first clock after reset. The command path's proof asserts this
  // as a_port_reset.
  always_comb begin
    if (!run_q) assume (!dram_cmd_valid);
  end

  // ==========================================================================
  // Reference frames
  // ==========================================================================
  // One line of slots per kind. Slot k holds a frame that leaves k clocks
  // from now.
  logic [SLOTS-1:0] ref_rd_q;
  logic [SLOTS-1:0] ref_rd_train_q;
  logic [SLOTS-1:0] ref_wcrc_q;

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

  // Nominal depths from the settings of the previous clock, at least one
  int rd_nominal;
  int wcrc_nominal;
  int wcrc_sum;
  assign rd_nominal   = (gate_q == 0) ? 1 : int'(gate_q);
  assign wcrc_sum     = int'(wl_q) + int'(wcrcl_q) + int'(gate_q) - int'(rl_q);
  assign wcrc_nominal = (wcrc_sum < 1) ? 1 : wcrc_sum;

  // Youngest frame of each kind, -1 with none in flight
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
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (k + 1 < SLOTS) begin
          ref_rd_q[k]       <= ref_rd_q[k+1];
          ref_rd_train_q[k] <= ref_rd_train_q[k+1];
          ref_wcrc_q[k]     <= ref_wcrc_q[k+1];
        end else begin
          ref_rd_q[k]       <= 1'b0;
          ref_rd_train_q[k] <= 1'b0;
          ref_wcrc_q[k]     <= 1'b0;
        end
        if (port_rd && rd_leave == k + 1) begin
          ref_rd_q[k]       <= 1'b1;
          ref_rd_train_q[k] <= dram_cmd_op == PK_OP_RDTR;
        end
        if (port_wr && wcrc_leave == k + 1) ref_wcrc_q[k] <= 1'b1;
      end
    end
  end

  wire       ref_valid = ref_rd_q[0] || ref_wcrc_q[0];
  wire [1:0] ref_tag = !ref_rd_q[0] ? (ref_wcrc_q[0] ? PK_TAG_WCRC : PK_TAG_NONE) :
                       ref_rd_train_q[0] ? PK_TAG_TRAIN : PK_TAG_DATA;
  wire       ref_err = ref_rd_q[0] && ref_wcrc_q[0];

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Every command framed once, at its clock, and nothing else
      a_frame_clock : assert (aln_rx_valid == ref_valid);

      // Frames of one kind in issue order, with their own tag
      a_frame_order : assert (aln_rx_tag == ref_tag);

      // A write CRC meeting a read rides on the read as an error
      a_collision : assert (aln_tag_err == ref_err);

      a_rd_pending : assert (rd_pending == (ref_rd_q != '0));
      a_wcrc_pending : assert (wcrc_pending == (ref_wcrc_q != '0));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_collision : cover (aln_rx_valid && aln_tag_err && aln_rx_tag == PK_TAG_TRAIN);
      c_pushed : cover (port_rd && rd_youngest >= rd_nominal);
    end
  end

endmodule
