// ============================================================================
// pk_aln_rx.v : RX input register, word window and position select
// ============================================================================

module pk_aln_rx (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1439:0] afe_rx_sym,
    input  wire [ 125:0] upd_rx_pos,
    output wire [1439:0] aln_rx_sym,
    output wire [1439:0] aln_raw_sym
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer WW = PK_WORD_W;
  localparam integer SW = PK_SYM_W;
  localparam integer PW = PK_POS_W;

  // Coarse steps of eight symbols, then a fine shift of 0 to 7
  localparam integer FINE_W = 3;
  localparam integer COARSE_W = PW - FINE_W;
  localparam integer FINE_SYMS = 1 << FINE_W;
  localparam integer COARSE_STEPS = (PK_POS_MAX >> FINE_W) + 1;
  localparam integer COARSE_SYMS = PK_SYMS + FINE_SYMS;
  localparam integer COARSE_BITS = COARSE_SYMS * SW;
  localparam integer STEP_BITS = FINE_SYMS * SW;
  localparam integer WIN_BITS = PK_WIN_SYMS * SW;
  localparam integer WIN_PAD_BITS = (COARSE_STEPS - 1) * STEP_BITS + COARSE_BITS;

  // ==========================================================================
  // Position delay
  // ==========================================================================
  // A position reaches the window two clocks after the PI code that came
  // with it. A read with a trained gate is then framed with the position of
  // a clock inside its pin interval, so the pin hold covers its framing.
  reg [RXL*PW-1:0] pos_d1;
  reg [RXL*PW-1:0] pos_d2;
  reg [RXL*PW-1:0] pos_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_d1 <= {RXL * PW{1'b0}};
      pos_d2 <= {RXL * PW{1'b0}};
      pos_s0 <= {RXL * PW{1'b0}};
    end else begin
      pos_d1 <= upd_rx_pos;
      pos_d2 <= pos_d1;
      pos_s0 <= pos_d2;
    end
  end

  genvar l;

  generate
    for (l = 0; l < RXL; l = l + 1) begin : g_lane

      // ======================================================================
      // Input register and older words
      // ======================================================================
      reg [WW-1:0] raw_s0;
      reg [WW-1:0] old1_s0;
      reg [WW-1:0] old2_s0;

      always @(posedge clk) begin
        raw_s0  <= afe_rx_sym[l*WW+:WW];
        old1_s0 <= raw_s0;
        old2_s0 <= old1_s0;
      end

      wire [          PW-1:0] lane_pos = pos_s0[l*PW+:PW];

      // Oldest symbol at the bottom, padded to the last coarse step
      wire [WIN_PAD_BITS-1:0] window;

      assign window = {{(WIN_PAD_BITS - WIN_BITS) {1'b0}}, raw_s0, old1_s0, old2_s0};

      // ======================================================================
      // Stage 1: coarse shift
      // ======================================================================
      reg     [COARSE_BITS-1:0] coarse_d;
      reg     [COARSE_BITS-1:0] coarse_s1;
      reg     [     FINE_W-1:0] fine_s1;
      integer                   step;

      always @(*) begin
        coarse_d = {COARSE_BITS{1'b0}};
        for (step = 0; step < COARSE_STEPS; step = step + 1) begin
          if (lane_pos[PW-1:FINE_W] == step[COARSE_W-1:0]) begin
            coarse_d = window[step*STEP_BITS+:COARSE_BITS];
          end
        end
      end

      always @(posedge clk) begin
        coarse_s1 <= coarse_d;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fine_s1 <= {FINE_W{1'b0}};
        end else begin
          fine_s1 <= lane_pos[FINE_W-1:0];
        end
      end

      // ======================================================================
      // Stage 2: fine shift
      // ======================================================================
      reg [WW-1:0] framed_s2;

      always @(posedge clk) begin
        framed_s2 <= coarse_s1[fine_s1*SW+:WW];
      end

      assign aln_raw_sym[l*WW+:WW] = raw_s0;
      assign aln_rx_sym[l*WW+:WW]  = framed_s2;

    end
  endgenerate

endmodule
