// ============================================================================
// pk_pat_cnt.v : per-lane burst compare and error counts
// ============================================================================

module pk_pat_cnt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en_s0,
    input  wire        en_s1,
    input  wire        en_s2,
    input  wire [79:0] rx_sym,
    input  wire [79:0] exp_sym,
    output reg  [ 5:0] sym_err,
    output reg  [ 5:0] up_err,
    output reg  [ 5:0] lo_err
);

  `include "pk_defs.vh"

  localparam integer GROUP = 8;
  localparam integer GROUPS = PK_SYMS / GROUP;
  localparam integer PART_W = 4;

  function automatic [PART_W-1:0] ones;
    input [GROUP-1:0] value;
    integer b;
    begin
      ones = {PART_W{1'b0}};
      for (b = 0; b < GROUP; b = b + 1) begin
        ones = ones + {{(PART_W - 1) {1'b0}}, value[b]};
      end
    end
  endfunction

  function automatic [PK_ERRCNT_W-1:0] total;
    input [GROUPS*PART_W-1:0] parts;
    integer g;
    begin
      total = {PK_ERRCNT_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        total = total + {{(PK_ERRCNT_W - PART_W) {1'b0}}, parts[PART_W*g+:PART_W]};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: bit differences
  // --------------------------------------------------------------------------
  // A bubble differs from every sent level in the bit that it gets wrong
  reg     [PK_SYMS-1:0] up_diff_s1;
  reg     [PK_SYMS-1:0] lo_diff_s1;

  integer               j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_diff_s1 <= {PK_SYMS{1'b0}};
      lo_diff_s1 <= {PK_SYMS{1'b0}};
    end else if (en_s0) begin
      for (j = 0; j < PK_SYMS; j = j + 1) begin
        up_diff_s1[j] <= rx_sym[PK_SYM_W*j+1] ^ exp_sym[PK_SYM_W*j+1];
        lo_diff_s1[j] <= rx_sym[PK_SYM_W*j] ^ exp_sym[PK_SYM_W*j];
      end
    end
  end

  wire    [      PK_SYMS-1:0] sym_diff_s1 = up_diff_s1 | lo_diff_s1;

  // --------------------------------------------------------------------------
  // Stage 2: counts of eight
  // --------------------------------------------------------------------------
  reg     [GROUPS*PART_W-1:0] sym_part_s2;
  reg     [GROUPS*PART_W-1:0] up_part_s2;
  reg     [GROUPS*PART_W-1:0] lo_part_s2;

  integer                     g;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_part_s2 <= {GROUPS * PART_W{1'b0}};
      up_part_s2  <= {GROUPS * PART_W{1'b0}};
      lo_part_s2  <= {GROUPS * PART_W{1'b0}};
    end else if (en_s1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        sym_part_s2[PART_W*g+:PART_W] <= ones(sym_diff_s1[GROUP*g+:GROUP]);
        up_part_s2[PART_W*g+:PART_W]  <= ones(up_diff_s1[GROUP*g+:GROUP]);
        lo_part_s2[PART_W*g+:PART_W]  <= ones(lo_diff_s1[GROUP*g+:GROUP]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: burst totals
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_err <= {PK_ERRCNT_W{1'b0}};
      up_err  <= {PK_ERRCNT_W{1'b0}};
      lo_err  <= {PK_ERRCNT_W{1'b0}};
    end else if (en_s2) begin
      sym_err <= total(sym_part_s2);
      up_err  <= total(up_part_s2);
      lo_err  <= total(lo_part_s2);
    end
  end

endmodule
