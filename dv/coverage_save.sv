// ============================================================================
// coverage_save.sv : coverage file written when the model finishes
// ============================================================================

`ifndef PK_COVERAGE_TOP
`define PK_COVERAGE_TOP pk_slice
`endif

module pk_coverage_save;

  import "DPI-C" context function void pk_coverage_write(input string name);

  string test;
  string seed;

  // One file per run, named test.seed, so that parallel runs never share one
  final begin
    if (!$value$plusargs("test=%s", test)) test = "coverage";
    if (!$value$plusargs("seed=%s", seed)) seed = "1";
    pk_coverage_write({test, ".", seed, ".dat"});
  end

endmodule

bind `PK_COVERAGE_TOP pk_coverage_save u_pk_coverage_save ();
