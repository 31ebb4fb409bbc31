// =============================================================================
// fzo_rx_lpi_pkg.sv : low-order pointer interpreter types and tables
// =============================================================================

package fzo_rx_lpi_pkg;

  import fzo_pkg::*;
  import fzo_ptr_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned OFF_W = 10;
  localparam int unsigned VT_OFF_W = 9;
  localparam int unsigned TU3_OFF_MAX = 764;
  localparam int unsigned TU3_COL_NUM = 85;
  localparam int unsigned TRIB_SLOT_W = 5;
  localparam int unsigned VT_COL_W = 4;
  localparam int unsigned FRAME_BYTE_W = 7;
  localparam int unsigned VT_POS_W = 9;
  localparam int unsigned H4_POH_ROW = 5;
  localparam int unsigned CLR_MASK_W = 8;

  // Counter widths and limits
  localparam int unsigned JUST_CNT_W = 8;
  localparam int unsigned MF_SEQ_W = 3;
  localparam int unsigned MF_OOM_W = 4;
  localparam int unsigned MF_SEQ_LIMIT = 4;
  localparam int unsigned MF_LOM_LIMIT = 8;

  typedef logic [OFF_W-1:0] lpi_off_t;
  typedef logic [VT_OFF_W-1:0] lpi_vt_off_t;
  typedef logic [SPE_COL_W-1:0] lpi_col_t;
  typedef logic [SPE_ROW_W-1:0] lpi_row_t;
  typedef logic [TRIB_SLOT_W-1:0] lpi_tslot_t;

  // ===========================================================================
  // Provisioning
  // ===========================================================================

  typedef enum logic [1:0] {
    MODE_NONE = 2'd0,
    MODE_VT   = 2'd1,
    MODE_TU3  = 2'd2,
    MODE_TUG2 = 2'd3
  } lpi_mode_e;

  typedef enum logic [1:0] {
    GRP_VT15   = 2'd0,
    GRP_VT2    = 2'd1,
    GRP_VT6    = 2'd2,
    GRP_UNUSED = 2'd3
  } lpi_grp_e;

  // Same layout as the SLOT register
  typedef struct packed {
    lpi_grp_e [VT_GRP_NUM-1:0] grp;
    lpi_mode_e                 mode;
  } lpi_struct_t;

  localparam int unsigned STRUCT_W = $bits(lpi_struct_t);

  function automatic logic mode_tug3(lpi_mode_e mode);
    return (mode == MODE_TU3) || (mode == MODE_TUG2);
  endfunction

  // ===========================================================================
  // Multiframe machine of one path
  // ===========================================================================

  typedef struct packed {
    logic                run;
    logic                im;
    logic                lom;
    logic [1:0]          last;
    logic [MF_SEQ_W-1:0] seq;
    logic [MF_OOM_W-1:0] oom;
    logic [1:0]          phase;
    logic [1:0]          next;
  } lpi_mf_t;

  localparam lpi_mf_t MF_STOP = '0;
  localparam lpi_mf_t MF_START = '{
      run: 1'b1,
      im: 1'b0,
      lom: 1'b0,
      last: '0,
      seq: '0,
      oom: '0,
      phase: '0,
      next: '0
  };

  // ===========================================================================
  // Pointer machine
  // ===========================================================================

  // Tributary record, one per lane memory entry
  typedef struct packed {
    fzo_ptr_state_e        state;
    lpi_off_t              off;
    lpi_off_t              cand;
    fzo_ptr_run_t          ais_cnt;
    fzo_ptr_limit_t        inv_cnt;
    fzo_ptr_limit_t        ndf_cnt;
    fzo_ptr_run_t          new_cnt;
    fzo_ptr_run_t          val_run;
    fzo_ptr_limit_t        win_cnt;
    logic [JUST_CNT_W-1:0] inc_num;
    logic [JUST_CNT_W-1:0] dec_num;
  } lpi_rec_t;

  localparam int unsigned REC_W = $bits(lpi_rec_t);

  localparam lpi_rec_t REC_RESET = '{
      state: PTR_LOP,
      off: '0,
      cand: '0,
      ais_cnt: '0,
      inv_cnt: '0,
      ndf_cnt: '0,
      new_cnt: '0,
      val_run: '0,
      win_cnt: '0,
      inc_num: '0,
      dec_num: '0
  };

  // Result of one decision, kept for the position marks of its pointer frame
  typedef struct packed {
    fzo_ptr_state_e state;
    logic           fail;
    logic           ndf;
    logic           dec;
    logic           inc;
    lpi_off_t       off;
  } lpi_frame_t;

  localparam lpi_frame_t FRAME_RESET = '{
      state: PTR_LOP,
      fail: 1'b1,
      ndf: 1'b0,
      dec: 1'b0,
      inc: 1'b0,
      off: '0
  };

  // VT mark table entry, the same with a 9-bit offset
  typedef struct packed {
    fzo_ptr_state_e state;
    logic           fail;
    logic           ndf;
    logic           dec;
    logic           inc;
    lpi_vt_off_t    off;
  } lpi_vt_frame_t;

  localparam int unsigned VT_FRAME_W = $bits(lpi_vt_frame_t);

  function automatic lpi_vt_frame_t frame_to_vt(lpi_frame_t frame);
    return
    '{
        state: frame.state,
        fail: frame.fail,
        ndf: frame.ndf,
        dec: frame.dec,
        inc: frame.inc,
        off: frame.off[VT_OFF_W-1:0]
    }
    ;
  endfunction

  function automatic lpi_frame_t vt_to_frame(lpi_vt_frame_t frame);
    return
    '{
        state: frame.state,
        fail: frame.fail,
        ndf: frame.ndf,
        dec: frame.dec,
        inc: frame.inc,
        off: OFF_W'(frame.off)
    }
    ;
  endfunction

  // ===========================================================================
  // Tributary sizes
  // ===========================================================================

  function automatic logic [3:0] grp_width(lpi_grp_e grp);
    unique case (grp)
      GRP_VT2: return 4'd4;
      GRP_VT6: return 4'd12;
      default: return 4'd3;
    endcase
  endfunction

  function automatic logic [FRAME_BYTE_W-1:0] grp_bytes(lpi_grp_e grp);
    unique case (grp)
      GRP_VT2: return FRAME_BYTE_W'(35);
      GRP_VT6: return FRAME_BYTE_W'(107);
      default: return FRAME_BYTE_W'(26);
    endcase
  endfunction

  function automatic lpi_off_t grp_off_max(lpi_grp_e grp);
    unique case (grp)
      GRP_VT2: return OFF_W'(139);
      GRP_VT6: return OFF_W'(427);
      default: return OFF_W'(103);
    endcase
  endfunction

  function automatic logic [1:0] grp_ss(lpi_grp_e grp);
    unique case (grp)
      GRP_VT2: return 2'b10;
      GRP_VT6: return 2'b00;
      default: return 2'b11;
    endcase
  endfunction

  localparam logic [1:0] TU3_SS = 2'b10;

  function automatic fzo_trib_type_e grp_type(lpi_grp_e grp);
    unique case (grp)
      GRP_VT2: return TRIB_VT2;
      GRP_VT6: return TRIB_VT6;
      default: return TRIB_VT15;
    endcase
  endfunction

  // ===========================================================================
  // Column tables
  // ===========================================================================

  // Group (bits 6:4) and j = k div 7 (bits 3:0) of the payload column k at
  // each slot column, one table per mode so the byte needs one lookup. Bit 7
  // marks POH, fixed stuff and null pointer columns, which carry no tributary.
  typedef logic [SPE_COL_NUM-1:0][7:0] lpi_col_map_t;

  function automatic lpi_col_map_t col_map(logic tug2);
    lpi_col_map_t map;
    int           k;
    for (int c = 0; c < SPE_COL_NUM; c++) begin
      if (tug2) k = c - 3;
      else if (c == 29 || c == 58) k = -1;
      else if (c < 29) k = c - 1;
      else if (c < 58) k = c - 2;
      else k = c - 3;
      if (k < 0) map[c] = 8'h80;
      else map[c] = {1'b0, 3'(k % VT_GRP_NUM), 4'(k / VT_GRP_NUM)};
    end
    return map;
  endfunction

  localparam lpi_col_map_t VT_COL_MAP = col_map(1'b0);
  localparam lpi_col_map_t TUG2_COL_MAP = col_map(1'b1);

  // Member (bits 3:2) and own column (bits 1:0) of a VT2 group column j
  typedef logic [11:0][3:0] lpi_vt2_map_t;

  function automatic lpi_vt2_map_t vt2_map();
    lpi_vt2_map_t map;
    for (int j = 0; j < 12; j++) begin
      map[j] = {2'(j % 3), 2'(j / 3)};
    end
    return map;
  endfunction

  localparam lpi_vt2_map_t VT2_MAP = vt2_map();

  // First TU-3 position of each SPE row, rows 2 to 8 then rows 0 and 1
  typedef logic [SPE_ROW_NUM-1:0][OFF_W-1:0] lpi_tu3_row_t;

  function automatic lpi_tu3_row_t tu3_row_base();
    lpi_tu3_row_t map;
    for (int r = 0; r < SPE_ROW_NUM; r++) begin
      map[r] = OFF_W'(TU3_COL_NUM * ((r + 7) % SPE_ROW_NUM));
    end
    return map;
  endfunction

  localparam lpi_tu3_row_t TU3_ROW_BASE = tu3_row_base();

  // Distance from the VC-3 J1 of each POH row, in TU-3 positions
  typedef logic [SPE_ROW_NUM-1:0][OFF_W-1:0] lpi_poh_dist_t;
  function automatic lpi_poh_dist_t poh_dist_table();
    lpi_poh_dist_t map;
    for (int r = 0; r < SPE_ROW_NUM; r++) begin
      map[r] = OFF_W'(TU3_COL_NUM * r);
    end
    return map;
  endfunction
  localparam lpi_poh_dist_t POH_DIST = poh_dist_table();

  // ===========================================================================
  // Byte of one lane between the position stage and the lane pipeline
  // ===========================================================================

  typedef struct packed {
    logic          valid;
    fzo_word_idx_t word;
    fzo_byte_t     data;
    logic          spe;
    lpi_col_t      col;
    lpi_row_t      row;
    lpi_struct_t   act;
    logic [1:0]    phase;
    logic          im;
    logic          lom;
    logic          ho_fail;
  } lpi_pos_t;

  // Marks owned by this unit, with a flag that replaces the input marks
  typedef struct packed {
    logic           drive;
    logic [1:0]     mf_phase;
    logic           mf_valid;
    logic           vbyte;
    logic [1:0]     vbyte_idx;
    logic           vt_spe;
    logic           lo_start;
    fzo_trib_type_e lo_type;
    fzo_trib_t      trib;
    fzo_ptr_state_e lo_ptr_state;
    logic           lo_inc;
    logic           lo_dec;
    logic           lo_ndf;
    logic           lo_srv_fail;
    logic           lopoh;
    lpi_row_t       poh_row;
    logic           own_path;
  } lpi_mark_t;

  function automatic logic is_loss(fzo_ptr_state_e state);
    return (state == PTR_LOP) || (state == PTR_AIS);
  endfunction

endpackage
