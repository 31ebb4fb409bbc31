// =============================================================================
// fzo_tb_cov_pkg.sv : testbench event counts for the cover points
// =============================================================================

package fzo_tb_cov_pkg;

  // Faults that the tributary sink has found on the drop bus
  int unsigned trib_lost;
  int unsigned trib_repeated;
  int unsigned trib_misplaced;
  int unsigned trib_v1_faults;

  // Latency fits that met the single-delay criterion
  int unsigned latency_fits;

endpackage
