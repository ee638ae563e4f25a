// ============================================================================
// ncv_cov_dump.sv
// Coverage file writer bound into the testbench
// ============================================================================

module ncv_cov_dump;

  import "DPI-C" function void ncv_cov_write();

  // The harness calls final() before it destroys the model, so the counters
  // are still valid here.
  final ncv_cov_write();

endmodule

bind ncv_tb ncv_cov_dump u_cov_dump ();
