// ============================================================================
// pk_seq_cmd_prop_sva.sv : command path delay and ownership assertions
// ============================================================================

module pk_seq_cmd_prop_sva (
    input logic clk,
    input logic rst_n,

    input logic        dfi_cmd_valid,
    input logic [ 2:0] dfi_cmd_op,
    input logic [31:0] dfi_cmd_addr,
    input logic [ 3:0] cfg_cmd_delay,
    input logic [15:0] cfg_trefi,
    input logic        slice_own,
    input logic        ref_en,

    input logic        pat_cmd_valid,
    input logic [ 2:0] pat_cmd_op,
    input logic [31:0] pat_cmd_addr,
    input logic        pat_cmd_ready,
    input logic        mrw_valid,
    input logic [31:0] mrw_addr,
    input logic        mrw_ready,
    input logic        eng_valid,
    input logic [ 2:0] eng_op,
    input logic [31:0] eng_addr,
    input logic        eng_ready,

    input logic        iss_valid,
    input logic [ 2:0] iss_op,
    input logic        ctrl_cmd,
    input logic        dram_cmd_valid,
    input logic [ 2:0] dram_cmd_op,
    input logic [31:0] dram_cmd_addr,
    input logic        ref_due
);

`include "pk_defs.vh"

  localparam int DELAY_MAX = 8;

  // ==========================================================================
  // Expected head
  // ==========================================================================
  wire ctrl_live = dfi_cmd_valid && dfi_cmd_op != PK_OP_NOP && dfi_cmd_op != 3'd7;
  wire ref_wanted = ref_due && ref_en && slice_own;
  wire any_ready = pat_cmd_ready || mrw_ready || eng_ready;
  wire slice_ref = iss_valid && !ctrl_cmd && !any_ready;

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
  // Settled clocks
  // ==========================================================================
  // The delay check starts once the line holds only commands taken after
  // reset at the present CMD_DELAY. A TIMING write restarts the count.
  int         settled_q;
  int         since_ref_q;
  logic [3:0] delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q   <= 0;
      since_ref_q <= 0;
      delay_q     <= cfg_cmd_delay;
    end else begin
      delay_q <= cfg_cmd_delay;
      if (cfg_cmd_delay != delay_q) settled_q <= 0;
      else if (settled_q < DELAY_MAX) settled_q <= settled_q + 1;

      if (iss_valid && iss_op == PK_OP_REF) since_ref_q <= 1;
      else if (since_ref_q < 32'hFFFF) since_ref_q <= since_ref_q + 1;
    end
  end

  // ==========================================================================
  // Command delay
  // ==========================================================================
  // Every command taken reaches the port exactly CMD_DELAY clocks later,
  // unchanged, and the port carries nothing else
  for (genvar d = 1; d <= DELAY_MAX; d++) begin : g_delay
    a_delay_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_cmd_delay == d && settled_q >= d |-> dram_cmd_valid == $past(iss_valid, d));

    a_delay_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_cmd_delay == d && settled_q >= d && dram_cmd_valid |-> dram_cmd_op == $past(iss_op, d));

    a_delay_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_cmd_delay == d && settled_q >= d && $past(iss_valid && addr_known, d) |->
        dram_cmd_addr == $past(addr_taken, d));
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  // The controller's command always wins the head
  a_ctrl_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_cmd == ctrl_live);

  a_ctrl_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_live |-> iss_valid && iss_op == dfi_cmd_op && !any_ready);

  // One owner's command a clock
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({ctrl_cmd, pat_cmd_ready, mrw_ready, eng_ready}));

  a_slice_owns :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && !ctrl_cmd |-> slice_own);

  // Ready only in the clock the command is taken, and then issued as given
  a_pat_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_cmd_ready |-> pat_cmd_valid && iss_valid && iss_op == pat_cmd_op);

  a_mrw_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrw_ready |-> mrw_valid && iss_valid && iss_op == PK_OP_MRW);

  a_eng_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ready |-> eng_valid && iss_valid && iss_op == eng_op);

  // Priority below the controller: slice REF, pattern MRW, sequencer MRW,
  // owner, and a free head is never left unused
  a_ref_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_ref |-> iss_op == PK_OP_REF && ref_wanted);

  a_ref_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ref_wanted && !ctrl_live |-> slice_ref);

  a_pat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_cmd_ready == (pat_cmd_valid && slice_own && !ctrl_live && !ref_wanted));

  a_mrw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrw_ready == (mrw_valid && slice_own && !ctrl_live && !ref_wanted && !pat_cmd_valid));

  a_eng_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ready == (eng_valid && slice_own && !ctrl_live && !ref_wanted && !pat_cmd_valid &&
                    !mrw_valid));

  // A REF is due tREFI clocks after the last one from any source
  a_ref_due :
  assert property (@(posedge clk) disable iff (!rst_n) ref_due == (since_ref_q >= int'(cfg_trefi)));

  // The register unit refuses TIMING and REFRESH writes with a field out of
  // range, so the settings stay within the ranges that the proof assumes.
  a_settings_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_cmd_delay >= 4'd1 && cfg_cmd_delay <= 4'd8 && cfg_trefi != 16'd0);

  // The port is quiet in the first clock after reset, as the gate delay
  // line's proof assumes. Flops start at random values, so the check waits
  // for a clock in reset.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_port_reset :
  assert property (@(posedge clk) reset_seen && rst_n && !$past(rst_n) |-> !dram_cmd_valid);

endmodule

bind pk_seq_cmd pk_seq_cmd_prop_sva u_pk_seq_cmd_prop_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .dfi_cmd_valid  (dfi_cmd_valid),
    .dfi_cmd_op     (dfi_cmd_op),
    .dfi_cmd_addr   (dfi_cmd_addr),
    .cfg_cmd_delay  (cfg_cmd_delay),
    .cfg_trefi      (cfg_trefi),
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
    .ref_due        (ref_due)
);
