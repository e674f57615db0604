// ============================================================================
// pk_eye_chk.sv : eye scanner assertions
// ============================================================================

module pk_eye_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_abort,
    input logic        stop_now,
    input logic        eye_busy,
    input logic        eye_cmd_valid,
    input logic        eye_cmd_ready,
    input logic        eye_pat_valid,
    input logic        pat_mode_done,
    input logic        prb_en_q,
    input logic [12:0] prb_rxph_q,
    input logic [6:0]  prb_code_q,
    input logic        busy_sel,
    input logic        ram_we,
    input logic        reg_eye_rd,
    input logic        run_q,
    input logic        eye_done,
    input logic        eye_irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Command offer held until taken
  a_cmd_hold: assert property (
      eye_cmd_valid && !eye_cmd_ready && !seq_abort && !stop_now |=> eye_cmd_valid
  );

  // Pattern request held until done
  a_pat_hold: assert property (
      eye_pat_valid && !pat_mode_done && !seq_abort |=> eye_pat_valid
  );

  // A probe moves only while its lane has no burst in flight
  a_probe_idle: assert property (
      prb_en_q && $past(prb_en_q) &&
      ($changed(prb_rxph_q) || $changed(prb_code_q)) |-> $past(!busy_sel)
  );

  // A scan ends only once it has started, and every end interrupts
  a_done_run: assert property (eye_done |-> run_q);

  a_done_irq: assert property (eye_done |-> eye_irq);

  // Results are written only during a scan
  a_ram_scan: assert property (ram_we |-> eye_busy);

  // The register unit reads the RAM only between scans
  a_ram_read: assert property (reg_eye_rd |-> !eye_busy);

endmodule

bind pk_eye pk_eye_chk u_pk_eye_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_abort    (seq_abort),
    .stop_now       (stop_now),
    .eye_busy     (eye_busy),
    .eye_cmd_valid(eye_cmd_valid),
    .eye_cmd_ready(eye_cmd_ready),
    .eye_pat_valid(eye_pat_valid),
    .pat_mode_done(pat_mode_done),
    .prb_en_q     (prb_en_q),
    .prb_rxph_q   (prb_rxph_q),
    .prb_code_q   (prb_code_q),
    .busy_sel     (busy_sel),
    .ram_we       (ram_we),
    .reg_eye_rd   (reg_eye_rd),
    .run_q        (run_q),
    .eye_done     (eye_done),
    .eye_irq      (eye_irq)
);
