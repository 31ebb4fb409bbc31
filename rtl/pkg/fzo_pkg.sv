// =============================================================================
// fzo_pkg.sv : shared constants, stream word, event and register types
// =============================================================================

package fzo_pkg;

  // ===========================================================================
  // Frame structure
  // ===========================================================================

  localparam int unsigned STS_MAX = 192;
  localparam int unsigned LANE_NUM = 4;
  localparam int unsigned ROW_NUM = 9;
  localparam int unsigned COL_NUM = 90;
  localparam int unsigned TOH_COL_NUM = 3;
  localparam int unsigned POH_ROW_NUM = 9;
  localparam int unsigned VT_GRP_NUM = 7;
  localparam int unsigned TRIB_PER_STS = 28;
  localparam int unsigned PATH_MAX = STS_MAX * 4 / 3;
  localparam int unsigned TRIB_MAX = STS_MAX * TRIB_PER_STS;
  localparam int unsigned WORD_MAX = STS_MAX / LANE_NUM;

  localparam int unsigned SLOT_W = $clog2(STS_MAX);
  localparam int unsigned LANE_W = $clog2(LANE_NUM);
  localparam int unsigned ROW_W = $clog2(ROW_NUM);
  localparam int unsigned COL_W = $clog2(COL_NUM);
  localparam int unsigned WORD_W = $clog2(WORD_MAX);
  localparam int unsigned PATH_W = $clog2(PATH_MAX);
  localparam int unsigned TRIB_W = $clog2(TRIB_MAX);
  localparam int unsigned CHAN_W = TRIB_W;
  localparam int unsigned STS3_W = $clog2(STS_MAX / 3);
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned DATA_W = 32;

  typedef logic [SLOT_W-1:0] fzo_slot_t;
  typedef logic [LANE_W-1:0] fzo_lane_t;
  typedef logic [ROW_W-1:0] fzo_row_t;
  typedef logic [COL_W-1:0] fzo_col_t;
  typedef logic [WORD_W-1:0] fzo_word_idx_t;
  typedef logic [PATH_W-1:0] fzo_path_t;
  typedef logic [TRIB_W-1:0] fzo_trib_t;
  typedef logic [CHAN_W-1:0] fzo_chan_t;
  typedef logic [BYTE_W-1:0] fzo_byte_t;
  typedef logic [DATA_W-1:0] fzo_data_t;

  // Sizes of one build
  function automatic int unsigned words_per_col(int unsigned sts_num);
    return sts_num / LANE_NUM;
  endfunction

  function automatic int unsigned words_per_row(int unsigned sts_num);
    return sts_num * COL_NUM / LANE_NUM;
  endfunction

  function automatic int unsigned words_per_frame(int unsigned sts_num);
    return sts_num * COL_NUM * ROW_NUM / LANE_NUM;
  endfunction

  function automatic int unsigned cycles_per_frame(int unsigned sts_num);
    return sts_num * 250;
  endfunction

  function automatic int unsigned path_num(int unsigned sts_num);
    return sts_num * 4 / 3;
  endfunction

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  // Pointer interpreter state, high and low order alike
  typedef enum logic [2:0] {
    PTR_INIT = 3'd0,
    PTR_NORM = 3'd1,
    PTR_AIS  = 3'd2,
    PTR_LOP  = 3'd3,
    PTR_CONC = 3'd4,
    PTR_AISC = 3'd5,
    PTR_LOPC = 3'd6
  } fzo_ptr_state_e;

  // Concatenation of a slot's group, carried with every byte
  typedef enum logic [2:0] {
    CONC_1 = 3'd0,
    CONC_3C = 3'd1,
    CONC_12C = 3'd2,
    CONC_48C = 3'd3,
    CONC_192C = 3'd4
  } fzo_conc_e;

  // Low-order tributary type of a VT group or TUG-3
  typedef enum logic [1:0] {
    TRIB_VT15 = 2'd0,
    TRIB_VT2  = 2'd1,
    TRIB_VT6  = 2'd2,
    TRIB_TU3  = 2'd3
  } fzo_trib_type_e;

  // Layer of an event record
  typedef enum logic [2:0] {
    LAYER_RS  = 3'd0,
    LAYER_MS  = 3'd1,
    LAYER_HP  = 3'd2,
    LAYER_LP  = 3'd3,
    LAYER_HPP = 3'd4,
    LAYER_LPP = 3'd5
  } fzo_layer_e;

  // ===========================================================================
  // Defect vector bit positions, one set per layer
  // ===========================================================================

  localparam int unsigned DEF_W = 16;
  typedef logic [DEF_W-1:0] fzo_defect_t;

  // Regenerator section
  localparam int unsigned DEF_RS_LOS = 0;
  localparam int unsigned DEF_RS_OOF = 1;
  localparam int unsigned DEF_RS_LOF = 2;
  localparam int unsigned DEF_RS_TIM = 3;
  localparam int unsigned DEF_RS_TIM_AIS = 4;

  // Multiplex section
  localparam int unsigned DEF_MS_AIS = 0;
  localparam int unsigned DEF_MS_RDI = 1;
  localparam int unsigned DEF_MS_FOP = 2;

  // High-order path
  localparam int unsigned DEF_HP_AIS = 0;
  localparam int unsigned DEF_HP_LOP = 1;
  localparam int unsigned DEF_HP_UNEQ = 2;
  localparam int unsigned DEF_HP_PLM = 3;
  localparam int unsigned DEF_HP_TIM = 4;
  localparam int unsigned DEF_HP_VCAIS = 5;
  localparam int unsigned DEF_HP_PDI = 6;
  localparam int unsigned DEF_HP_RDI = 7;
  localparam int unsigned DEF_HP_RDIS = 8;
  localparam int unsigned DEF_HP_RDIC = 9;
  localparam int unsigned DEF_HP_RDIP = 10;
  localparam int unsigned DEF_HP_LOM = 11;
  localparam int unsigned DEF_HP_SRV = 12;
  localparam int unsigned DEF_HP_INIT = 13;

  // Low-order path
  localparam int unsigned DEF_LP_AIS = 0;
  localparam int unsigned DEF_LP_LOP = 1;
  localparam int unsigned DEF_LP_UNEQ = 2;
  localparam int unsigned DEF_LP_PLM = 3;
  localparam int unsigned DEF_LP_TIM = 4;
  localparam int unsigned DEF_LP_VCAIS = 5;
  localparam int unsigned DEF_LP_RFI = 6;
  localparam int unsigned DEF_LP_RDI = 7;
  localparam int unsigned DEF_LP_RDIS = 8;
  localparam int unsigned DEF_LP_RDIC = 9;
  localparam int unsigned DEF_LP_RDIP = 10;
  localparam int unsigned DEF_LP_SRV = 12;
  localparam int unsigned DEF_LP_INIT = 13;

  // ===========================================================================
  // Receive stream word
  // ===========================================================================

  // Marks of one byte lane. Each unit drives only the fields it owns and
  // passes the others through unchanged.
  typedef struct packed {
    // framer: position marks
    logic           soh;
    logic           loh;
    logic           hptr;
    logic [1:0]     hptr_idx;
    // high-order pointer interpreter
    logic           spe;
    logic           hoj1;
    logic           hopoh;
    logic [3:0]     poh_row;
    logic           fstuff;
    logic           h3_data;
    logic           pj_stuff;
    fzo_ptr_state_e ptr_state;
    fzo_conc_e      conc;
    logic           conc_member;
    logic           ptr_inc;
    logic           ptr_dec;
    logic           ptr_ndf;
    fzo_path_t      path;
    logic           ho_srv_fail;
    // low-order pointer interpreter. lopoh marks a POH byte of the VC-3 in
    // a TU-3, and poh_row then gives its row. lo_type is the provisioned
    // type of the tributary or TU-3 that owns the byte.
    logic [1:0]     mf_phase;
    logic           mf_valid;
    logic           vbyte;
    logic [1:0]     vbyte_idx;
    logic           vt_spe;
    logic           lo_start;
    logic           lopoh;
    fzo_trib_type_e lo_type;
    fzo_trib_t      trib;
    fzo_ptr_state_e lo_ptr_state;
    logic           lo_inc;
    logic           lo_dec;
    logic           lo_ndf;
    logic           lo_srv_fail;
  } fzo_lane_mark_t;

  // One aligned word, four bytes of consecutive slots. Byte 0 is data[31:24]
  // and belongs to lane 0, slot 4*word_idx.
  typedef struct packed {
    logic                          valid;
    logic                          fs;
    fzo_row_t                      row;
    fzo_col_t                      col;
    fzo_word_idx_t                 word_idx;
    fzo_data_t                     data;
    fzo_lane_mark_t [LANE_NUM-1:0] mark;
  } fzo_rx_word_t;

  // ===========================================================================
  // Framer status, one copy per received frame
  // ===========================================================================

  typedef struct packed {
    logic      los;
    logic      oof;
    logic      lof;
    logic      in_frame;
    logic      b1_valid;
    fzo_byte_t b1_calc;
    logic      oof_event;
  } fzo_frm_sts_t;

  // ===========================================================================
  // Event record, monitor to correlator
  // ===========================================================================

  localparam int unsigned CNT_W = 13;
  typedef logic [CNT_W-1:0] fzo_cnt_t;

  // AIS choice of one defect class, held once per path or tributary
  typedef enum logic [1:0] {
    AIS_MODE_DEFAULT = 2'd0,
    AIS_MODE_NEVER = 2'd1,
    AIS_MODE_ALWAYS = 2'd2,
    AIS_MODE_DEFAULT_ALT = 2'd3
  } fzo_ais_mode_e;

  // Channel provisioning read by the monitor and passed on in every record,
  // so the correlator keeps no register of its own for it
  typedef struct packed {
    logic          erdi_en;
    fzo_ais_mode_e plm_ais;
    fzo_ais_mode_e uneq_ais;
    fzo_ais_mode_e tim_ais;
    logic          nim;
  } fzo_prov_t;

  typedef struct packed {
    logic           valid;
    fzo_layer_e     layer;
    fzo_chan_t      chan;
    fzo_prov_t      prov;
    fzo_trib_type_e lo_type;
    fzo_defect_t    defect;
    logic           bip_valid;
    fzo_cnt_t       bip_err;
    logic           rei_valid;
    fzo_cnt_t       rei;
    logic [1:0]     pj_inc;
    logic [1:0]     pj_dec;
    logic           scrub;
  } fzo_event_t;

  // ===========================================================================
  // Channel clear, posted by the unit that owns a structure
  // ===========================================================================

  // CLR_STS3 clears every slot and path record of STS-3 group slot (the
  // group's head slot number). CLR_VTG clears tributaries slot*28+group*4 to
  // +3. CLR_TUG3 clears the 28 tributaries of slot and the slot's own path.
  typedef enum logic [1:0] {
    CLR_STS3 = 2'd0,
    CLR_VTG  = 2'd1,
    CLR_TUG3 = 2'd2
  } fzo_clr_kind_e;

  typedef struct packed {
    logic          valid;
    fzo_clr_kind_e kind;
    fzo_slot_t     slot;
    logic [2:0]    group;
  } fzo_clr_t;

  // ===========================================================================
  // Host window, host to unit
  // ===========================================================================

  // The host selects a unit by PADDR[23:20] and passes PADDR[19:2] as the
  // word address of the unit's own space.
  localparam int unsigned PADDR_W = 24;
  localparam int unsigned WIN_AW = 18;
  localparam int unsigned UNIT_SEL_W = 4;

  localparam logic [UNIT_SEL_W-1:0] UNIT_GLOB = 4'd0;
  localparam logic [UNIT_SEL_W-1:0] UNIT_FRM = 4'd1;
  localparam logic [UNIT_SEL_W-1:0] UNIT_SOH = 4'd2;
  localparam logic [UNIT_SEL_W-1:0] UNIT_HPI = 4'd3;
  localparam logic [UNIT_SEL_W-1:0] UNIT_LPI = 4'd4;
  localparam logic [UNIT_SEL_W-1:0] UNIT_HPM = 4'd5;
  localparam logic [UNIT_SEL_W-1:0] UNIT_LPM = 4'd6;
  localparam logic [UNIT_SEL_W-1:0] UNIT_ES = 4'd7;
  localparam logic [UNIT_SEL_W-1:0] UNIT_DCPM = 4'd8;
  localparam logic [UNIT_SEL_W-1:0] UNIT_TX = 4'd9;
  localparam int unsigned UNIT_NUM = 10;

  // A request is held until the unit answers with ack for one cycle. Only
  // one request per unit is outstanding.
  typedef struct packed {
    logic              req;
    logic              write;
    logic [WIN_AW-1:0] addr;
    fzo_data_t         wdata;
    logic [3:0]        wstrb;
  } fzo_win_req_t;

  typedef struct packed {
    logic      ack;
    logic      err;
    fzo_data_t rdata;
  } fzo_win_rsp_t;

  // Host error causes, one ERR_STATUS bit each
  localparam int unsigned HOST_ERR_NUM = 4;
  localparam int unsigned HOST_ERR_TIMEOUT = 0;
  localparam int unsigned HOST_ERR_DECODE = 1;
  localparam int unsigned HOST_ERR_UNIT = 2;
  localparam int unsigned HOST_ERR_BUSY = 3;

  // ===========================================================================
  // Global configuration, held by the host and read by every unit
  // ===========================================================================

  typedef struct packed {
    logic sdh;
    logic sec_ext;
    logic lo_en;
    logic dcc_en;
  } fzo_cfg_glob_t;

  // One-cycle pulses shared by the counting units
  typedef struct packed {
    logic sys_frame;
    logic sec;
  } fzo_tick_t;

  // ===========================================================================
  // Consequent actions, correlator to datapath
  // ===========================================================================

  typedef struct packed {
    logic       ais;
    logic       rdi;
    logic [2:0] erdi;
  } fzo_act_t;

  // ===========================================================================
  // Back-reporting, correlator to transmit generators
  // ===========================================================================

  // A lookup is answered exactly BACK_LAT cycles after its request. With
  // take set the pending REI of the channel is sent, so the correlator clears
  // it. An increment arriving in the same cycle as a take is kept.
  localparam int unsigned BACK_LAT = 2;
  localparam int unsigned REIL_W = 11;

  typedef struct packed {
    logic      valid;
    logic      take;
    fzo_chan_t chan;
  } fzo_back_req_t;

  // rei is the pending count, at most the field maximum (8 for G1, 1 for
  // V5). erdi is the code of G1 bits 5 to 7 or of Z7/K4 bits 5 to 7 when
  // enhanced RDI is sent. rfi applies to VT1.5 only.
  typedef struct packed {
    logic [3:0] rei;
    logic       rdi;
    logic [2:0] erdi;
    logic       rfi;
  } fzo_back_rsp_t;

  // ===========================================================================
  // Transmit stream word
  // ===========================================================================

  // The add word returns ADD_LAT cycles after its request.
  localparam int unsigned ADD_LAT = 2;

  // Transmit-only marks of one byte lane. The receive marks of the same lane
  // are set on the add stream by the transmit interpreters.
  // ho_ais and ho_uneq are set by the pointer generator on every byte of a
  // path it sends as AIS-P or as unequipped, from H1 to the last SPE byte.
  // lo_ais and lo_uneq are set by the low-order stage on every byte of a
  // TU-3 it sends as AIS or as unequipped, from its H3 to the H2 of the next
  // frame.
  typedef struct packed {
    logic add_spe;
    logic add_j1;
    logic add_v1;
    logic ho_ais;
    logic ho_uneq;
    logic lo_ais;
    logic lo_uneq;
  } fzo_tx_mark_t;

  typedef struct packed {
    logic                          valid;
    logic                          fs;
    fzo_row_t                      row;
    fzo_col_t                      col;
    fzo_word_idx_t                 word_idx;
    fzo_data_t                     data;
    fzo_lane_mark_t [LANE_NUM-1:0] mark;
    fzo_tx_mark_t [LANE_NUM-1:0]   tx;
  } fzo_tx_word_t;

  // ===========================================================================
  // Protection and APS ports
  // ===========================================================================

  typedef struct packed {
    logic      valid;
    fzo_byte_t k1;
    fzo_byte_t k2;
    logic      fop;
  } fzo_aps_t;

  typedef struct packed {
    logic       valid;
    fzo_layer_e layer;
    fzo_chan_t  chan;
    logic       sf;
    logic       sd;
  } fzo_prot_t;

  // ===========================================================================
  // Overhead byte ports
  // ===========================================================================

  // DCC index: 0..2 for D1..D3, 3..11 for D4..D12
  // Order-wire index: 0 for E1, 1 for F1, 2 for E2
  typedef struct packed {
    logic       strobe;
    logic [3:0] index;
    fzo_byte_t  data;
  } fzo_oh_byte_t;

endpackage
