// =============================================================================
// fzo_rx_hpm_pkg.sv : path monitor record, configuration and constants
// =============================================================================

package fzo_rx_hpm_pkg;

  import fzo_pkg::*;
  import fzo_trace_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned TRACE_LEN = 64;
  localparam int unsigned TRACE_POS_W = $clog2(TRACE_LEN);
  localparam int unsigned TRACE_ROW_BYTES = 8;
  localparam int unsigned CRC_CNT_W = 16;

  localparam int unsigned C2_CNT_W = 3;
  localparam int unsigned G1_CNT_W = 4;
  localparam int unsigned BIP_CNT_W = 4;

  localparam logic [C2_CNT_W-1:0] C2_PERSIST = 3'd5;
  localparam logic [G1_CNT_W-1:0] RDI_PERSIST_SDH = 4'd5;
  localparam logic [G1_CNT_W-1:0] RDI_PERSIST_SONET = 4'd10;

  localparam fzo_byte_t C2_UNEQ = 8'h00;
  localparam fzo_byte_t C2_EQUIPPED = 8'h01;
  localparam fzo_byte_t C2_VCAIS = 8'hFF;
  localparam fzo_byte_t C2_PDI_LOW = 8'hE1;
  localparam fzo_byte_t C2_PDI_HIGH = 8'hFC;

  // POH rows handled here
  localparam logic [3:0] POH_J1 = 4'd0;
  localparam logic [3:0] POH_B3 = 4'd1;
  localparam logic [3:0] POH_C2 = 4'd2;
  localparam logic [3:0] POH_G1 = 4'd3;

  // Host window offsets
  localparam logic [WIN_AW-1:0] WIN_IRQ_CHG = 18'h00000;
  localparam logic [WIN_AW-1:0] WIN_IRQ_MASK = 18'h00001;
  localparam logic [WIN_AW-1:0] WIN_STATUS = 18'h00002;
  localparam logic [WIN_AW-1:0] WIN_CFG = 18'h01000;
  localparam logic [WIN_AW-1:0] WIN_PATH_STS = 18'h01400;
  localparam logic [WIN_AW-1:0] WIN_CRC_CNT = 18'h01800;
  localparam logic [WIN_AW-1:0] WIN_EXP_J1 = 18'h02000;
  localparam logic [WIN_AW-1:0] WIN_ACC_J1 = 18'h03000;

  localparam int unsigned IRQ_NUM = 9;
  localparam int unsigned IRQ_UNEQ = 0;
  localparam int unsigned IRQ_PLM = 1;
  localparam int unsigned IRQ_TIM = 2;
  localparam int unsigned IRQ_VCAIS = 3;
  localparam int unsigned IRQ_PDI = 4;
  localparam int unsigned IRQ_RDI = 5;
  localparam int unsigned IRQ_ERDI = 6;
  localparam int unsigned IRQ_C2 = 7;
  localparam int unsigned IRQ_J1 = 8;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    EV_NONE = 3'd0,
    EV_PTR = 3'd1,
    EV_J1 = 3'd2,
    EV_B3 = 3'd3,
    EV_C2 = 3'd4,
    EV_G1 = 3'd5,
    EV_SCRUB = 3'd6
  } hpm_ev_e;

  // Host-written path configuration, the only copy of the path provisioning
  typedef struct packed {
    fzo_ais_mode_e plm_ais;
    fzo_ais_mode_e uneq_ais;
    fzo_ais_mode_e tim_ais;
    fzo_byte_t     exp_c2;
    logic          lom_en;
    logic          erdi_en;
    logic          tim_en;
    logic          j1_64;
    logic          nim;
  } hpm_cfg_t;

  localparam hpm_cfg_t CFG_RESET = '{
      plm_ais: AIS_MODE_DEFAULT,
      uneq_ais: AIS_MODE_DEFAULT,
      tim_ais: AIS_MODE_DEFAULT,
      exp_c2: C2_EQUIPPED,
      lom_en: 1'b0,
      erdi_en: 1'b0,
      tim_en: 1'b0,
      j1_64: 1'b0,
      nim: 1'b0
  };

  // Path overhead defects kept in the record
  typedef struct packed {
    logic rdip;
    logic rdic;
    logic rdis;
    logic rdi;
    logic pdi;
    logic vcais;
    logic tim;
    logic plm;
    logic uneq;
  } hpm_def_t;

  // One path record. The trace bytes live in the trace memory.
  typedef struct packed {
    fzo_conc_e            conc;
    fzo_byte_t            c2_cand;
    logic [C2_CNT_W-1:0]  c2_cnt;
    fzo_byte_t            c2_acc;
    logic                 c2_valid;
    logic [2:0]           g1_cand;
    logic [G1_CNT_W-1:0]  g1_cnt;
    logic [2:0]           g1_acc;
    fzo_trace_t           j1;
    logic [CRC_CNT_W-1:0] crc_err_cnt;
    logic                 b3_valid;
    logic [BIP_CNT_W-1:0] b3_cnt;
    hpm_def_t             def;
  } hpm_rec_t;

  // Status word of the host window
  typedef struct packed {
    logic [6:0] reserved;
    hpm_def_t   def;
    fzo_conc_e  conc;
    logic [2:0] g1_acc;
    logic       j1_valid;
    logic       c2_valid;
    fzo_byte_t  c2_acc;
  } hpm_status_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Accepted G1 bits 5 to 7 into RDI defects
  function automatic hpm_def_t g1_defects(logic [2:0] code, logic erdi_en);
    hpm_def_t def;
    def = '0;
    if (!erdi_en) begin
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

  function automatic logic [3:0] popcount8(fzo_byte_t value);
    logic [3:0] sum;
    sum = '0;
    for (int i = 0; i < BYTE_W; i++) begin
      sum = sum + 4'(value[i]);
    end
    return sum;
  endfunction

endpackage
