// ============================================================================
// pk_pat.v : pattern engine, PRBS generators and burst checker
// ============================================================================

module pk_pat (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   2:0] seq_owner,
    input  wire          seq_txpat_req,
    input  wire          cfg_agg_en,
    input  wire [  17:0] cfg_victim_mask,
    input  wire          thr_pat_valid,
    input  wire [   1:0] thr_pat_mode,
    input  wire          tim_pat_valid,
    input  wire [   1:0] tim_pat_mode,
    input  wire          eye_pat_valid,
    input  wire [   1:0] eye_pat_mode,
    input  wire          dft_pat_valid,
    input  wire [   1:0] dft_pat_mode,
    output wire          pat_mode_done,
    output wire          pat_cmd_valid,
    output wire [   2:0] pat_cmd_op,
    output wire [  31:0] pat_cmd_addr,
    input  wire          pat_cmd_ready,
    output reg           pat_tx_valid,
    output reg  [1279:0] pat_tx_sym,
    input  wire          aln_rx_valid,
    input  wire [   1:0] aln_rx_tag,
    input  wire [1439:0] aln_rx_sym,
    output wire          pat_res_valid,
    output wire [ 107:0] pat_res_sym_err,
    output wire [ 107:0] pat_res_up_err,
    output wire [ 107:0] pat_res_lo_err
);

  `include "pk_defs.vh"
  `include "pk_pat.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer DQL = PK_DQ_LANES;
  localparam integer WORD = PK_WORD_W;
  localparam integer SRC_W = 2;
  localparam integer SEED_W = 16;
  localparam integer CNT_W = 4;

  localparam [WORD-1:0] MIDDLE_WORD = {PK_SYMS{PK_SYM_ZERO}};
  localparam [CNT_W-1:0] FIFO_FULL = PK_PAT_FIFO_DEPTH[CNT_W-1:0];

  // ==========================================================================
  // Mode requests and MRW
  // ==========================================================================
  wire [RXL*SRC_W-1:0] mode_src;
  wire                 mode_loop;
  wire [        RXL:0] seed_load;

  pk_pat_mrw u_mrw (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_owner      (seq_owner),
      .cfg_agg_en     (cfg_agg_en),
      .cfg_victim_mask(cfg_victim_mask),
      .thr_pat_valid  (thr_pat_valid),
      .thr_pat_mode   (thr_pat_mode),
      .tim_pat_valid  (tim_pat_valid),
      .tim_pat_mode   (tim_pat_mode),
      .eye_pat_valid  (eye_pat_valid),
      .eye_pat_mode   (eye_pat_mode),
      .dft_pat_valid  (dft_pat_valid),
      .dft_pat_mode   (dft_pat_mode),
      .pat_mode_done  (pat_mode_done),
      .pat_cmd_valid  (pat_cmd_valid),
      .pat_cmd_op     (pat_cmd_op),
      .pat_cmd_addr   (pat_cmd_addr),
      .pat_cmd_ready  (pat_cmd_ready),
      .mode_src       (mode_src),
      .mode_loop      (mode_loop),
      .seed_load      (seed_load)
  );

  // ==========================================================================
  // Copies of the DRAM generators
  // ==========================================================================
  // The DRAM advances every generator on every RDTR whatever the source
  wire                train_frame = aln_rx_valid && (aln_rx_tag == PK_TAG_TRAIN);
  wire [RXL*WORD-1:0] lane_prbs;
  wire [    WORD-1:0] agg_prbs;

  genvar l;
  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_rx_gen
      pk_pat_gen #(
          .SEED(PK_PAT_SEED_RX[SEED_W*l+:SEED_W])
      ) u_gen (
          .clk    (clk),
          .rst_n  (rst_n),
          .load   (seed_load[l]),
          .advance(train_frame),
          .sym    (lane_prbs[WORD*l+:WORD])
      );
    end
  endgenerate

  pk_pat_gen #(
      .SEED(PK_PAT_SEED_AGG)
  ) u_agg_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (seed_load[RXL]),
      .advance(train_frame),
      .sym    (agg_prbs)
  );

  // ==========================================================================
  // WRTR data and the queue of sent bursts
  // ==========================================================================
  // The queue holds no data. Its head is rebuilt by a second copy of every TX
  // generator that advances on each pop, so it trails the sending copy by
  // exactly the queued bursts.
  wire [DQL*WORD-1:0] tx_prbs;
  wire [DQL*WORD-1:0] head_prbs;
  reg  [   CNT_W-1:0] queue_count;
  wire                queue_push = seq_txpat_req;
  wire                queue_pop = train_frame && mode_loop && (queue_count != {CNT_W{1'b0}});

  generate
    for (l = 0; l < DQL; l = l + 1) begin : g_tx_gen
      pk_pat_gen #(
          .SEED(PK_PAT_SEED_TX[SEED_W*l+:SEED_W])
      ) u_send (
          .clk    (clk),
          .rst_n  (rst_n),
          .load   (1'b0),
          .advance(queue_push),
          .sym    (tx_prbs[WORD*l+:WORD])
      );

      pk_pat_gen #(
          .SEED(PK_PAT_SEED_TX[SEED_W*l+:SEED_W])
      ) u_head (
          .clk    (clk),
          .rst_n  (rst_n),
          .load   (1'b0),
          .advance(queue_pop),
          .sym    (head_prbs[WORD*l+:WORD])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_tx_valid <= 1'b0;
      pat_tx_sym   <= {DQL * WORD{1'b0}};
    end else begin
      pat_tx_valid <= seq_txpat_req;
      if (seq_txpat_req) begin
        pat_tx_sym <= tx_prbs;
      end
    end
  end

  // A push into a full queue is kept out of the count, as the DRAM drops it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= {CNT_W{1'b0}};
    end else if (queue_push && !queue_pop && queue_count != FIFO_FULL) begin
      queue_count <= queue_count + 1'b1;
    end else if (queue_pop && !queue_push) begin
      queue_count <= queue_count - 1'b1;
    end
  end

  // ==========================================================================
  // Expected bursts
  // ==========================================================================
  reg     [RXL*WORD-1:0] expect_sym;

  integer                e;
  always @(*) begin
    for (e = 0; e < RXL; e = e + 1) begin
      if (mode_loop && e < DQL) begin
        expect_sym[WORD*e+:WORD] = (queue_count == {CNT_W{1'b0}}) ? MIDDLE_WORD :
            head_prbs[WORD*e+:WORD];
      end else begin
        case (mode_src[SRC_W*e+:SRC_W])
          PK_SRC_FIXED: expect_sym[WORD*e+:WORD] = PK_PAT_FRAME;
          PK_SRC_AGG:   expect_sym[WORD*e+:WORD] = agg_prbs;
          default:      expect_sym[WORD*e+:WORD] = lane_prbs[WORD*e+:WORD];
        endcase
      end
    end
  end

  // ==========================================================================
  // Error counts
  // ==========================================================================
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= train_frame;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_cnt
      pk_pat_cnt u_cnt (
          .clk    (clk),
          .rst_n  (rst_n),
          .en_s0  (train_frame),
          .en_s1  (valid_s1),
          .en_s2  (valid_s2),
          .rx_sym (aln_rx_sym[WORD*l+:WORD]),
          .exp_sym(expect_sym[WORD*l+:WORD]),
          .sym_err(pat_res_sym_err[PK_ERRCNT_W*l+:PK_ERRCNT_W]),
          .up_err (pat_res_up_err[PK_ERRCNT_W*l+:PK_ERRCNT_W]),
          .lo_err (pat_res_lo_err[PK_ERRCNT_W*l+:PK_ERRCNT_W])
      );
    end
  endgenerate

  assign pat_res_valid = valid_s3;

endmodule
