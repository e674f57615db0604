// ============================================================================
// pk_cod_wq_prop.sv : formal wrapper of the write-CRC queue
// ============================================================================

module pk_cod_wq_prop #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 3,
    parameter int BANKS = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [BANKS*WIDTH-1:0] push_data,
    input logic                   pop,
    input logic                   flush
);

  localparam int DATA_W = BANKS * WIDTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [DATA_W-1:0] head;
  logic              empty;
  logic              overflow;
  logic              underflow;

  pk_cod_wq #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .BANKS (BANKS)
  ) u_dut (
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

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  // Entry 0 is the oldest. A pop takes entry 0 only when the queue held
  // something at the start of the clock, and a push fills the first free
  // entry after the pop. A flush discards every entry, and a push of the
  // same clock with them.
  logic [DATA_W-1:0] ref_q[DEPTH];
  logic [COUNT_W-1:0] ref_count_q;

  wire ref_empty = ref_count_q == 0;
  wire ref_full = ref_count_q == COUNT_W'(DEPTH);
  wire ref_pop = pop && !ref_empty;
  wire ref_push = push && (!ref_full || ref_pop);

  logic [COUNT_W-1:0] ref_kept;
  assign ref_kept = ref_count_q - COUNT_W'(ref_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (ref_pop && k + 1 < DEPTH) ref_q[k] <= ref_q[k+1];
        if (ref_push && ref_kept == COUNT_W'(k)) ref_q[k] <= push_data;
      end
      ref_count_q <= flush ? '0 : ref_kept + COUNT_W'(ref_push);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Oldest entry at the head, each entry once
      a_fifo_order : assert (ref_empty || head == ref_q[0]);

      // Level: nothing lost, nothing invented
      a_empty : assert (empty == ref_empty);

      // A push into a full queue without a pop is dropped and flagged
      a_overflow : assert (overflow == (push && ref_full && !pop));

      // A pop of an empty queue is ignored and flagged
      a_underflow : assert (underflow == (pop && ref_empty));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_full_push_pop : cover (ref_full && push && pop);
      c_overflow : cover (overflow);
      c_flush : cover (flush && push && ref_count_q > 1);
    end
  end

endmodule
