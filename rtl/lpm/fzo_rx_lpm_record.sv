// =============================================================================
// fzo_rx_lpm_record.sv : record update, trace check and report of one lane
// =============================================================================

module fzo_rx_lpm_record
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
  import fzo_trace_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    parameter  int unsigned LANE      = 0,
    localparam int unsigned WORD_NUM  = STS_NUM / 4,
    localparam int unsigned WORD_IW   = $clog2(WORD_NUM),
    localparam int unsigned WORD_SPAN = (WORD_NUM % 2 == 0) ? WORD_NUM : 2 ** WORD_IW,
    localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_SPAN,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    // record read, stage 3
    input logic                     lane_record_valid_q3_i,
    input lpm_ev_t                  lane_record_ev_q3_i,
    input logic                     lane_record_clear_q3_i,
    input logic      [ ENTRY_W-1:0] lane_record_entry_q3_i,
    input logic      [TRIB_K_W-1:0] lane_record_k_q3_i,
    input logic      [ WORD_IW-1:0] lane_record_word_q3_i,
    input logic                     lane_record_slot_fail_q3_i,
    input lpm_info_t                lane_record_info_q3_i,
    input lpm_rec_t                 lane_record_rec_q3_i,
    input lpm_cfg_t                 lane_record_cfg_q3_i,

    // trace memory, access in stage 4, store and swap in stage 5
    output logic                        record_trace_valid_o,
    output logic      [    ENTRY_W-1:0] record_trace_entry_o,
    output logic      [TRACE_POS_W-1:0] record_trace_pos_o,
    input  fzo_byte_t                   trace_record_exp_i,
    input  fzo_byte_t                   trace_record_acc_i,
    input  fzo_byte_t                   trace_record_cand_i,
    output logic                        record_trace_store_o,
    output fzo_byte_t                   record_trace_byte_o,
    output logic                        record_trace_swap_o,

    // updates in flight, stages 4 and 5
    output logic               record_lane_valid_q4_o,
    output logic               record_lane_scrub_q4_o,
    output logic               record_lane_clear_q4_o,
    output logic [ENTRY_W-1:0] record_lane_entry_q4_o,
    output logic               record_lane_valid_q5_o,
    output logic               record_lane_scrub_q5_o,
    output logic               record_lane_clear_q5_o,
    output logic [ENTRY_W-1:0] record_lane_entry_q5_o,

    // record writeback, stage 6
    output logic                   record_lane_wb_valid_q6_o,
    output logic                   record_lane_wb_scrub_q6_o,
    output logic                   record_lane_wb_clear_q6_o,
    output logic     [ENTRY_W-1:0] record_lane_wb_entry_q6_o,
    output lpm_rec_t               record_lane_wb_rec_q6_o,

    output fzo_event_t               record_dcpm_event_o,
    output logic       [IRQ_NUM-1:0] record_irq_change_o
);

  typedef struct packed {
    logic                valid;
    lpm_ev_t             ev;
    logic                clear;
    logic [ENTRY_W-1:0]  entry;
    logic [TRIB_K_W-1:0] k;
    logic [WORD_IW-1:0]  word;
    logic                slot_fail;
    lpm_info_t           info;
  } stage_t;

  stage_t ev_q3;
  stage_t ev_q4;
  stage_t ev_q5;

  assign ev_q3 = '{
          valid: lane_record_valid_q3_i,
          ev: lane_record_ev_q3_i,
          clear: lane_record_clear_q3_i,
          entry: lane_record_entry_q3_i,
          k: lane_record_k_q3_i,
          word: lane_record_word_q3_i,
          slot_fail: lane_record_slot_fail_q3_i,
          info: lane_record_info_q3_i
      };

  // ===========================================================================
  // Stage 4: update and trace access
  // ===========================================================================

  lpm_rec_t rec_q4;
  lpm_cfg_t cfg_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q4 <= '0;
    end else begin
      ev_q4.valid <= ev_q3.valid;
      if (ev_q3.valid) begin
        ev_q4 <= ev_q3;
      end
    end
  end

  // record and configuration data need no reset, ev_q4.valid qualifies them
  always_ff @(posedge clk) begin
    if (ev_q3.valid) begin
      rec_q4 <= lane_record_rec_q3_i;
      cfg_q4 <= lane_record_cfg_q3_i;
    end
  end

  lpm_rec_t                   rec_upd_q4;
  logic                       pend_q4;
  logic     [     PEND_W-1:0] bip_q4;
  logic     [     PEND_W-1:0] rei_q4;
  logic                       j2_store_q4;
  logic     [TRACE_POS_W-1:0] j2_at_q4;
  logic                       j2_end_q4;
  logic                       j2_crc_bad_q4;
  lpm_ev_t                    ev_upd_q4;

  assign ev_upd_q4 = ev_q4.valid ? ev_q4.ev : '0;

  fzo_rx_lpm_upd u_upd (
      .ev_i        (ev_upd_q4),
      .rec_i       (rec_q4),
      .clear_i     (ev_q4.clear),
      .byte_i      (ev_q4.info.data),
      .cfg_i       (cfg_q4),
      .sdh_i       (sdh_i),
      .size_i      (ev_q4.info.size),
      .bip_diff_i  (ev_q4.info.bip_diff),
      .whole_i     (ev_q4.info.whole),
      .srv_fail_i  (ev_q4.info.srv_fail),
      .rec_o       (rec_upd_q4),
      .pend_o      (pend_q4),
      .bip_o       (bip_q4),
      .rei_o       (rei_q4),
      .j2_store_o  (j2_store_q4),
      .j2_at_o     (j2_at_q4),
      .j2_end_o    (j2_end_q4),
      .j2_crc_bad_o(j2_crc_bad_q4)
  );

  // Every J2 byte reads the trace memory, whether it stores or not, so the
  // read enable and address select come from flops
  assign record_trace_valid_o = ev_q4.valid && ev_q4.ev.j2;
  assign record_trace_entry_o = ev_q4.entry;
  assign record_trace_pos_o   = j2_at_q4;

  // ===========================================================================
  // Stage 5: trace compare and record
  // ===========================================================================

  lpm_rec_t                    rec_q5;
  lpm_cfg_t                    cfg_q5;
  logic                        pend_q5;
  logic      [     PEND_W-1:0] bip_q5;
  logic      [     PEND_W-1:0] rei_q5;
  logic                        j2_q5;
  logic                        j2_store_q5;
  logic      [TRACE_POS_W-1:0] j2_at_q5;
  logic                        j2_end_q5;
  logic                        j2_crc_bad_q5;
  lpm_def_t                    def_old_q5;
  logic      [            2:0] label_old_q5;
  logic                        label_ok_old_q5;
  fzo_byte_t                   ext_old_q5;
  logic                        ext_ok_old_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q5 <= '0;
    end else begin
      ev_q5.valid <= ev_q4.valid;
      if (ev_q4.valid) begin
        ev_q5 <= ev_q4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ev_q4.valid) begin
      rec_q5          <= rec_upd_q4;
      cfg_q5          <= cfg_q4;
      pend_q5         <= pend_q4;
      bip_q5          <= bip_q4;
      rei_q5          <= rei_q4;
      j2_q5           <= ev_q4.ev.j2 && !ev_q4.info.srv_fail;
      j2_store_q5     <= j2_store_q4;
      j2_at_q5        <= j2_at_q4;
      j2_end_q5       <= j2_end_q4;
      j2_crc_bad_q5   <= j2_crc_bad_q4;
      def_old_q5      <= rec_q4.def;
      label_old_q5    <= rec_q4.label_acc;
      label_ok_old_q5 <= rec_q4.label_ok;
      ext_old_q5      <= rec_q4.ext_acc;
      ext_ok_old_q5   <= rec_q4.ext_ok;
    end
  end

  lpm_rec_t   rec_fin_q5;
  logic       trace_swap_q5;
  logic       trace_change_q5;

  fzo_trace_t j2_fin_q5;
  logic       tim_fin_q5;

  fzo_trace_check u_trace (
      .valid_i  (ev_q5.valid && j2_q5),
      .tim_en_i (cfg_q5.tim_en),
      .tim_i    (rec_q5.def.tim),
      .trc_i    (rec_q5.j2),
      .store_i  (j2_store_q5),
      .at_i     (MSG_POS_W'(j2_at_q5)),
      .end_i    (j2_end_q5),
      .crc_bad_i(j2_crc_bad_q5),
      .byte_i   (ev_q5.info.data),
      .exp_i    (trace_record_exp_i),
      .acc_i    (trace_record_acc_i),
      .cand_i   (trace_record_cand_i),
      .trc_o    (j2_fin_q5),
      .tim_o    (tim_fin_q5),
      .swap_o   (trace_swap_q5),
      .change_o (trace_change_q5)
  );

  always_comb begin
    rec_fin_q5         = rec_q5;
    rec_fin_q5.j2      = j2_fin_q5;
    rec_fin_q5.def.tim = tim_fin_q5;
  end

  assign record_trace_store_o = ev_q5.valid && j2_q5 && j2_store_q5;
  assign record_trace_byte_o  = ev_q5.info.data;
  assign record_trace_swap_o  = ev_q5.valid && j2_q5 && trace_swap_q5;

  // ===========================================================================
  // Stage 6: writeback and event record
  // ===========================================================================

  lpm_rec_t                     rec_wb;
  fzo_event_t                   event_d;
  fzo_event_t                   event_q6;
  logic           [IRQ_NUM-1:0] change_d;
  logic           [IRQ_NUM-1:0] change_q6;
  fzo_defect_t                  defect_d;
  fzo_ptr_state_e               rep_state;
  logic                         rep_srv;

  // The report keeps its pointer state, and every real byte the type, for
  // the scrub
  always_comb begin
    rec_wb = rec_fin_q5;
    if (!ev_q5.ev.scrub) begin
      rec_wb.lo_type = ev_q5.info.lo_type;
    end
    if (ev_q5.ev.rep) begin
      rec_wb.ptr_state = ev_q5.info.lo_state;
      rec_wb.srv_fail  = ev_q5.info.srv_fail;
    end
  end

  always_comb begin
    if (ev_q5.ev.rep) begin
      rep_state = ev_q5.info.lo_state;
      rep_srv   = ev_q5.info.srv_fail;
    end else begin
      rep_state = rec_fin_q5.ptr_state;
      rep_srv   = rec_fin_q5.srv_fail || ev_q5.slot_fail;
    end
  end

  always_comb begin
    defect_d               = '0;
    defect_d[DEF_LP_AIS]   = rep_state == PTR_AIS;
    defect_d[DEF_LP_LOP]   = rep_state == PTR_LOP;
    defect_d[DEF_LP_SRV]   = rep_srv;
    defect_d[DEF_LP_INIT]  = ev_q5.ev.rep && ev_q5.info.ho_state == PTR_INIT;
    defect_d[DEF_LP_UNEQ]  = rec_fin_q5.def.uneq;
    defect_d[DEF_LP_PLM]   = rec_fin_q5.def.plm;
    defect_d[DEF_LP_TIM]   = rec_fin_q5.def.tim;
    defect_d[DEF_LP_VCAIS] = rec_fin_q5.def.vcais;
    defect_d[DEF_LP_RFI]   = rec_fin_q5.def.rfi;
    defect_d[DEF_LP_RDI]   = rec_fin_q5.def.rdi;
    defect_d[DEF_LP_RDIS]  = rec_fin_q5.def.rdis;
    defect_d[DEF_LP_RDIC]  = rec_fin_q5.def.rdic;
    defect_d[DEF_LP_RDIP]  = rec_fin_q5.def.rdip;
  end

  logic      [WORD_IW+LANE_W-1:0] slot_q5;
  fzo_trib_t                      trib_q5;

  assign slot_q5 = {ev_q5.word, LANE_W'(LANE)};
  assign trib_q5 = TRIB_W'(slot_q5) * TRIB_W'(TRIB_PER_STS) + TRIB_W'(ev_q5.k);

  always_comb begin
    event_d = '0;
    if (ev_q5.valid && (ev_q5.ev.rep || (ev_q5.ev.scrub && rec_fin_q5.live))) begin
      event_d.valid = 1'b1;
      event_d.layer = LAYER_LP;
      event_d.chan = CHAN_W'(trib_q5);
      event_d.lo_type = rec_wb.lo_type;
      event_d.prov = '{
          erdi_en: cfg_q5.erdi_en,
          plm_ais: cfg_q5.plm_ais,
          uneq_ais: cfg_q5.uneq_ais,
          tim_ais: cfg_q5.tim_ais,
          nim: cfg_q5.nim
      };
      event_d.defect = defect_d;
      event_d.scrub = ev_q5.ev.scrub;
      if (ev_q5.ev.rep) begin
        event_d.pj_inc    = {1'b0, ev_q5.info.lo_inc};
        event_d.pj_dec    = {1'b0, ev_q5.info.lo_dec};
        event_d.bip_valid = pend_q5;
        event_d.bip_err   = pend_q5 ? CNT_W'(bip_q5) : '0;
        event_d.rei_valid = pend_q5;
        event_d.rei       = pend_q5 ? CNT_W'(rei_q5) : '0;
      end
    end
  end

  always_comb begin
    change_d = '0;
    if (ev_q5.valid) begin
      change_d[IRQ_UNEQ] = rec_fin_q5.def.uneq != def_old_q5.uneq;
      change_d[IRQ_PLM] = rec_fin_q5.def.plm != def_old_q5.plm;
      change_d[IRQ_TIM] = rec_fin_q5.def.tim != def_old_q5.tim;
      change_d[IRQ_VCAIS] = rec_fin_q5.def.vcais != def_old_q5.vcais;
      change_d[IRQ_RFI] = rec_fin_q5.def.rfi != def_old_q5.rfi;
      change_d[IRQ_RDI] = rec_fin_q5.def.rdi != def_old_q5.rdi;
      change_d[IRQ_ERDI]  = {rec_fin_q5.def.rdis, rec_fin_q5.def.rdic, rec_fin_q5.def.rdip}
                         != {def_old_q5.rdis, def_old_q5.rdic, def_old_q5.rdip};
      change_d[IRQ_LABEL] = rec_fin_q5.label_acc != label_old_q5
                         || rec_fin_q5.label_ok != label_ok_old_q5;
      change_d[IRQ_EXT] = rec_fin_q5.ext_acc != ext_old_q5 || rec_fin_q5.ext_ok != ext_ok_old_q5;
      change_d[IRQ_J2] = trace_change_q5;
    end
  end

  logic                   wb_valid_q6;
  logic                   wb_scrub_q6;
  logic                   wb_clear_q6;
  logic     [ENTRY_W-1:0] wb_entry_q6;
  lpm_rec_t               wb_rec_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q6 <= 1'b0;
      wb_scrub_q6 <= 1'b0;
      wb_clear_q6 <= 1'b0;
      wb_entry_q6 <= '0;
      event_q6    <= '0;
      change_q6   <= '0;
    end else begin
      wb_valid_q6 <= ev_q5.valid;
      event_q6    <= event_d;
      change_q6   <= change_d;
      if (ev_q5.valid) begin
        wb_scrub_q6 <= ev_q5.ev.scrub;
        wb_clear_q6 <= ev_q5.clear;
        wb_entry_q6 <= ev_q5.entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ev_q5.valid) begin
      wb_rec_q6 <= rec_wb;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign record_lane_valid_q4_o    = ev_q4.valid;
  assign record_lane_scrub_q4_o    = ev_q4.ev.scrub;
  assign record_lane_clear_q4_o    = ev_q4.clear;
  assign record_lane_entry_q4_o    = ev_q4.entry;
  assign record_lane_valid_q5_o    = ev_q5.valid;
  assign record_lane_scrub_q5_o    = ev_q5.ev.scrub;
  assign record_lane_clear_q5_o    = ev_q5.clear;
  assign record_lane_entry_q5_o    = ev_q5.entry;

  assign record_lane_wb_valid_q6_o = wb_valid_q6;
  assign record_lane_wb_scrub_q6_o = wb_scrub_q6;
  assign record_lane_wb_clear_q6_o = wb_clear_q6;
  assign record_lane_wb_entry_q6_o = wb_entry_q6;
  assign record_lane_wb_rec_q6_o   = wb_rec_q6;

  assign record_dcpm_event_o       = event_q6;
  assign record_irq_change_o       = change_q6;

  // Most byte fields and configuration bits are only needed by the update
  logic unused_record;
  assign unused_record = ^{ev_q5.info.bip_diff, ev_q5.info.whole, ev_q5.info.size, cfg_q5};

endmodule
