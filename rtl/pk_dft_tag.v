// ============================================================================
// pk_dft_tag.v : drift tracker queue of burst tags
// ============================================================================

module pk_dft_tag (
    input wire clk,
    input wire rst_n,

    // Bursts and results
    input wire       take_rd,
    input wire [2:0] push_tag,
    input wire       abort_now,
    input wire       pat_res_valid,

    // Queue state and result slots
    output wire q_empty,
    output wire add_centre,
    output wire add_loop,
    output wire add_plus,
    output wire add_minus
);

  `include "pk_dft.vh"

  localparam integer TAG_W = PK_DFT_TAG_W;
  localparam [TAG_W-1:0] TAG_IGNORE = PK_DFT_TAG_IGNORE;
  localparam [TAG_W-1:0] TAG_CENTRE = PK_DFT_TAG_CENTRE;
  localparam [TAG_W-1:0] TAG_LOOP = PK_DFT_TAG_LOOP;
  localparam [TAG_W-1:0] TAG_PLUS = PK_DFT_TAG_PLUS;
  localparam [TAG_W-1:0] TAG_MINUS = PK_DFT_TAG_MINUS;

  localparam integer Q_DEPTH = 16;
  localparam integer Q_PTR_W = 4;

  // ==========================================================================
  // Queue of burst tags
  // ==========================================================================
  // One tag per RDTR in issue order. Results come back in the same order,
  // so the head names the slot of every result. An abort turns every tag in
  // flight into IGNORE.
  reg [TAG_W*Q_DEPTH-1:0] tag_mem_q;
  reg [Q_DEPTH-1:0] tag_live_q;
  reg [Q_PTR_W-1:0] wr_ptr_q;
  reg [Q_PTR_W-1:0] rd_ptr_q;
  reg [Q_PTR_W:0] q_count_q;
  reg [TAG_W-1:0] head_tag_q;

  wire pop = pat_res_valid && !q_empty;

  // Head of the next clock, picked from both candidates after the pop
  wire [Q_PTR_W-1:0] rd_next = rd_ptr_q + 1'b1;
  wire [Q_PTR_W-1:0] head_ptr = pop ? rd_next : rd_ptr_q;
  wire [TAG_W-1:0] tag_here = tag_live_q[rd_ptr_q] ? tag_mem_q[TAG_W*rd_ptr_q+:TAG_W] : TAG_IGNORE;
  wire [TAG_W-1:0] tag_after = tag_live_q[rd_next] ? tag_mem_q[TAG_W*rd_next+:TAG_W] : TAG_IGNORE;
  wire head_push = take_rd && (wr_ptr_q == head_ptr);
  wire [TAG_W-1:0] head_d = head_push ? push_tag : pop ? tag_after : tag_here;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_mem_q  <= {TAG_W * Q_DEPTH{1'b0}};
      tag_live_q <= {Q_DEPTH{1'b0}};
      wr_ptr_q   <= {Q_PTR_W{1'b0}};
      rd_ptr_q   <= {Q_PTR_W{1'b0}};
      q_count_q  <= {(Q_PTR_W + 1) {1'b0}};
      head_tag_q <= TAG_IGNORE;
    end else begin
      if (abort_now) begin
        tag_live_q <= {Q_DEPTH{1'b0}};
        head_tag_q <= TAG_IGNORE;
      end else begin
        if (take_rd) begin
          tag_mem_q[TAG_W*wr_ptr_q+:TAG_W] <= push_tag;
          tag_live_q[wr_ptr_q]             <= 1'b1;
        end
        head_tag_q <= head_d;
      end

      if (take_rd) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_next;

      if (take_rd && !pop) begin
        q_count_q <= q_count_q + 1'b1;
      end else if (pop && !take_rd) begin
        q_count_q <= q_count_q - 1'b1;
      end
    end
  end

  assign q_empty    = q_count_q == {(Q_PTR_W + 1) {1'b0}};
  assign add_centre = pop && (head_tag_q == TAG_CENTRE);
  assign add_loop   = pop && (head_tag_q == TAG_LOOP);
  assign add_plus   = pop && (head_tag_q == TAG_PLUS);
  assign add_minus  = pop && (head_tag_q == TAG_MINUS);

endmodule
