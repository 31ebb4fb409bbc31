// =============================================================================
// fzo_rx_lpm_pkg.sv : tributary record, configuration and constants
// =============================================================================

package fzo_rx_lpm_pkg;

  import fzo_pkg::*;
  import fzo_trace_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned TRACE_LEN = 16;
  localparam int unsigned TRACE_POS_W = $clog2(TRACE_LEN);
  localparam int unsigned TRACE_ROW_BYTES = 8;
  localparam int unsigned TRACE_WORD_W = $clog2(TRACE_LEN / 4);
  localparam int unsigned CRC_CNT_W = 16;
  localparam int unsigned TRIB_K_W = 5;

  localparam int unsigned LABEL_CNT_W = 3;
  localparam int unsigned RDI_CNT_W = 4;
  localparam int unsigned PEND_W = 3;
  localparam int unsigned VC_CNT_W = 9;
  localparam int unsigned MFAS_W = 11;
  localparam int unsigned EXT_POS_W = 5;

  localparam logic [LABEL_CNT_W-1:0] LABEL_PERSIST = 3'd5;
  localparam logic [RDI_CNT_W-1:0] RDI_PERSIST_SDH = 4'd5;
  localparam logic [RDI_CNT_W-1:0] RDI_PERSIST_SONET = 4'd10;

  localparam logic [2:0] LABEL_UNEQ = 3'b000;
  localparam logic [2:0] LABEL_EQUIPPED = 3'b001;
  localparam logic [2:0] LABEL_EXTENDED = 3'b101;
  localparam logic [2:0] LABEL_VCAIS = 3'b111;

  // Extended label frame: alignment signal in bits 1 to 11, label in 13 to 20
  localparam logic [MFAS_W-1:0] EXT_MFAS = 11'b011_1111_1110;
  localparam logic [EXT_POS_W-1:0] EXT_POS_MFAS = 5'd10;
  localparam logic [EXT_POS_W-1:0] EXT_POS_LABEL = 5'd19;

  // Tributary sizes with a VC-1 or VC-2 path overhead
  localparam logic [1:0] SIZE_NONE = 2'd0;
  localparam logic [1:0] SIZE_VT15 = 2'd1;
  localparam logic [1:0] SIZE_VT2 = 2'd2;
  localparam logic [1:0] SIZE_VT6 = 2'd3;

  // Host window offsets
  localparam logic [WIN_AW-1:0] WIN_IRQ_CHG = 18'h00000;
  localparam logic [WIN_AW-1:0] WIN_IRQ_MASK = 18'h00001;
  localparam logic [WIN_AW-1:0] WIN_STATUS = 18'h00002;
  localparam logic [4:0] WIN_CFG_SEL = 5'd1;
  localparam logic [4:0] WIN_TRIB_STS_SEL = 5'd2;
  localparam logic [4:0] WIN_CRC_CNT_SEL = 5'd3;
  localparam logic [2:0] WIN_EXP_J2_SEL = 3'd2;
  localparam logic [2:0] WIN_ACC_J2_SEL = 3'd3;

  localparam int unsigned IRQ_NUM = 10;
  localparam int unsigned IRQ_UNEQ = 0;
  localparam int unsigned IRQ_PLM = 1;
  localparam int unsigned IRQ_TIM = 2;
  localparam int unsigned IRQ_VCAIS = 3;
  localparam int unsigned IRQ_RFI = 4;
  localparam int unsigned IRQ_RDI = 5;
  localparam int unsigned IRQ_ERDI = 6;
  localparam int unsigned IRQ_LABEL = 7;
  localparam int unsigned IRQ_EXT = 8;
  localparam int unsigned IRQ_J2 = 9;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Events of one byte. A V3 may also be a V5, J2 or K4.
  typedef struct packed {
    logic v5;
    logic j2;
    logic k4;
    logic rep;
    logic scrub;
  } lpm_ev_t;

  // Byte fields that follow a record read through the update stages
  typedef struct packed {
    fzo_byte_t      data;
    logic [1:0]     size;
    fzo_trib_type_e lo_type;
    logic           whole;
    logic [1:0]     bip_diff;
    fzo_ptr_state_e lo_state;
    fzo_ptr_state_e ho_state;
    logic           srv_fail;
    logic           lo_inc;
    logic           lo_dec;
  } lpm_info_t;

  // Host-written tributary configuration, the only copy of its provisioning
  typedef struct packed {
    fzo_ais_mode_e plm_ais;
    fzo_ais_mode_e uneq_ais;
    fzo_ais_mode_e tim_ais;
    fzo_byte_t     exp_ext;
    logic [2:0]    exp_label;
    logic          j2_crc_off;
    logic          erdi_en;
    logic          tim_en;
    logic          nim;
  } lpm_cfg_t;

  localparam lpm_cfg_t CFG_RESET = '{
      plm_ais: AIS_MODE_DEFAULT,
      uneq_ais: AIS_MODE_DEFAULT,
      tim_ais: AIS_MODE_DEFAULT,
      exp_ext: 8'h00,
      exp_label: LABEL_EQUIPPED,
      j2_crc_off: 1'b0,
      erdi_en: 1'b0,
      tim_en: 1'b0,
      nim: 1'b0
  };

  // Per-tributary state that changes on every byte of the tributary
  typedef struct packed {
    logic [1:0]          size;
    logic [VC_CNT_W-1:0] count;
    logic                run;
    logic [1:0]          sum;
  } lpm_byte_t;

  // Path overhead defects kept in the record
  typedef struct packed {
    logic rdip;
    logic rdic;
    logic rdis;
    logic rdi;
    logic rfi;
    logic vcais;
    logic tim;
    logic plm;
    logic uneq;
  } lpm_def_t;

  // One tributary record. The trace bytes live in the trace memory.
  typedef struct packed {
    logic                   live;
    fzo_trib_type_e         lo_type;
    fzo_ptr_state_e         ptr_state;
    logic                   srv_fail;
    logic [2:0]             label_cand;
    logic [LABEL_CNT_W-1:0] label_cnt;
    logic [2:0]             label_acc;
    logic                   label_ok;
    logic [MFAS_W-1:0]      ext_hist;
    logic [EXT_POS_W-1:0]   ext_pos;
    logic                   ext_align;
    fzo_byte_t              ext_cand;
    logic [LABEL_CNT_W-1:0] ext_cnt;
    fzo_byte_t              ext_acc;
    logic                   ext_ok;
    logic [2:0]             rdi_cand;
    logic [RDI_CNT_W-1:0]   rdi_cnt;
    logic [2:0]             rdi_acc;
    logic                   rfi_cand;
    logic [RDI_CNT_W-1:0]   rfi_cnt;
    logic                   rfi_acc;
    fzo_trace_t             j2;
    logic [CRC_CNT_W-1:0]   crc_err_cnt;
    logic                   pend;
    logic [PEND_W-1:0]      bip_pend;
    logic [PEND_W-1:0]      rei_pend;
    lpm_def_t               def;
  } lpm_rec_t;

  // Status word of the host window
  typedef struct packed {
    logic [3:0] reserved;
    lpm_def_t   def;
    logic       live;
    logic [2:0] rdi_code;
    logic       j2_ok;
    logic       ext_align;
    logic       ext_ok;
    fzo_byte_t  ext;
    logic       label_ok;
    logic [2:0] label;
  } lpm_status_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Accepted RDI code into RDI defects
  function automatic lpm_def_t rdi_defects(logic [2:0] code, logic erdi);
    lpm_def_t def;
    def = '0;
    if (!erdi) begin
      def.rdi = code[2];
    end else begin
      unique case (code)
        3'b100, 3'b101, 3'b111: begin
          def.rdi  = 1'b1;
          def.rdis = 1'b1;
        end
        3'b110: begin
          def.rdi  = 1'b1;
          def.rdic = 1'b1;
        end
        3'b010:  def.rdip = 1'b1;
        default: def = '0;
      endcase
    end
    return def;
  endfunction

  // BIP-2 of one byte: odd bits into sum bit 1, even bits into sum bit 2
  function automatic logic [1:0] bip2_byte(fzo_byte_t data);
    return {data[7] ^ data[5] ^ data[3] ^ data[1], data[6] ^ data[4] ^ data[2] ^ data[0]};
  endfunction

  // Size of a tributary type. A TU-3 carries a VC-3, which has no V5.
  function automatic logic [1:0] type_size(fzo_trib_type_e lo_type);
    unique case (lo_type)
      TRIB_VT15: return SIZE_VT15;
      TRIB_VT2:  return SIZE_VT2;
      TRIB_VT6:  return SIZE_VT6;
      default:   return SIZE_NONE;
    endcase
  endfunction

  // Count of the last byte of a whole VC of the size (its length - 1)
  function automatic logic [VC_CNT_W-1:0] vc_last(logic [1:0] size);
    unique case (size)
      SIZE_VT15: return 9'd103;
      SIZE_VT2:  return 9'd139;
      SIZE_VT6:  return 9'd427;
      default:   return 9'd511;
    endcase
  endfunction

  // Counts of the VC bytes just before J2 (N - 1) and K4 (3N - 1). Both
  // compare with the stored count, so no adder sits in front of the compare.
  function automatic logic [VC_CNT_W-1:0] before_j2(logic [1:0] size);
    unique case (size)
      SIZE_VT15: return 9'd25;
      SIZE_VT2:  return 9'd34;
      SIZE_VT6:  return 9'd106;
      default:   return 9'd511;
    endcase
  endfunction

  function automatic logic [VC_CNT_W-1:0] before_k4(logic [1:0] size);
    unique case (size)
      SIZE_VT15: return 9'd77;
      SIZE_VT2:  return 9'd104;
      SIZE_VT6:  return 9'd320;
      default:   return 9'd511;
    endcase
  endfunction

  function automatic logic [PEND_W-1:0] pend_add(logic [PEND_W-1:0] count, logic [1:0] add);
    logic [PEND_W:0] sum;
    sum = {1'b0, count} + (PEND_W + 1)'(add);
    return sum[PEND_W] ? '1 : sum[PEND_W-1:0];
  endfunction

endpackage
