// =============================================================================
// fzo_rx_hpi_pkg.sv : pointer interpreter records and SPE geometry
// =============================================================================

package fzo_rx_hpi_pkg;

  import fzo_pkg::*;
  import fzo_ptr_pkg::*;

  // ===========================================================================
  // Pointer and SPE geometry
  // ===========================================================================

  localparam int unsigned OFF_W = 10;
  localparam int unsigned OFF_MAX = 782;
  localparam int unsigned STUFF_COL_A = 29;
  localparam int unsigned STUFF_COL_B = 58;

  typedef logic [OFF_W-1:0] fzo_hpi_off_t;
  typedef logic [SPE_COL_W-1:0] fzo_hpi_col_t;
  typedef logic [SPE_ROW_W-1:0] fzo_hpi_row_t;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Machine record of one slot. new_cnt also counts conc_ind runs of a member.
  typedef struct packed {
    fzo_ptr_state_e state;
    fzo_hpi_off_t   off;
    fzo_hpi_off_t   cand;
    fzo_ptr_run_t   ais_cnt;
    fzo_ptr_limit_t inv_cnt;
    fzo_ptr_limit_t ndf_cnt;
    fzo_ptr_run_t   new_cnt;
    fzo_ptr_run_t   val_run;
    fzo_ptr_limit_t win_cnt;
    fzo_ptr_run_t   ci_run;
    fzo_ptr_run_t   nci_run;
    logic           ci;
    logic           member;
  } fzo_hpi_rec_t;

  localparam fzo_hpi_rec_t REC_RESET = '{
      state: PTR_LOP,
      off: '0,
      cand: '0,
      ais_cnt: '0,
      inv_cnt: '0,
      ndf_cnt: '0,
      new_cnt: '0,
      val_run: '0,
      win_cnt: '0,
      ci_run: '0,
      nci_run: '0,
      ci: 1'b0,
      member: 1'b0
  };

  // Start of a pointer frame, made from the decision at H2 and used at H3
  typedef struct packed {
    fzo_hpi_row_t row;
    fzo_hpi_col_t col;
    logic         inc;
    logic         dec;
    logic         ndf;
  } fzo_hpi_start_t;

  // Running SPE position of one slot
  typedef struct packed {
    fzo_hpi_row_t row;
    fzo_hpi_col_t col;
    logic         stuff;
  } fzo_hpi_pos_t;

  // Role of a slot in its concatenation group
  typedef struct packed {
    fzo_conc_e         level;
    logic              member;
    logic              fstuff;
    logic [STS3_W-1:0] head;
    fzo_path_t         path;
  } fzo_hpi_role_t;

  function automatic logic is_lop(fzo_ptr_state_e state);
    return (state == PTR_LOP) || (state == PTR_LOPC);
  endfunction

  function automatic logic is_ais(fzo_ptr_state_e state);
    return (state == PTR_AIS) || (state == PTR_AISC);
  endfunction

endpackage
