// ============================================================================
// pk_mon_chk.sv : error monitor assertions
// ============================================================================

module pk_mon_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   3:0] cfg_bucket_log2,
    input logic          cfg_alarm_en,
    input logic          reg_mon_clear,
    input logic          seq_init_complete,
    input logic [  17:0] seq_lane_dead,
    input logic          seq_retrain_done,
    input logic [ 575:0] mon_ill_total,
    input logic [  31:0] mon_crc_rd_total0,
    input logic [  31:0] mon_crc_rd_total1,
    input logic [  31:0] mon_crc_wr_total0,
    input logic [  31:0] mon_crc_wr_total1,
    input logic [ 287:0] mon_win_lane,
    input logic [  15:0] mon_win_slice,
    input logic [  18:0] mon_alarm,
    input logic          mon_retrain_req,
    input logic          mon_all_clear,
    input logic          mon_alarm_evt,
    input logic          cod_ill_valid,
    input logic [  89:0] ill_s1,
    input logic [   1:0] crc_rd_s1,
    input logic [   1:0] crc_wr_s1
);

  localparam int RXL = 18;
  localparam logic [31:0] TOTAL_MAX = '1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Exact counters
  // ==========================================================================
  // Counts trail the codec's reports by the input register. A clear leaves a
  // count at the events of its own clock, and otherwise a count adds them and
  // sticks at the maximum.
  function automatic logic [31:0] next_total(logic [31:0] total, logic [31:0] inc);
    logic [32:0] sum = {1'b0, total} + {1'b0, inc};
    return sum[32] ? TOTAL_MAX : sum[31:0];
  endfunction

  logic [21:0][31:0] total;
  logic [21:0][31:0] inc;

  always_comb begin
    for (int lane = 0; lane < RXL; lane++) begin
      total[lane] = mon_ill_total[32*lane+:32];
      inc[lane]   = 32'(ill_s1[5*lane+:5]);
    end
    total[18] = mon_crc_rd_total0;
    total[19] = mon_crc_rd_total1;
    total[20] = mon_crc_wr_total0;
    total[21] = mon_crc_wr_total1;
    inc[18]   = 32'(crc_rd_s1[0]);
    inc[19]   = 32'(crc_rd_s1[1]);
    inc[20]   = 32'(crc_wr_s1[0]);
    inc[21]   = 32'(crc_wr_s1[1]);
  end

  for (genvar counter = 0; counter < 22; counter++) begin : g_total
    a_total_clear :
    assert property ($past(reg_mon_clear, 2) |-> total[counter] == $past(inc[counter]));

    a_total_step :
    assert property (!$past(reg_mon_clear, 2) |->
        total[counter] == next_total($past(total[counter]), $past(inc[counter])));
  end

  // ==========================================================================
  // Alarms
  // ==========================================================================
  a_alarm_gate :
  assert property (|mon_alarm |-> $past(cfg_alarm_en && seq_init_complete));

  a_alarm_dead :
  assert property ((mon_alarm[RXL-1:0] & $past(seq_lane_dead)) == '0);

  a_alarm_evt :
  assert property (mon_alarm_evt == |(mon_alarm & ~$past(mon_alarm)));

  a_retrain_clears :
  assert property (seq_retrain_done |=>
      mon_alarm == '0 && mon_win_slice == '0 && mon_win_lane == '0);

  a_retrain_req_cause :
  assert property (mon_retrain_req |->
      !seq_retrain_done && (mon_alarm[RXL] || |(mon_alarm[RXL-1:0] & ~seq_lane_dead)));

  a_retrain_req_alarm :
  assert property (!seq_retrain_done && (mon_alarm[RXL] || |(mon_alarm[RXL-1:0] & ~seq_lane_dead))
      |-> mon_retrain_req);

  a_all_clear_quiet :
  assert property (mon_all_clear |-> mon_alarm == '0);

  // ==========================================================================
  // Quiet period
  // ==========================================================================
  // age_q counts the clocks since the quiet count was last restarted. A
  // completed job or a clock before training is done restarts it and makes
  // it wait for the first controller burst report, which restarts it in the
  // next clock. An alarm restarts it in the clock before the alarm shows.
  // A BUCKET_LOG2 write moves the bucket ends, so the bounds are not checked
  // until the next restart after it.
  localparam int AGE_MAX = 1 << 24;

  logic       waiting_q;
  logic       moved_q;
  int         age_q;
  logic [3:0] log2_q;
  logic [3:0] log2_qq;
  int         bucket;
  int         age_next;

  wire restart_hard = seq_retrain_done || !seq_init_complete;
  wire log2_moved = (cfg_bucket_log2 != log2_q) || (log2_q != log2_qq);

  assign bucket = 1 << cfg_bucket_log2;

  always_comb begin
    age_next = (age_q < AGE_MAX) ? age_q + 1 : age_q;
    if (mon_alarm != '0 && age_next > 2) age_next = 2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b1;
      moved_q   <= 1'b0;
      age_q     <= 0;
      log2_q    <= 4'd0;
      log2_qq   <= 4'd0;
    end else begin
      log2_q  <= cfg_bucket_log2;
      log2_qq <= log2_q;

      if (cod_ill_valid && (waiting_q || restart_hard)) begin
        waiting_q <= 1'b0;
        moved_q   <= log2_moved;
        age_q     <= 0;
      end else if (restart_hard) begin
        waiting_q <= 1'b1;
        moved_q   <= log2_moved;
        age_q     <= 0;
      end else begin
        moved_q <= moved_q || log2_moved;
        age_q   <= age_next;
      end
    end
  end

  a_all_clear_wait :
  assert property (mon_all_clear |-> !waiting_q);

  a_all_clear_early :
  assert property (mon_all_clear && !moved_q |-> age_q >= 15 * bucket + 2);

  a_all_clear_late :
  assert property (!waiting_q && !moved_q && mon_alarm == '0 && age_q >= 16 * bucket + 1 |->
      mon_all_clear);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_lane_alarm :
  cover property (|mon_alarm[RXL-1:0]);

  c_slice_alarm :
  cover property (mon_alarm[RXL]);

  c_all_clear_after_alarm :
  cover property (mon_retrain_req ##[1:$] mon_all_clear);

  c_all_clear_after_retrain :
  cover property (seq_retrain_done && seq_init_complete ##[1:$] mon_all_clear);

  c_clear_with_event :
  cover property (reg_mon_clear && |ill_s1);

endmodule

// ============================================================================
// Sliding window
// ============================================================================
module pk_mon_win_chk #(
    parameter int EVT_W    = 5,
    parameter int BUCKETS  = 16,
    parameter int BUCKET_W = 16,
    parameter int SUM_W    = 20
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              clear,
    input logic                              boundary,
    input logic [EVT_W-1:0]                  evt,
    input logic [BUCKET_W-1:0]               cur_q,
    input logic [(BUCKETS-1)*BUCKET_W-1:0]   done_q,
    input logic [EVT_W-1:0]                  added_q,
    input logic [BUCKET_W-1:0]               expired_q,
    input logic [SUM_W-1:0]                  sum
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The running sum trails the buckets by the one clock of added_q and
  // expired_q, so with them it must equal the buckets' total.
  logic [SUM_W+1:0] total;

  always_comb begin
    total = (SUM_W + 2)'(cur_q);
    for (int bucket = 0; bucket < BUCKETS - 1; bucket++) begin
      total += (SUM_W + 2)'(done_q[bucket*BUCKET_W+:BUCKET_W]);
    end
  end

  a_sum_exact :
  assert property ((SUM_W + 2)'(sum) + (SUM_W + 2)'(added_q) - (SUM_W + 2)'(expired_q) == total);

  a_bucket_grows :
  assert property (!$past(clear) && !$past(boundary) |-> cur_q >= $past(cur_q));

  a_bucket_restart :
  assert property ($past(boundary) && !$past(clear) |->
      cur_q == BUCKET_W'($past(evt)) && done_q[BUCKET_W-1:0] == $past(cur_q));

  c_bucket_saturated :
  cover property (&cur_q);

endmodule

bind pk_mon pk_mon_chk u_pk_mon_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_bucket_log2  (cfg_bucket_log2),
    .cfg_alarm_en     (cfg_alarm_en),
    .reg_mon_clear    (reg_mon_clear),
    .seq_init_complete(seq_init_complete),
    .seq_lane_dead    (seq_lane_dead),
    .seq_retrain_done (seq_retrain_done),
    .mon_ill_total    (mon_ill_total),
    .mon_crc_rd_total0(mon_crc_rd_total0),
    .mon_crc_rd_total1(mon_crc_rd_total1),
    .mon_crc_wr_total0(mon_crc_wr_total0),
    .mon_crc_wr_total1(mon_crc_wr_total1),
    .mon_win_lane     (mon_win_lane),
    .mon_win_slice    (mon_win_slice),
    .mon_alarm        (mon_alarm),
    .mon_retrain_req  (mon_retrain_req),
    .mon_all_clear    (mon_all_clear),
    .mon_alarm_evt    (mon_alarm_evt),
    .cod_ill_valid    (cod_ill_valid),
    .ill_s1           (ill_s1),
    .crc_rd_s1        (crc_rd_s1),
    .crc_wr_s1        (crc_wr_s1)
);

bind pk_mon_win pk_mon_win_chk #(
    .EVT_W   (EVT_W),
    .BUCKETS (BUCKETS),
    .BUCKET_W(BUCKET_W),
    .SUM_W   (SUM_W)
) u_pk_mon_win_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .boundary (boundary),
    .evt      (evt),
    .cur_q    (cur_q),
    .done_q   (done_q),
    .added_q  (added_q),
    .expired_q(expired_q),
    .sum      (sum)
);
