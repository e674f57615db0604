// ============================================================================
// pk_pat_gen.v : ternary PRBS generator, 40 trits a clock
// ============================================================================

module pk_pat_gen #(
    parameter [15:0] SEED = 16'h0001
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        load,
    input  wire        advance,
    output wire [79:0] sym
);

  `include "pk_defs.vh"

  localparam integer TRIT_W = 2;
  localparam integer STATE_W = PK_PRBS_N * TRIT_W;
  localparam integer BURST_W = PK_SYMS * TRIT_W;
  localparam integer SEQ_LEN = PK_PRBS_N + PK_SYMS;
  localparam integer COEF_W = PK_PRBS_N * BURST_W;

  // --------------------------------------------------------------------------
  // Elaboration-time recurrence
  // --------------------------------------------------------------------------
  // Trits are held as binary 0, 1, 2. A seed field of 3 reads as 0.
  function automatic [TRIT_W-1:0] add3;
    input [TRIT_W-1:0] a;
    input [TRIT_W-1:0] b;
    begin
      case ({
        a, b
      })
        4'b00_00: add3 = 2'd0;
        4'b00_01: add3 = 2'd1;
        4'b00_10: add3 = 2'd2;
        4'b01_00: add3 = 2'd1;
        4'b01_01: add3 = 2'd2;
        4'b01_10: add3 = 2'd0;
        4'b10_00: add3 = 2'd2;
        4'b10_01: add3 = 2'd0;
        4'b10_10: add3 = 2'd1;
        default:  add3 = 2'd0;
      endcase
    end
  endfunction

  function automatic [STATE_W-1:0] clean_seed;
    input [STATE_W-1:0] value;
    integer i;
    begin
      for (i = 0; i < PK_PRBS_N; i = i + 1) begin
        clean_seed[TRIT_W*i+:TRIT_W] = (value[TRIT_W*i+:TRIT_W] == 2'd3) ?
            2'd0 : value[TRIT_W*i+:TRIT_W];
      end
    end
  endfunction

  // Trits s(8) to s(47) that follow the state s(0) to s(7)
  function automatic [BURST_W-1:0] burst_of;
    input [STATE_W-1:0] state;
    reg     [SEQ_LEN*TRIT_W-1:0] seq;
    integer                      t;
    begin
      seq              = {SEQ_LEN * TRIT_W{1'b0}};
      seq[STATE_W-1:0] = clean_seed(state);
      for (t = PK_PRBS_N; t < SEQ_LEN; t = t + 1) begin
        seq[TRIT_W*t+:TRIT_W] =
            add3(seq[TRIT_W*(t-PK_PRBS_TAP)+:TRIT_W], seq[TRIT_W*(t-PK_PRBS_N)+:TRIT_W]);
      end
      burst_of = seq[STATE_W+:BURST_W];
    end
  endfunction

  // Column i is the burst of the unit state with s(i) = 1, so output trit k
  // is the sum over i of COEF(i, k) * s(i), mod 3.
  function automatic [COEF_W-1:0] coef_table;
    input integer columns;
    integer i;
    begin
      coef_table = {COEF_W{1'b0}};
      for (i = 0; i < columns; i = i + 1) begin
        coef_table[BURST_W*i+:BURST_W] =
            burst_of({{(STATE_W - TRIT_W) {1'b0}}, 2'd1} << (TRIT_W * i));
      end
    end
  endfunction

  localparam [COEF_W-1:0] COEF = coef_table(PK_PRBS_N);
  localparam [BURST_W-1:0] SEED_BURST = burst_of(SEED);

  // --------------------------------------------------------------------------
  // Unrolled step
  // --------------------------------------------------------------------------
  wire [BURST_W-1:0] word;
  wire [STATE_W-1:0] state_in;
  wire [BURST_W-1:0] word_next;

  // The last eight trits of a burst are the state for the next one
  assign state_in = word[BURST_W-1-:STATE_W];

  genvar k;
  genvar i;
  generate
    for (k = 0; k < PK_SYMS; k = k + 1) begin : g_trit
      wire [STATE_W-1:0] term;
      wire [        7:0] level1;
      wire [        3:0] level2;

      // Weight 2 negates a trit, which swaps the codes of 1 and 2
      for (i = 0; i < PK_PRBS_N; i = i + 1) begin : g_term
        localparam [TRIT_W-1:0] WEIGHT = COEF[BURST_W*i+TRIT_W*k+:TRIT_W];
        if (WEIGHT == 2'd1) begin : g_one
          assign term[TRIT_W*i+:TRIT_W] = state_in[TRIT_W*i+:TRIT_W];
        end else if (WEIGHT == 2'd2) begin : g_two
          assign term[TRIT_W*i+:TRIT_W] = {state_in[TRIT_W*i], state_in[TRIT_W*i+1]};
        end else begin : g_zero
          assign term[TRIT_W*i+:TRIT_W] = 2'd0;
        end
      end

      // Three levels of mod-3 adders
      assign level1[1:0]                 = add3(term[1:0], term[3:2]);
      assign level1[3:2]                 = add3(term[5:4], term[7:6]);
      assign level1[5:4]                 = add3(term[9:8], term[11:10]);
      assign level1[7:6]                 = add3(term[13:12], term[15:14]);
      assign level2[1:0]                 = add3(level1[1:0], level1[3:2]);
      assign level2[3:2]                 = add3(level1[5:4], level1[7:6]);
      assign word_next[TRIT_W*k+:TRIT_W] = add3(level2[1:0], level2[3:2]);
    end
  endgenerate

  // The seed is a constant, so a load takes its first burst from a table
  // and the seed write path holds no adder. The load comes late from the
  // command path, so it sets one flag that makes the word read as the seed
  // burst, and the word register itself never waits for it.
  reg [BURST_W-1:0] word_q;
  reg               seeded_q;

  assign word = seeded_q ? SEED_BURST : word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= SEED_BURST;
      seeded_q <= 1'b0;
    end else begin
      word_q   <= advance ? word_next : word;
      seeded_q <= load;
    end
  end

  // --------------------------------------------------------------------------
  // Symbol codes
  // --------------------------------------------------------------------------
  // Trit 0, 1, 2 are levels -1, 0, +1
  generate
    for (k = 0; k < PK_SYMS; k = k + 1) begin : g_sym
      assign sym[PK_SYM_W*k+:PK_SYM_W] = (word[TRIT_W*k+:TRIT_W] == 2'd2) ? PK_SYM_POS :
          (word[TRIT_W*k+:TRIT_W] == 2'd1) ? PK_SYM_ZERO : PK_SYM_NEG;
    end
  endgenerate

endmodule
