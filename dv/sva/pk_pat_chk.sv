// ============================================================================
// pk_pat_chk.sv : pattern engine assertions
// ============================================================================

module pk_pat_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   2:0] seq_owner,
    input logic          seq_txpat_req,
    input logic          thr_pat_valid,
    input logic          tim_pat_valid,
    input logic          eye_pat_valid,
    input logic          dft_pat_valid,
    input logic          pat_mode_done,
    input logic          pat_cmd_valid,
    input logic [   2:0] pat_cmd_op,
    input logic [  31:0] pat_cmd_addr,
    input logic          pat_cmd_ready,
    input logic          pat_tx_valid,
    input logic          aln_rx_valid,
    input logic [   1:0] aln_rx_tag,
    input logic          pat_res_valid,
    input logic [ 107:0] pat_res_sym_err,
    input logic [ 107:0] pat_res_up_err,
    input logic [ 107:0] pat_res_lo_err,
    input logic [   1:0] mode_state,
    input logic [   3:0] queue_count,
    input logic          queue_push,
    input logic          queue_pop,
    input logic [1279:0] tx_prbs,
    input logic [1279:0] head_prbs
);

`include "pk_defs.vh"
`include "pk_pat.vh"

  localparam int RXL = PK_RX_LANES;
  localparam int EW = PK_ERRCNT_W;
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_ISSUE = 2'd2;

  logic owner_valid;

  always_comb begin
    case (seq_owner)
      PK_OWN_THR: owner_valid = thr_pat_valid;
      PK_OWN_TIM: owner_valid = tim_pat_valid;
      PK_OWN_EYE: owner_valid = eye_pat_valid;
      PK_OWN_DFT: owner_valid = dft_pat_valid;
      default:    owner_valid = 1'b0;
    endcase
  end

  wire train_frame = aln_rx_valid && aln_rx_tag == PK_TAG_TRAIN;

  // --------------------------------------------------------------------------
  // MRW handshake
  // --------------------------------------------------------------------------
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_cmd_valid && !pat_cmd_ready |=> pat_cmd_valid && $stable(pat_cmd_addr));

  a_cmd_mrw :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_cmd_valid |-> pat_cmd_op == PK_OP_MRW && pat_cmd_addr[31:24] == 8'd0);

  a_cmd_in_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_cmd_valid |-> mode_state == ST_ISSUE);

  // --------------------------------------------------------------------------
  // Mode handshake
  // --------------------------------------------------------------------------
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_mode_done |=> !pat_mode_done);

  a_done_to_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_mode_done |-> owner_valid && !pat_cmd_valid);

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_mode_done |-> $past(mode_state == ST_ISSUE) && !$past(pat_cmd_valid && !pat_cmd_ready));

  // Every RDTR of the requesting engine has been framed before it asks
  a_no_burst_in_mode_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_state != ST_IDLE |-> !train_frame);

  // --------------------------------------------------------------------------
  // Sent-burst queue
  // --------------------------------------------------------------------------
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_pop |-> queue_count < PK_PAT_FIFO_DEPTH);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count <= PK_PAT_FIFO_DEPTH);

  a_queue_empty_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count == 0 |-> tx_prbs == head_prbs);

  a_tx_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_tx_valid == $past(seq_txpat_req));

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  a_res_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      pat_res_valid == $past(train_frame, PK_PAT_RES_LAT));

  for (genvar l = 0; l < RXL; l++) begin : g_lane
    wire [EW-1:0] sym = pat_res_sym_err[EW*l+:EW];
    wire [EW-1:0] up = pat_res_up_err[EW*l+:EW];
    wire [EW-1:0] lo = pat_res_lo_err[EW*l+:EW];

    // The sum of the two counts can pass the count's width
    a_res_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        pat_res_valid |-> sym <= PK_SYMS && sym >= up && sym >= lo &&
        int'(sym) <= int'(up) + int'(lo));
  end

endmodule

bind pk_pat pk_pat_chk u_pk_pat_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_owner      (seq_owner),
    .seq_txpat_req  (seq_txpat_req),
    .thr_pat_valid  (thr_pat_valid),
    .tim_pat_valid  (tim_pat_valid),
    .eye_pat_valid  (eye_pat_valid),
    .dft_pat_valid  (dft_pat_valid),
    .pat_mode_done  (pat_mode_done),
    .pat_cmd_valid  (pat_cmd_valid),
    .pat_cmd_op     (pat_cmd_op),
    .pat_cmd_addr   (pat_cmd_addr),
    .pat_cmd_ready  (pat_cmd_ready),
    .pat_tx_valid   (pat_tx_valid),
    .aln_rx_valid   (aln_rx_valid),
    .aln_rx_tag     (aln_rx_tag),
    .pat_res_valid  (pat_res_valid),
    .pat_res_sym_err(pat_res_sym_err),
    .pat_res_up_err (pat_res_up_err),
    .pat_res_lo_err (pat_res_lo_err),
    .mode_state     (u_mrw.state),
    .queue_count    (queue_count),
    .queue_push     (queue_push),
    .queue_pop      (queue_pop),
    .tx_prbs        (tx_prbs),
    .head_prbs      (head_prbs)
);
