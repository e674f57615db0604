// ============================================================================
// pk_pat_mrw.v : pattern mode requests and DRAM register loading
// ============================================================================

module pk_pat_mrw (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [     2:0] seq_owner,
    input  wire            cfg_agg_en,
    input  wire [    17:0] cfg_victim_mask,
    input  wire            thr_pat_valid,
    input  wire [     1:0] thr_pat_mode,
    input  wire            tim_pat_valid,
    input  wire [     1:0] tim_pat_mode,
    input  wire            eye_pat_valid,
    input  wire [     1:0] eye_pat_mode,
    input  wire            dft_pat_valid,
    input  wire [     1:0] dft_pat_mode,
    output reg             pat_mode_done,
    output reg             pat_cmd_valid,
    output wire [     2:0] pat_cmd_op,
    output reg  [    31:0] pat_cmd_addr,
    input  wire            pat_cmd_ready,
    output reg  [18*2-1:0] mode_src,
    output reg             mode_loop,
    output wire [    18:0] seed_load
);

  `include "pk_defs.vh"
  `include "pk_pat.vh"

  localparam integer RXL = PK_RX_LANES;
  localparam integer SRC_W = 2;
  localparam integer MR_DATA_W = 16;
  localparam integer MR_ADDR_W = 8;
  localparam integer FIXED_REGS = 5;
  localparam integer SEED_W = 16;

  // --------------------------------------------------------------------------
  // Register list, in the order the first load writes it
  // --------------------------------------------------------------------------
  localparam integer REG_TRAIN = 0;
  localparam integer REG_FIXED = 1;
  localparam integer REG_AGG_SEED = REG_FIXED + FIXED_REGS;
  localparam integer REG_SRC = REG_AGG_SEED + 1;
  localparam integer REG_SEED = REG_SRC + RXL;
  localparam integer REGS = REG_SEED + RXL;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CALC = 2'd1;
  localparam [1:0] ST_ISSUE = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // --------------------------------------------------------------------------
  // Owner's request
  // --------------------------------------------------------------------------
  reg       req_valid;
  reg [1:0] req_mode;

  always @(*) begin
    case (seq_owner)
      PK_OWN_THR: begin
        req_valid = thr_pat_valid;
        req_mode  = thr_pat_mode;
      end
      PK_OWN_TIM: begin
        req_valid = tim_pat_valid;
        req_mode  = tim_pat_mode;
      end
      PK_OWN_EYE: begin
        req_valid = eye_pat_valid;
        req_mode  = eye_pat_mode;
      end
      PK_OWN_DFT: begin
        req_valid = dft_pat_valid;
        req_mode  = dft_pat_mode;
      end
      default: begin
        req_valid = 1'b0;
        req_mode  = PK_PM_PRBS;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg     [      1:0] state;
  reg     [      2:0] cur_owner;
  reg     [      1:0] cur_mode;
  reg                 cur_agg_en;
  reg     [  RXL-1:0] cur_victim;
  reg     [ REGS-1:0] held_ok;
  reg     [ REGS-1:0] dirty;
  reg     [ REGS-1:0] sel;

  wire                take = pat_cmd_valid && pat_cmd_ready;
  reg                 taken_q;
  wire                want_loop = (cur_mode == PK_PM_LOOP);
  reg     [RXL*2-1:0] want_src;
  wire    [ REGS-1:0] stale;
  wire    [ REGS-1:0] first;
  reg     [     31:0] payload;

  // Wanted source of every lane
  integer             l;
  always @(*) begin
    for (l = 0; l < RXL; l = l + 1) begin
      if (cur_mode == PK_PM_FRAME) begin
        want_src[SRC_W*l+:SRC_W] = PK_SRC_FIXED;
      end else if ((cur_mode == PK_PM_AGG || cur_agg_en) && !cur_victim[l]) begin
        want_src[SRC_W*l+:SRC_W] = PK_SRC_AGG;
      end else begin
        want_src[SRC_W*l+:SRC_W] = PK_SRC_PRBS;
      end
    end
  end

  // Registers the DRAM does not hold as wanted
  genvar r;
  generate
    assign stale[REG_TRAIN] = !held_ok[REG_TRAIN] || (mode_loop != want_loop);
    for (r = 0; r < FIXED_REGS; r = r + 1) begin : g_stale_fixed
      assign stale[REG_FIXED+r] = !held_ok[REG_FIXED+r];
    end
    assign stale[REG_AGG_SEED] = !held_ok[REG_AGG_SEED];
    for (r = 0; r < RXL; r = r + 1) begin : g_stale_lane
      assign stale[REG_SRC+r]  = !held_ok[REG_SRC+r] ||
          (mode_src[SRC_W*r+:SRC_W] != want_src[SRC_W*r+:SRC_W]);
      assign stale[REG_SEED+r] = !held_ok[REG_SEED+r];
    end
  endgenerate

  // Bits above the lowest set bit, by a prefix OR
  function automatic [REGS-1:0] above_one;
    input [REGS-1:0] value;
    reg     [REGS-1:0] below;
    integer            step;
    begin
      below = value << 1;
      for (step = 1; step < REGS; step = step * 2) begin
        below = below | (below << step);
      end
      above_one = below;
    end
  endfunction

  // Lowest pending register
  function automatic [REGS-1:0] lowest_one;
    input [REGS-1:0] value;
    begin
      lowest_one = value & ~above_one(value);
    end
  endfunction

  // The registers still to write are those of the set above the one last
  // written, so the set itself is not rewritten as each write goes out.
  wire [REGS-1:0] pending = (sel == {REGS{1'b0}}) ? dirty : dirty & above_one(sel);

  assign first = lowest_one(pending);

  // --------------------------------------------------------------------------
  // MRW payload of the selected register
  // --------------------------------------------------------------------------
  function automatic [31:0] mrw;
    input [MR_ADDR_W-1:0] address;
    input [MR_DATA_W-1:0] data;
    begin
      mrw = ({{(PK_ADDR_W - MR_ADDR_W) {1'b0}}, address} << PK_MRW_ADDR_LSB) |
          {{(PK_ADDR_W - MR_DATA_W) {1'b0}}, data};
    end
  endfunction

  integer w;
  always @(*) begin
    payload = {PK_ADDR_W{1'b0}};
    if (first[REG_TRAIN]) begin
      payload = payload | mrw(PK_MR_TRAIN, {{(MR_DATA_W - 1) {1'b0}}, want_loop});
    end
    for (w = 0; w < FIXED_REGS; w = w + 1) begin
      if (first[REG_FIXED+w]) begin
        payload = payload |
            mrw(PK_MR_FIXED0 + w[MR_ADDR_W-1:0], PK_PAT_FRAME[MR_DATA_W*w+:MR_DATA_W]);
      end
    end
    if (first[REG_AGG_SEED]) begin
      payload = payload | mrw(PK_MR_AGGSEED, PK_PAT_SEED_AGG);
    end
    for (w = 0; w < RXL; w = w + 1) begin
      if (first[REG_SRC+w]) begin
        payload = payload | mrw(PK_MR_SRC0 + w[MR_ADDR_W-1:0],
                                {{(MR_DATA_W - SRC_W) {1'b0}}, want_src[SRC_W*w+:SRC_W]});
      end
      if (first[REG_SEED+w]) begin
        payload = payload | mrw(PK_MR_SEED0 + w[MR_ADDR_W-1:0], PK_PAT_SEED_RX[SEED_W*w+:SEED_W]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request sequence
  // --------------------------------------------------------------------------
  // A request whose engine lost the bus or dropped its valid still finishes
  // its writes, so the held copy stays true, but it gets no done.
  wire any_dirty = |pending;

  // The ready comes late, combinationally from the PHY-update acknowledge
  // through the sequencer's arbitration, so only the valid and one flag take
  // it. The next write is chosen in the clock after a take, which costs one
  // idle clock between writes.
  wire issue_go = (state == ST_ISSUE) && !pat_cmd_valid;
  wire issue_end = issue_go && !any_dirty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      cur_owner  <= PK_OWN_NONE;
      cur_mode   <= PK_PM_PRBS;
      cur_agg_en <= 1'b0;
      cur_victim <= {RXL{1'b0}};
    end else begin
      case (state)
        ST_IDLE: begin
          if (req_valid) begin
            state      <= ST_CALC;
            cur_owner  <= seq_owner;
            cur_mode   <= req_mode;
            cur_agg_en <= cfg_agg_en;
            cur_victim <= cfg_victim_mask;
          end
        end
        ST_CALC: begin
          state <= ST_ISSUE;
        end
        ST_ISSUE: begin
          if (issue_end) state <= ST_DONE;
        end
        default: begin
          // The engine drops its valid in the clock after done
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Each register of the set is written once, lowest first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty         <= {REGS{1'b0}};
      sel           <= {REGS{1'b0}};
      pat_cmd_valid <= 1'b0;
      pat_cmd_addr  <= {PK_ADDR_W{1'b0}};
      pat_mode_done <= 1'b0;
      taken_q       <= 1'b0;
    end else begin
      taken_q <= take;
      if (state == ST_CALC) begin
        dirty <= stale;
      end
      if (issue_go) begin
        sel           <= first;
        pat_cmd_valid <= any_dirty;
      end else if (take) begin
        pat_cmd_valid <= 1'b0;
      end
      if (issue_go && any_dirty) begin
        pat_cmd_addr <= payload;
      end
      pat_mode_done <= issue_end && req_valid && (seq_owner == cur_owner);
    end
  end

  // --------------------------------------------------------------------------
  // Copy of what the DRAM holds
  // --------------------------------------------------------------------------
  // The sequencer writes MR3 itself while it owns the bus, so the copy of MR3
  // is dropped then and the next request writes it again.
  integer h;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_ok   <= {REGS{1'b0}};
      mode_loop <= 1'b0;
      mode_src  <= {RXL * SRC_W{1'b0}};
    end else begin
      if (taken_q) begin
        held_ok <= held_ok | sel;
        if (sel[REG_TRAIN]) begin
          mode_loop <= want_loop;
        end
        for (h = 0; h < RXL; h = h + 1) begin
          if (sel[REG_SRC+h]) begin
            mode_src[SRC_W*h+:SRC_W] <= want_src[SRC_W*h+:SRC_W];
          end
        end
      end
      if (seq_owner == PK_OWN_SEQ) begin
        held_ok[REG_TRAIN] <= 1'b0;
        mode_loop          <= 1'b0;
      end
    end
  end

  // A seed write restarts the checker's copy of that generator
  assign seed_load  = taken_q ? {sel[REG_AGG_SEED], sel[REG_SEED+:RXL]} : {(RXL + 1) {1'b0}};

  assign pat_cmd_op = PK_OP_MRW;

endmodule
