// ============================================================================
// pk_mon.v : error monitor, exact counts, windows and alarms
// ============================================================================

module pk_mon (
    input wire clk,
    input wire rst_n,

    // Configuration and control
    input wire [ 3:0] cfg_bucket_log2,
    input wire        cfg_alarm_en,
    input wire [15:0] cfg_lane_alarm,
    input wire [15:0] cfg_slice_alarm,
    input wire        reg_mon_clear,
    input wire        seq_init_complete,
    input wire [17:0] seq_lane_dead,
    input wire        seq_retrain_done,

    // Codec reports
    input wire        cod_ill_valid,
    input wire [89:0] cod_ill_cnt,
    input wire        cod_crc_valid,
    input wire        cod_crc_write,
    input wire [ 1:0] cod_crc_fail,

    // Exact counters
    output wire [575:0] mon_ill_total,
    output wire [ 31:0] mon_crc_rd_total0,
    output wire [ 31:0] mon_crc_rd_total1,
    output wire [ 31:0] mon_crc_wr_total0,
    output wire [ 31:0] mon_crc_wr_total1,

    // Windows and alarms
    output reg  [287:0] mon_win_lane,
    output reg  [ 15:0] mon_win_slice,
    output reg  [ 18:0] mon_alarm,
    output wire         mon_retrain_req,
    output wire         mon_all_clear,
    output reg          mon_alarm_evt
);

  `include "pk_defs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer GRP = PK_GROUPS;
  localparam integer CNT_W = 5;
  localparam integer TOTAL_W = 32;
  localparam integer BUCKETS = 16;
  localparam integer BUCKET_W = 16;
  localparam integer SUM_W = BUCKET_W + $clog2(BUCKETS);
  localparam integer TICK_W = 15;
  localparam integer QUIET_W = $clog2(BUCKETS) + 1;
  localparam [QUIET_W-1:0] QUIET_DONE = BUCKETS[QUIET_W-1:0];

  // Slice events per clock: every lane's count and one per group failure,
  // summed over three partial sums of six lanes.
  localparam integer PART_LANES = 6;
  localparam integer PARTS = RXL / PART_LANES;
  localparam integer PART_W = 7;
  localparam integer SLICE_EVT_W = 9;

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg [RXL*CNT_W-1:0] ill_s1;
  reg [      GRP-1:0] crc_rd_s1;
  reg [      GRP-1:0] crc_wr_s1;
  reg [      RXL-1:0] dead_s1;
  reg                 clear_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ill_s1    <= {RXL * CNT_W{1'b0}};
      crc_rd_s1 <= {GRP{1'b0}};
      crc_wr_s1 <= {GRP{1'b0}};
      dead_s1   <= {RXL{1'b0}};
      clear_s1  <= 1'b0;
    end else begin
      ill_s1    <= cod_ill_valid ? cod_ill_cnt : {RXL * CNT_W{1'b0}};
      crc_rd_s1 <= (cod_crc_valid && !cod_crc_write) ? cod_crc_fail : {GRP{1'b0}};
      crc_wr_s1 <= (cod_crc_valid && cod_crc_write) ? cod_crc_fail : {GRP{1'b0}};
      dead_s1   <= seq_lane_dead;
      clear_s1  <= reg_mon_clear;
    end
  end

  // ==========================================================================
  // Exact counters
  // ==========================================================================
  genvar lane;
  genvar group;
  generate
    for (lane = 0; lane < RXL; lane = lane + 1) begin : g_ill_total
      pk_mon_cnt #(
          .WIDTH(TOTAL_W),
          .INC_W(CNT_W)
      ) u_cnt (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_s1),
          .inc  (ill_s1[lane*CNT_W+:CNT_W]),
          .count(mon_ill_total[lane*TOTAL_W+:TOTAL_W])
      );
    end
  endgenerate

  wire [GRP*TOTAL_W-1:0] crc_rd_total;
  wire [GRP*TOTAL_W-1:0] crc_wr_total;

  generate
    for (group = 0; group < GRP; group = group + 1) begin : g_crc_total
      pk_mon_cnt #(
          .WIDTH(TOTAL_W),
          .INC_W(1)
      ) u_rd (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_s1),
          .inc  (crc_rd_s1[group]),
          .count(crc_rd_total[group*TOTAL_W+:TOTAL_W])
      );

      pk_mon_cnt #(
          .WIDTH(TOTAL_W),
          .INC_W(1)
      ) u_wr (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_s1),
          .inc  (crc_wr_s1[group]),
          .count(crc_wr_total[group*TOTAL_W+:TOTAL_W])
      );
    end
  endgenerate

  assign mon_crc_rd_total0 = crc_rd_total[0*TOTAL_W+:TOTAL_W];
  assign mon_crc_rd_total1 = crc_rd_total[1*TOTAL_W+:TOTAL_W];
  assign mon_crc_wr_total0 = crc_wr_total[0*TOTAL_W+:TOTAL_W];
  assign mon_crc_wr_total1 = crc_wr_total[1*TOTAL_W+:TOTAL_W];

  // ==========================================================================
  // Bucket timing
  // ==========================================================================
  // Buckets are 2^cfg_bucket_log2 clocks long and end when the low bits of a
  // free-running count are all ones.
  reg [TICK_W-1:0] tick_q;
  reg [TICK_W-1:0] tick_mask_q;
  reg              boundary_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q      <= {TICK_W{1'b0}};
      tick_mask_q <= {TICK_W{1'b0}};
      boundary_q  <= 1'b0;
    end else begin
      tick_q      <= tick_q + 1'b1;
      tick_mask_q <= ~({TICK_W{1'b1}} << cfg_bucket_log2);
      boundary_q  <= &(tick_q | ~tick_mask_q);
    end
  end

  // ==========================================================================
  // Lane windows
  // ==========================================================================
  // A retrain clears every window in the clock it completes. Events of that
  // clock are still in the input register and land in the fresh window.
  // Windows are also held clear until initial training completes, so the
  // errors of untrained lanes never reach the first window of the link.
  wire                 win_clear = seq_retrain_done || !seq_init_complete;
  wire [RXL*SUM_W-1:0] lane_sum;

  generate
    for (lane = 0; lane < RXL; lane = lane + 1) begin : g_lane_win
      pk_mon_win #(
          .EVT_W   (CNT_W),
          .BUCKETS (BUCKETS),
          .BUCKET_W(BUCKET_W),
          .SUM_W   (SUM_W)
      ) u_win (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (win_clear),
          .boundary(boundary_q),
          .evt     (ill_s1[lane*CNT_W+:CNT_W]),
          .sum     (lane_sum[lane*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Slice window
  // ==========================================================================
  // Dead lanes and the CRC failures of a group that holds a dead lane stay
  // out of the slice window.
  wire [         RXL-1:0] live_lane = ~dead_s1;
  wire [         GRP-1:0] live_group;
  reg  [PARTS*PART_W-1:0] part_q;
  reg  [             2:0] crc_evt_q;
  reg  [ SLICE_EVT_W-1:0] slice_evt_q;

  generate
    for (group = 0; group < GRP; group = group + 1) begin : g_live_group
      assign live_group[group] = &live_lane[group*PK_GROUP_DQ+:PK_GROUP_DQ] && live_lane[DQL+group];
    end
  endgenerate

  wire [PARTS*PART_W-1:0] part_sum;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      reg     [PART_W-1:0] sum;
      integer              member;

      always @(*) begin
        sum = {PART_W{1'b0}};
        for (member = 0; member < PART_LANES; member = member + 1) begin
          if (live_lane[part*PART_LANES+member]) begin
            sum = sum + {{PART_W - CNT_W{1'b0}}, ill_s1[(part*PART_LANES+member)*CNT_W+:CNT_W]};
          end
        end
      end

      assign part_sum[part*PART_W+:PART_W] = sum;
    end
  endgenerate

  wire [2:0] crc_evt = {2'b00, crc_rd_s1[0] && live_group[0]} +
                       {2'b00, crc_rd_s1[1] && live_group[1]} +
                       {2'b00, crc_wr_s1[0] && live_group[0]} +
                       {2'b00, crc_wr_s1[1] && live_group[1]};

  reg [SLICE_EVT_W-1:0] slice_evt;
  integer part_index;

  always @(*) begin
    slice_evt = {{SLICE_EVT_W - 3{1'b0}}, crc_evt_q};
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
      slice_evt = slice_evt + {{SLICE_EVT_W - PART_W{1'b0}}, part_q[part_index*PART_W+:PART_W]};
    end
  end

  // The adder stages are cleared with the windows, so no event from before a
  // retrain ends reaches the new window.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q      <= {PARTS * PART_W{1'b0}};
      crc_evt_q   <= 3'd0;
      slice_evt_q <= {SLICE_EVT_W{1'b0}};
    end else if (win_clear) begin
      part_q      <= {PARTS * PART_W{1'b0}};
      crc_evt_q   <= 3'd0;
      slice_evt_q <= {SLICE_EVT_W{1'b0}};
    end else begin
      part_q      <= part_sum;
      crc_evt_q   <= crc_evt;
      slice_evt_q <= slice_evt;
    end
  end

  wire [SUM_W-1:0] slice_sum;

  pk_mon_win #(
      .EVT_W   (SLICE_EVT_W),
      .BUCKETS (BUCKETS),
      .BUCKET_W(BUCKET_W),
      .SUM_W   (SUM_W)
  ) u_slice_win (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (win_clear),
      .boundary(boundary_q),
      .evt     (slice_evt_q),
      .sum     (slice_sum)
  );

  // ==========================================================================
  // Window outputs and alarms
  // ==========================================================================
  // Dead lanes raise no alarm. Nothing alarms before training completes or
  // while alarms are disabled.
  function [BUCKET_W-1:0] saturate;
    input [SUM_W-1:0] value;
    begin
      saturate = (|value[SUM_W-1:BUCKET_W]) ? {BUCKET_W{1'b1}} : value[BUCKET_W-1:0];
    end
  endfunction

  wire                    alarm_gate = cfg_alarm_en && seq_init_complete;
  wire [           RXL:0] alarm_next;
  wire [RXL*BUCKET_W-1:0] lane_win;

  generate
    for (lane = 0; lane < RXL; lane = lane + 1) begin : g_alarm
      wire [SUM_W-1:0] sum = lane_sum[lane*SUM_W+:SUM_W];

      assign alarm_next[lane] = alarm_gate && !seq_lane_dead[lane] &&
                                (sum >= {{SUM_W - BUCKET_W{1'b0}}, cfg_lane_alarm});
      assign lane_win[lane*BUCKET_W+:BUCKET_W] = saturate(sum);
    end
  endgenerate

  assign alarm_next[RXL] = alarm_gate && (slice_sum >= {{SUM_W - BUCKET_W{1'b0}}, cfg_slice_alarm});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_win_lane  <= {RXL * BUCKET_W{1'b0}};
      mon_win_slice <= {BUCKET_W{1'b0}};
      mon_alarm     <= {RXL + 1{1'b0}};
      mon_alarm_evt <= 1'b0;
    end else if (win_clear) begin
      mon_win_lane  <= {RXL * BUCKET_W{1'b0}};
      mon_win_slice <= {BUCKET_W{1'b0}};
      mon_alarm     <= {RXL + 1{1'b0}};
      mon_alarm_evt <= 1'b0;
    end else begin
      mon_win_lane  <= lane_win;
      mon_win_slice <= saturate(slice_sum);
      mon_alarm     <= alarm_next;
      mon_alarm_evt <= |(alarm_next & ~mon_alarm);
    end
  end

  // ==========================================================================
  // Retrain request and all-clear
  // ==========================================================================
  wire [QUIET_W-1:0] quiet_q;

  pk_mon_quiet #(
      .BUCKETS(BUCKETS)
  ) u_quiet (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_init_complete(seq_init_complete),
      .seq_retrain_done (seq_retrain_done),
      .cod_ill_valid    (cod_ill_valid),
      .alarm            (|alarm_next),
      .boundary         (boundary_q),
      .quiet_q          (quiet_q)
  );

  // The request drops in the clock that a retrain completes and with a lane
  // that is marked dead, so the update controller never takes a stale alarm
  // for a new one.
  assign mon_retrain_req = |(mon_alarm &{1'b1, ~seq_lane_dead}) && !seq_retrain_done;
  assign mon_all_clear   = (quiet_q == QUIET_DONE);

endmodule
