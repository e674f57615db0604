// ============================================================================
// pk_cod_chk.sv : lane codec assertions
// ============================================================================

module pk_cod_chk #(
    parameter int WQ_DEPTH = 128,
    parameter int PEND_W   = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dfi_wrdata_en,
    input logic                        cod_tx_valid,
    input logic                        aln_rx_valid,
    input logic [                 1:0] aln_rx_tag,
    input logic                        aln_tag_err,
    input logic [                 1:0] edc_busy,
    input logic                        dfi_rddata_valid,
    input logic                        dfi_rddata_err,
    input logic                        cod_ill_valid,
    input logic [                89:0] cod_ill_cnt,
    input logic                        cod_crc_valid,
    input logic                        cod_crc_write,
    input logic [                 1:0] cod_crc_fail,
    input logic                        cod_wq_err,
    input logic [$clog2(WQ_DEPTH):0]   wq_count,
    input logic                        wq_push,
    input logic                        wq_push_ok,
    input logic                        wq_pop,
    input logic                        wq_pop_ok,
    input logic                        wq_overflow,
    input logic                        wq_underflow,
    input logic                        wq_flush,
    input logic [          PEND_W-1:0] pend_q
);

`include "pk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reference timing
  // ==========================================================================
  // Properties that look back over the pipeline wait until it holds only
  // clocks after reset.
  localparam int SETTLE = 8;

  logic [3:0] age_q;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != SETTLE[3:0]) begin
      age_q <= age_q + 4'd1;
    end
  end

  assign settled = (age_q == SETTLE[3:0]);

  // Queue faults are controller rule breaks. Tests that break the rules on
  // purpose pass +pk_cod_wq_err_ok.
  bit wq_err_ok;
  initial wq_err_ok = $test$plusargs("pk_cod_wq_err_ok");

  wire rx_data = aln_rx_valid && (aln_rx_tag == PK_TAG_DATA);
  wire rx_wcrc = aln_rx_valid && (aln_rx_tag == PK_TAG_WCRC);
  wire rx_coll = aln_rx_valid && aln_tag_err && (aln_rx_tag != PK_TAG_WCRC);
  wire rx_owes = rx_data || rx_wcrc || rx_coll;
  wire rx_extra = rx_data && aln_tag_err;

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_tag_err_framed :
  assert property (aln_tag_err |-> aln_rx_valid);

  a_tag_known :
  assert property (aln_rx_valid |-> aln_rx_tag != PK_TAG_NONE);

  logic ill_in_range;

  always_comb begin
    ill_in_range = 1'b1;
    for (int lane = 0; lane < PK_RX_LANES; lane++) begin
      if (cod_ill_cnt[5*lane+:5] > 5'(PK_PAIRS)) begin
        ill_in_range = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Latencies
  // ==========================================================================
  a_tx_latency :
  assert property (settled |-> cod_tx_valid == $past(dfi_wrdata_en, PK_LAT_ENC + 1));

  a_rd_latency :
  assert property (settled |-> dfi_rddata_valid == $past(rx_data, PK_LAT_RDOUT));

  a_ill_latency :
  assert property (settled |-> cod_ill_valid == $past(rx_data || rx_wcrc, PK_LAT_DEC));

  a_err_with_data :
  assert property (dfi_rddata_err |-> dfi_rddata_valid);

  a_ill_range :
  assert property (cod_ill_valid |-> ill_in_range);

  // ==========================================================================
  // Write CRC queue
  // ==========================================================================
  a_wq_level :
  assert property (32'(wq_count) <= WQ_DEPTH);

  a_wq_step :
  assert property (wq_count == ($past(wq_flush) ? 0 :
                   $past(wq_count) + $past(wq_push_ok) - $past(wq_pop_ok)));

  a_wq_push :
  assert property (wq_push_ok == (wq_push && !wq_overflow));

  a_wq_pop :
  assert property (wq_pop_ok == (wq_pop && !wq_underflow));

  a_wq_pop_source :
  assert property (wq_pop == (rx_wcrc || rx_coll));

  a_wq_push_source :
  assert property (wq_push == cod_tx_valid);

  a_wq_err_pulse :
  assert property (settled |-> cod_wq_err == $past(wq_overflow || wq_underflow || wq_flush));

  a_wq_no_overflow :
  assert property (disable iff (!rst_n || wq_err_ok) !wq_overflow);

  a_wq_no_underflow :
  assert property (disable iff (!rst_n || wq_err_ok) !wq_underflow);

  a_wq_no_flush :
  assert property (disable iff (!rst_n || wq_err_ok) !wq_flush);

  // ==========================================================================
  // Stale write CRCs
  // ==========================================================================
  localparam int STALE = 4;

  // Clocks before this one with both EDC lanes idle, up to STALE
  int  edc_idle_run;
  wire edc_idle = (edc_busy == 2'b00);
  wire discard_due = (edc_idle_run >= STALE) && (wq_count != 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edc_idle_run <= 0;
    end else if (!edc_idle) begin
      edc_idle_run <= 0;
    end else if (edc_idle_run < STALE) begin
      edc_idle_run <= edc_idle_run + 1;
    end
  end

  a_wq_discard :
  assert property (discard_due |=> cod_wq_err && wq_count == 0);

  a_wq_err_cause :
  assert property (cod_wq_err |-> $past(discard_due || wq_overflow || wq_underflow));

  // ==========================================================================
  // CRC results
  // ==========================================================================
  // Every DATA, WCRC or collision frame gives one result five clocks later.
  // A collision on a DATA frame owes one more write failure, which waits in
  // pend_q for a free clock, so owed and paid extras must balance.
  a_crc_idle :
  assert property (!cod_crc_valid |-> (!cod_crc_write && cod_crc_fail == 2'b00));

  a_crc_main :
  assert property (settled && $past(rx_owes, 5) |-> cod_crc_valid);

  a_crc_read_kind :
  assert property (settled && $past(rx_data, 5) |-> !cod_crc_write);

  a_crc_extra_kind :
  assert property (settled && cod_crc_valid && !$past(rx_owes, 5) |->
      cod_crc_write && cod_crc_fail == 2'b11);

  a_crc_extra_prompt :
  assert property (settled && pend_q != '0 && !$past(rx_owes, 4) |=> cod_crc_valid);

  a_pend_no_wrap :
  assert property (!(&pend_q));

  // Frame history, bit n is n clocks back
  logic [5:1] owes_hist_q;
  logic [4:1] extra_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owes_hist_q  <= '0;
      extra_hist_q <= '0;
    end else begin
      owes_hist_q  <= {owes_hist_q[4:1], rx_owes};
      extra_hist_q <= {extra_hist_q[3:1], rx_extra};
    end
  end

  logic [31:0] owed_q;
  logic [31:0] paid_q;
  wire         paid_now = settled && cod_crc_valid && !owes_hist_q[5];
  wire  [ 2:0] in_flight = 3'(extra_hist_q[1]) + 3'(extra_hist_q[2]) +
                           3'(extra_hist_q[3]) + 3'(extra_hist_q[4]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      paid_q <= '0;
    end else begin
      owed_q <= owed_q + 32'(rx_extra);
      paid_q <= paid_q + 32'(paid_now);
    end
  end

  a_crc_extra_balance :
  assert property (settled |-> owed_q - paid_q == 32'(pend_q) + 32'(paid_now) + 32'(in_flight));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_collision_data :
  cover property (rx_data && aln_tag_err);

  c_collision_train :
  cover property (aln_rx_valid && aln_tag_err && aln_rx_tag == PK_TAG_TRAIN);

  c_extra_deferred :
  cover property (pend_q > 1);

  c_wq_deep :
  cover property (wq_count >= 64);

  c_write_pass :
  cover property (cod_crc_valid && cod_crc_write && cod_crc_fail == 2'b00);

  c_wq_discard :
  cover property (discard_due);

endmodule

bind pk_cod pk_cod_chk #(
    .WQ_DEPTH(WQ_DEPTH),
    .PEND_W  (PEND_W)
) u_pk_cod_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .dfi_wrdata_en   (dfi_wrdata_en),
    .cod_tx_valid    (cod_tx_valid),
    .aln_rx_valid    (aln_rx_valid),
    .aln_rx_tag      (aln_rx_tag),
    .aln_tag_err     (aln_tag_err),
    .edc_busy        (aln_busy[17:16]),
    .dfi_rddata_valid(dfi_rddata_valid),
    .dfi_rddata_err  (dfi_rddata_err),
    .cod_ill_valid   (cod_ill_valid),
    .cod_ill_cnt     (cod_ill_cnt),
    .cod_crc_valid   (cod_crc_valid),
    .cod_crc_write   (cod_crc_write),
    .cod_crc_fail    (cod_crc_fail),
    .cod_wq_err      (cod_wq_err),
    .wq_count        (u_wq.count_q),
    .wq_push         (u_wq.push),
    .wq_push_ok      (u_wq.push_ok),
    .wq_pop          (u_wq.pop),
    .wq_pop_ok       (u_wq.pop_ok),
    .wq_overflow     (wq_overflow),
    .wq_underflow    (wq_underflow),
    .wq_flush        (wq_flush),
    .pend_q          (pend_q)
);
