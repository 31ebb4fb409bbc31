// =============================================================================
// fzo_tx_pkg.sv : transmit front and pointer generator types
// =============================================================================

package fzo_tx_pkg;

  import fzo_pkg::*;

  // ===========================================================================
  // Pointer generator frame modes
  // ===========================================================================

  typedef enum logic [1:0] {
    MODE_PASS     = 2'd0,
    MODE_AIS      = 2'd1,
    MODE_UNEQ_SRC = 2'd2,
    MODE_UNEQ_OWN = 2'd3
  } fzo_tx_mode_e;

  // AIS-P frames sent between an own pointer and a source pointer
  localparam int unsigned BRIDGE_FRAMES = 3;

  // Slot entry, written at the slot's H1
  typedef struct packed {
    fzo_tx_mode_e mode;
    logic         src_ok;
    logic         mismatch;
    logic [1:0]   bridge;
  } fzo_tx_slot_t;

  // Low-order interpreter SLOT modes, copied for H4 regeneration
  typedef enum logic [1:0] {
    LO_MODE_NONE = 2'd0,
    LO_MODE_VT   = 2'd1,
    LO_MODE_TU3  = 2'd2,
    LO_MODE_TUG2 = 2'd3
  } fzo_tx_lo_mode_e;

  // ===========================================================================
  // Own pointer, offset 522 with NDF disabled
  // ===========================================================================

  localparam fzo_byte_t OWN_H1 = 8'h6A;
  localparam fzo_byte_t OWN_H2 = 8'h0A;
  localparam fzo_byte_t CONC_H1 = 8'h9B;
  localparam fzo_byte_t CONC_H2 = 8'hFF;
  localparam fzo_byte_t OWN_H3 = 8'h00;
  localparam fzo_byte_t ALL_ONES = 8'hFF;

  localparam int unsigned PAYLOAD_COL = 3;
  localparam int unsigned PTR_ROW = 3;
  localparam int unsigned H4_ROW = 5;
  localparam int unsigned STUFF_COL_A = 32;
  localparam int unsigned STUFF_COL_B = 61;

  // ===========================================================================
  // Events, pointer generator to registers
  // ===========================================================================

  localparam int unsigned PJC_W = 12;
  localparam int unsigned PJC_NUM = 4;

  // Justification counters of one head, index order of the count table
  localparam int unsigned PJC_GEN_INC = 3;
  localparam int unsigned PJC_GEN_DEC = 2;
  localparam int unsigned PJC_ADD_INC = 1;
  localparam int unsigned PJC_ADD_DEC = 0;

  typedef struct packed {
    logic          valid;
    fzo_word_idx_t word;
    logic          gen_inc;
    logic          gen_dec;
    logic          add_inc;
    logic          add_dec;
  } fzo_tx_pj_t;

  typedef struct packed {
    logic      valid;
    fzo_slot_t slot;
  } fzo_tx_mark_err_t;

endpackage
