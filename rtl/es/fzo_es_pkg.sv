// =============================================================================
// fzo_es_pkg.sv : elastic store internal types
// =============================================================================

package fzo_es_pkg;

  import fzo_pkg::*;

  localparam int unsigned PTR_VAL_W = 10;
  localparam int unsigned PTR_MAX = 782;
  localparam int unsigned Q_H3 = 782;
  localparam int unsigned PAYLOAD_COL = 3;
  localparam int unsigned PTR_ROW = 3;
  localparam int unsigned ENTRY_W = BYTE_W + 2;

  typedef logic [PTR_VAL_W-1:0] fzo_es_ptr_t;

  // Re-centre causes, one-hot
  localparam int unsigned CAUSE_W = 4;
  localparam int unsigned CAUSE_OVF = 0;
  localparam int unsigned CAUSE_UNF = 1;
  localparam int unsigned CAUSE_STRUCT = 2;
  localparam int unsigned CAUSE_CLEAR = 3;
  typedef logic [CAUSE_W-1:0] fzo_es_cause_t;

  // System word position, one per system word cycle
  typedef struct packed {
    logic          valid;
    logic          fs;
    logic          open;
    fzo_row_t      row;
    fzo_col_t      col;
    fzo_word_idx_t word_idx;
    fzo_es_ptr_t   q;
    logic          toh;
    logic          h1;
    logic          h2;
    logic          h3;
    logic          q0;
  } fzo_es_pos_t;

  // Frame state of a group head, decided at its H1
  typedef struct packed {
    fzo_es_ptr_t ptr;
    fzo_es_ptr_t ptr_tx;
    logic        ais;
    logic        inc;
    logic        dec;
    logic        ndf;
    logic [1:0]  quiet;
  } fzo_es_frame_t;

  // J1 search state of a group head
  typedef struct packed {
    logic        ndf_pend;
    logic        fresh;
    logic        acq;
    fzo_es_ptr_t ptr_new;
  } fzo_es_j1_t;

  // Byte format of one lane, read side to drop formatter
  typedef struct packed {
    logic        head;
    logic        toh;
    logic        h1;
    logic        h2;
    logic        h3;
    logic        stuff;
    logic        rd;
    logic        ais;
    logic        ndf;
    fzo_es_ptr_t ptr_tx;
  } fzo_es_fmt_t;

  typedef struct packed {
    logic                       valid;
    logic                       fs;
    logic                       open;
    fzo_es_fmt_t [LANE_NUM-1:0] lane;
  } fzo_es_fmt_word_t;

  // Re-centre request or event of one group
  typedef struct packed {
    logic          valid;
    logic          silent;
    fzo_slot_t     head;
    fzo_es_cause_t cause;
  } fzo_es_recentre_t;

  // Justification of one head, generated or detected
  typedef struct packed {
    logic          inc;
    logic          dec;
    fzo_word_idx_t word;
  } fzo_es_pj_t;

  // Justification counters of one path
  localparam int unsigned PJC_W = 12;

  typedef struct packed {
    logic [PJC_W-1:0] ppjc_gen;
    logic [PJC_W-1:0] npjc_gen;
    logic [PJC_W-1:0] ppjc_det;
    logic [PJC_W-1:0] npjc_det;
  } fzo_es_pjc_t;

  // Head slot of a slot for a concatenation
  function automatic fzo_slot_t head_mask(fzo_conc_e conc, int unsigned sts_num);
    case (conc)
      CONC_1:    return fzo_slot_t'('1);
      CONC_3C:   return fzo_slot_t'(sts_num / 3 - 1);
      CONC_12C:  return fzo_slot_t'(sts_num / 12 - 1);
      CONC_48C:  return fzo_slot_t'(sts_num / 48 - 1);
      CONC_192C: return (sts_num >= 192) ? '0 : fzo_slot_t'('1);
      default:   return fzo_slot_t'('1);
    endcase
  endfunction

endpackage
