// =============================================================================
// fzo_tx_lpg_pkg.sv : transmit low-order generator types
// =============================================================================

package fzo_tx_lpg_pkg;

  import fzo_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [4:0] HOLD_SONET = 5'd19;
  localparam logic [2:0] LABEL_EXT = 3'b101;

  // Own TU-3 H1: NDF disabled, SS bits 10, offset 0
  localparam fzo_byte_t OWN_TU3_H1 = 8'b0110_1000;

  // TU-3 bytes counted from the one after H3. The own VC-3 starts there at
  // offset 0, and the H1 and H2 of the next frame fall between its rows.
  localparam int unsigned TU3_AT_W = 10;
  localparam int unsigned TU3_ROWS = 9;
  localparam logic [TU3_AT_W-1:0] TU3_AT_H1 = 10'd595;
  localparam logic [TU3_AT_W-1:0] TU3_AT_H2 = 10'd681;
  localparam logic [TU3_ROWS-1:0][TU3_AT_W-1:0] TU3_AT_POH = {
    10'd682, 10'd596, 10'd510, 10'd425, 10'd340, 10'd255, 10'd170, 10'd85, 10'd0
  };

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    MODE_AIS  = 2'd0,
    MODE_PASS = 2'd1,
    MODE_UNEQ = 2'd2,
    MODE_OWN  = 2'd3
  } lpg_mode_e;

  // VC size of a tributary, from its provisioned type
  typedef enum logic [1:0] {
    SIZE_NONE = 2'd0,
    SIZE_VT15 = 2'd1,
    SIZE_VT2  = 2'd2,
    SIZE_VT6  = 2'd3
  } lpg_size_e;

  typedef struct packed {
    logic       erdi;
    logic [2:0] label;
    logic       force_uneq;
    logic       force_ais;
    logic       term;
  } lpg_cfg_low_t;

  typedef struct packed {
    logic [7:0]   ext_label;
    logic         unused;
    lpg_cfg_low_t low;
  } lpg_cfg_t;

  typedef struct packed {
    lpg_mode_e           mode;
    logic [1:0]          bridge;
    logic [1:0]          bip;
    logic                after_v;
    logic [1:0]          vidx;
    logic                vc_run;
    logic [8:0]          vc;
    logic                poh_gen;
    logic                k4_ext;
    logic                k4_bit;
    logic                z7_en;
    logic [2:0]          code;
    logic [4:0]          hold;
    logic [3:0]          j2_pos;
    logic [4:0]          k4_pos;
    logic [TU3_AT_W-1:0] tu3_at;
  } lpg_rec_t;

  // J2 buffer state of one tributary
  typedef struct packed {
    logic swap;
    logic sel;
  } lpg_j2_t;

  // Marks that the stage sets on a byte. With own set, the low-order
  // position marks are replaced by those of the own TU-3 pointer.
  typedef struct packed {
    logic       lo_ais;
    logic       lo_uneq;
    logic       own;
    logic       vt_spe;
    logic       lo_start;
    logic       lopoh;
    logic [3:0] poh_row;
  } lpg_mark_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic [1:0] bip_of(fzo_byte_t b);
    return {b[7] ^ b[5] ^ b[3] ^ b[1], b[6] ^ b[4] ^ b[2] ^ b[0]};
  endfunction

  function automatic lpg_size_e size_of(fzo_trib_type_e lo_type);
    unique case (lo_type)
      TRIB_VT15: return SIZE_VT15;
      TRIB_VT2:  return SIZE_VT2;
      TRIB_VT6:  return SIZE_VT6;
      default:   return SIZE_NONE;
    endcase
  endfunction

  // VC bytes from V5 to J2
  function automatic logic [8:0] step_of(lpg_size_e size);
    unique case (size)
      SIZE_VT15: return 9'd26;
      SIZE_VT2:  return 9'd35;
      SIZE_VT6:  return 9'd107;
      default:   return 9'd0;
    endcase
  endfunction

  // Own pointer V1: NDF disabled, SS bits of the size, offset 0
  function automatic fzo_byte_t own_v1(lpg_size_e size);
    unique case (size)
      SIZE_VT15: return 8'b0110_1100;
      SIZE_VT2:  return 8'b0110_1000;
      default:   return 8'b0110_0000;
    endcase
  endfunction

  // K4 bit 1 of multiframe position p: alignment signal, 0, label, 0, reserved
  function automatic logic ext_bit(logic [4:0] p, logic [7:0] label);
    if (p == 5'd0 || p == 5'd10 || p == 5'd11) return 1'b0;
    if (p < 5'd10) return 1'b1;
    if (p >= 5'd12 && p < 5'd20) return label[3'(5'd19-p)];
    return 1'b0;
  endfunction

endpackage
