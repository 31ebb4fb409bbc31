// =============================================================================
// fzo_tb_lpm_pkg.sv : low-order path monitor model for the top level
// =============================================================================

package fzo_tb_lpm_pkg;

  import fzo_pkg::*;
  import fzo_tb_pkg::byte_t;
  import fzo_tb_pkg::crc7;

  `include "lpm_model.svh"

endpackage
