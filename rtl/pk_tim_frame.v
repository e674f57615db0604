// ============================================================================
// pk_tim_frame.v : burst start search on a framing burst
// ============================================================================

module pk_tim_frame (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          arm,
    input  wire          aln_rx_valid,
    input  wire [   1:0] aln_rx_tag,
    input  wire [1439:0] aln_rx_sym,
    output reg           cand_valid,
    output reg  [  17:0] cand_seen,
    output reg  [ 125:0] cand_pos
);

  `include "pk_defs.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer CNT_W = 6;

  // The burst is searched with every lane at the middle start
  localparam integer DETECT_POS = PK_POS_MAX / 2;

  // --------------------------------------------------------------------------
  // Stage 1: idle symbols of the armed burst
  // --------------------------------------------------------------------------
  // The framing pattern holds no middle-level symbol, so the middle level
  // marks the idle line before or after the burst.
  reg                       armed;
  reg                       valid_s1;
  reg     [RXL*PK_SYMS-1:0] idle_s1;
  wire                      capture = armed && aln_rx_valid && (aln_rx_tag == PK_TAG_TRAIN);

  integer                   l;
  integer                   j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed    <= 1'b0;
      valid_s1 <= 1'b0;
      idle_s1  <= {RXL * PK_SYMS{1'b0}};
    end else begin
      valid_s1 <= capture;
      if (arm) begin
        armed <= 1'b1;
      end else if (capture) begin
        armed <= 1'b0;
      end
      if (capture) begin
        for (l = 0; l < RXL; l = l + 1) begin
          for (j = 0; j < PK_SYMS; j = j + 1) begin
            idle_s1[PK_SYMS*l+j] <= (aln_rx_sym[PK_WORD_W*l+PK_SYM_W*j+:PK_SYM_W] == PK_SYM_ZERO);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: idle symbols ahead of and behind the burst
  // --------------------------------------------------------------------------
  // Index of the first burst symbol by a prefix OR and a one-hot encode,
  // so the depth grows with the log of the word
  function automatic [CNT_W-1:0] lead_count;
    input [PK_SYMS-1:0] idle;
    reg     [PK_SYMS-1:0] burst;
    reg     [PK_SYMS-1:0] seen;
    reg     [PK_SYMS-1:0] first;
    integer               step;
    integer               b;
    begin
      burst = ~idle;
      seen  = burst;
      for (step = 1; step < PK_SYMS; step = step * 2) begin
        seen = seen | (seen << step);
      end
      first      = burst & ~(seen << 1);
      lead_count = {CNT_W{1'b0}};
      for (b = 0; b < PK_SYMS; b = b + 1) begin
        lead_count = lead_count | (first[b] ? b[CNT_W-1:0] : {CNT_W{1'b0}});
      end
      if (!seen[PK_SYMS-1]) begin
        lead_count = PK_SYMS[CNT_W-1:0];
      end
    end
  endfunction

  function automatic [PK_SYMS-1:0] reversed;
    input [PK_SYMS-1:0] value;
    integer b;
    begin
      for (b = 0; b < PK_SYMS; b = b + 1) begin
        reversed[b] = value[PK_SYMS-1-b];
      end
    end
  endfunction

  reg                 valid_s2;
  reg [RXL*CNT_W-1:0] lead_s2;
  reg [RXL*CNT_W-1:0] trail_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      lead_s2  <= {RXL * CNT_W{1'b0}};
      trail_s2 <= {RXL * CNT_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        for (l = 0; l < RXL; l = l + 1) begin
          lead_s2[CNT_W*l+:CNT_W]  <= lead_count(idle_s1[PK_SYMS*l+:PK_SYMS]);
          trail_s2[CNT_W*l+:CNT_W] <= lead_count(reversed(idle_s1[PK_SYMS*l+:PK_SYMS]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: start that frames the burst from its first symbol
  // --------------------------------------------------------------------------
  // Idle ahead of the burst means it arrived late by that many symbols, idle
  // behind it means it arrived early.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_seen  <= {RXL{1'b0}};
      cand_pos   <= {RXL * PK_POS_W{1'b0}};
    end else begin
      cand_valid <= valid_s2;
      if (valid_s2) begin
        for (l = 0; l < RXL; l = l + 1) begin
          cand_seen[l] <= (lead_s2[CNT_W*l+:CNT_W] != PK_SYMS[CNT_W-1:0]);
          if (lead_s2[CNT_W*l+:CNT_W] != {CNT_W{1'b0}}) begin
            cand_pos[PK_POS_W*l+:PK_POS_W] <= DETECT_POS[PK_POS_W-1:0] +
                {1'b0, lead_s2[CNT_W*l+:CNT_W]};
          end else begin
            cand_pos[PK_POS_W*l+:PK_POS_W] <= DETECT_POS[PK_POS_W-1:0] -
                {1'b0, trail_s2[CNT_W*l+:CNT_W]};
          end
        end
      end
    end
  end

endmodule
