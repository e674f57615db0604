// ============================================================================
// tb_reset_x.v : synthesized slice leaving reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_reset_x;

  localparam integer RESET_CLOCKS = 8;
  localparam integer CHECK_CLOCKS = 64;

  // ==========================================================================
  // Clock, reset and idle inputs
  // ==========================================================================
  reg pk_clk = 1'b0;
  reg pk_rst_n = 1'b0;

  always #0.9375 pk_clk = ~pk_clk;

  wire          dfi_rddata_valid;
  wire [ 959:0] dfi_rddata;
  wire          dfi_rddata_err;
  wire          dfi_phyupd_req;
  wire [   1:0] dfi_phyupd_type;
  wire          dfi_init_complete;
  wire          dram_cmd_valid;
  wire [   2:0] dram_cmd_op;
  wire [  31:0] dram_cmd_addr;
  wire [1279:0] afe_tx_sym;
  wire          afe_tx_en;
  wire [ 107:0] afe_rx_pi;
  wire [  95:0] afe_tx_pi;
  wire [ 125:0] afe_thr_upper;
  wire [ 125:0] afe_thr_lower;
  wire [  17:0] afe_term_en;
  wire [  31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;

  pk_slice dut (
      .pk_clk           (pk_clk),
      .pk_rst_n         (pk_rst_n),
      .dfi_cmd_valid    (1'b0),
      .dfi_cmd_op       (3'd0),
      .dfi_cmd_addr     (32'd0),
      .dfi_wrdata_en    (1'b0),
      .dfi_wrdata       (960'd0),
      .dfi_rddata_en    (1'b0),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_err   (dfi_rddata_err),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_type  (dfi_phyupd_type),
      .dfi_phyupd_ack   (1'b0),
      .dfi_init_complete(dfi_init_complete),
      .dram_cmd_valid   (dram_cmd_valid),
      .dram_cmd_op      (dram_cmd_op),
      .dram_cmd_addr    (dram_cmd_addr),
      .afe_rx_sym       (1440'd0),
      .afe_tx_sym       (afe_tx_sym),
      .afe_tx_en        (afe_tx_en),
      .afe_rx_pi        (afe_rx_pi),
      .afe_tx_pi        (afe_tx_pi),
      .afe_thr_upper    (afe_thr_upper),
      .afe_thr_lower    (afe_thr_lower),
      .afe_term_en      (afe_term_en),
      .psel             (1'b0),
      .penable          (1'b0),
      .pwrite           (1'b0),
      .paddr            (16'd0),
      .pwdata           (32'd0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // The read data and transmit symbols are data paths, whose registers may
  // hold unknown values until written.
  localparam integer CONTROL_W = 1 + 1 + 1 + 2 + 1 + 1 + 3 + 32 + 1 + 108 + 96 + 126 + 126 + 18 +
      32 + 1 + 1 + 1;

  wire [CONTROL_W-1:0] control = {
    dfi_rddata_valid,
    dfi_rddata_err,
    dfi_phyupd_req,
    dfi_phyupd_type,
    dfi_init_complete,
    dram_cmd_valid,
    dram_cmd_op,
    dram_cmd_addr,
    afe_tx_en,
    afe_rx_pi,
    afe_tx_pi,
    afe_thr_upper,
    afe_thr_lower,
    afe_term_en,
    prdata,
    pready,
    pslverr,
    irq
  };

  // ==========================================================================
  // Reset and checks
  // ==========================================================================
  integer clock;
  integer bad_clocks;

  initial begin
    bad_clocks = 0;
    repeat (RESET_CLOCKS) @(posedge pk_clk);
    @(negedge pk_clk) pk_rst_n = 1'b1;

    for (clock = 0; clock < CHECK_CLOCKS; clock = clock + 1) begin
      @(negedge pk_clk);
      if (^control === 1'bx) begin
        bad_clocks = bad_clocks + 1;
        if (bad_clocks == 1) begin
          $display("clock %0d after reset, unknown outputs:", clock);
          if (^dfi_rddata_valid === 1'bx) $display("  dfi_rddata_valid");
          if (^dfi_rddata_err === 1'bx) $display("  dfi_rddata_err");
          if (^dfi_phyupd_req === 1'bx) $display("  dfi_phyupd_req");
          if (^dfi_phyupd_type === 1'bx) $display("  dfi_phyupd_type");
          if (^dfi_init_complete === 1'bx) $display("  dfi_init_complete");
          if (^dram_cmd_valid === 1'bx) $display("  dram_cmd_valid");
          if (^dram_cmd_op === 1'bx) $display("  dram_cmd_op");
          if (^dram_cmd_addr === 1'bx) $display("  dram_cmd_addr");
          if (^afe_tx_en === 1'bx) $display("  afe_tx_en");
          if (^afe_rx_pi === 1'bx) $display("  afe_rx_pi");
          if (^afe_tx_pi === 1'bx) $display("  afe_tx_pi");
          if (^afe_thr_upper === 1'bx) $display("  afe_thr_upper");
          if (^afe_thr_lower === 1'bx) $display("  afe_thr_lower");
          if (^afe_term_en === 1'bx) $display("  afe_term_en");
          if (^prdata === 1'bx) $display("  prdata");
          if (^pready === 1'bx) $display("  pready");
          if (^pslverr === 1'bx) $display("  pslverr");
          if (^irq === 1'bx) $display("  irq");
        end
      end
    end

    if (bad_clocks != 0) begin
      $error("%0d of %0d clocks after reset had unknown control outputs", bad_clocks, CHECK_CLOCKS);
    end else begin
      $display("every control output known for %0d clocks after reset", CHECK_CLOCKS);
    end
    $finish;
  end

endmodule
