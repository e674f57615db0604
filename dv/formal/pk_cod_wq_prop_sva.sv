// ============================================================================
// pk_cod_wq_prop_sva.sv : write-CRC queue order and flag assertions
// ============================================================================

module pk_cod_wq_prop_sva #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 16,
    parameter int BANKS = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [BANKS*WIDTH-1:0] push_data,
    input logic                   pop,
    input logic                   flush,
    input logic [BANKS*WIDTH-1:0] head,
    input logic                   empty,
    input logic                   overflow,
    input logic                   underflow
);

  localparam int DATA_W = BANKS * WIDTH;

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  // Entry 0 is the oldest. A pop takes entry 0 only when the queue held
  // something at the start of the clock, and a push fills the first free
  // entry after the pop. A flush discards every entry, and a push of the
  // same clock with them.
  logic [DATA_W-1:0] ref_q[DEPTH];
  int                ref_count_q;

  wire ref_empty = ref_count_q == 0;
  wire ref_full = ref_count_q == DEPTH;
  wire ref_pop = pop && !ref_empty;
  wire ref_push = push && (!ref_full || ref_pop);

  int ref_kept;
  assign ref_kept = ref_count_q - int'(ref_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= 0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (ref_pop && k + 1 < DEPTH) ref_q[k] <= ref_q[k+1];
        if (ref_push && ref_kept == k) ref_q[k] <= push_data;
      end
      ref_count_q <= flush ? 0 : ref_kept + int'(ref_push);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Oldest entry at the head, each entry once
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_empty |-> head == ref_q[0]);

  // Level: nothing lost, nothing invented
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == ref_empty);

  // A push into a full queue without a pop is dropped and flagged
  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && ref_full && !pop |-> overflow);

  a_overflow_only :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> push && ref_full && !pop);

  // A pop of an empty queue is ignored and flagged
  a_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop && ref_empty |-> underflow);

  a_underflow_only :
  assert property (@(posedge clk) disable iff (!rst_n) underflow |-> pop && ref_empty);

endmodule

bind pk_cod_wq pk_cod_wq_prop_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .BANKS (BANKS)
) u_pk_cod_wq_prop_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .pop       (pop),
    .flush     (flush),
    .head      (head),
    .empty     (empty),
    .overflow  (overflow),
    .underflow (underflow)
);
