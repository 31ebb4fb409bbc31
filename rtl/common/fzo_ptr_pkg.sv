// =============================================================================
// fzo_ptr_pkg.sv : pointer interpreter geometry, counts and indications
// =============================================================================

package fzo_ptr_pkg;

  // ===========================================================================
  // SPE geometry
  // ===========================================================================

  localparam int unsigned SPE_COL_NUM = 87;
  localparam int unsigned SPE_ROW_NUM = 9;
  localparam int unsigned SPE_COL_W = 7;
  localparam int unsigned SPE_ROW_W = 4;

  // Offset of a concatenation indication
  localparam int unsigned OFF_CONC = 1023;

  // ===========================================================================
  // Persistence counts
  // ===========================================================================

  localparam int unsigned RUN_W = 2;
  localparam int unsigned LIMIT_W = 4;
  localparam int unsigned RUN_LIMIT = 3;
  localparam int unsigned LOP_LIMIT = 8;
  localparam int unsigned WIN_LIMIT = 8;

  typedef logic [RUN_W-1:0] fzo_ptr_run_t;
  typedef logic [LIMIT_W-1:0] fzo_ptr_limit_t;

  function automatic fzo_ptr_run_t run_up(fzo_ptr_run_t count);
    return (count == RUN_W'(RUN_LIMIT)) ? count : count + 1'b1;
  endfunction

  function automatic fzo_ptr_limit_t limit_up(fzo_ptr_limit_t count);
    return (count == LIMIT_W'(LOP_LIMIT)) ? count : count + 1'b1;
  endfunction

  // ===========================================================================
  // Indications
  // ===========================================================================

  typedef enum logic [2:0] {
    IND_AIS  = 3'd0,
    IND_NDF  = 3'd1,
    IND_NORM = 3'd2,
    IND_INC  = 3'd3,
    IND_DEC  = 3'd4,
    IND_NEW  = 3'd5,
    IND_CONC = 3'd6,
    IND_INV  = 3'd7
  } fzo_ptr_ind_e;

endpackage
