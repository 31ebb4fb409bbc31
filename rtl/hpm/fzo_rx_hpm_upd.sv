// =============================================================================
// fzo_rx_hpm_upd.sv : path record update for one overhead byte
// =============================================================================

module fzo_rx_hpm_upd
  import fzo_pkg::*;
  import fzo_rx_hpm_pkg::*;
  import fzo_trace_pkg::*;
(
    input hpm_ev_e   ev_i,
    input hpm_rec_t  rec_i,
    input fzo_byte_t byte_i,
    input hpm_cfg_t  cfg_i,
    input logic      sdh_i,
    input fzo_byte_t b3_diff_i,
    input logic      b3_ok_i,
    input fzo_conc_e conc_i,
    input logic      clear_i,

    output hpm_rec_t                   rec_o,
    output fzo_cnt_t                   rei_o,
    output logic                       bip_valid_o,
    output fzo_cnt_t                   bip_err_o,
    output logic                       j1_store_o,
    output logic     [TRACE_POS_W-1:0] j1_at_o,
    output logic                       j1_end_o,
    output logic                       j1_crc_bad_o
);

  // ===========================================================================
  // Channel clear and structure change
  // ===========================================================================

  hpm_rec_t rec_clr;
  hpm_rec_t rec;

  assign rec_clr = clear_i ? '0 : rec_i;

  // A new structure clears the path state but keeps the trace format
  always_comb begin
    rec = rec_clr;
    if (ev_i != EV_SCRUB && conc_i != rec_clr.conc) begin
      rec.conc        = conc_i;
      rec.c2_cand     = '0;
      rec.c2_cnt      = '0;
      rec.c2_acc      = '0;
      rec.c2_valid    = 1'b0;
      rec.g1_cand     = '0;
      rec.g1_cnt      = '0;
      rec.g1_acc      = '0;
      rec.j1          = '{long_fmt: rec_clr.j1.long_fmt, default: '0};
      rec.crc_err_cnt = '0;
      rec.b3_valid    = 1'b0;
      rec.b3_cnt      = '0;
      rec.def         = '0;
    end
  end

  // ===========================================================================
  // C2 filter
  // ===========================================================================

  fzo_byte_t                c2_cand;
  logic      [C2_CNT_W-1:0] c2_cnt;
  fzo_byte_t                c2_acc;
  logic                     c2_accept;

  fzo_rx_hpm_filt #(
      .WIDTH(BYTE_W),
      .CNT_W(C2_CNT_W)
  ) u_c2_filt (
      .value_i  (byte_i),
      .persist_i(C2_PERSIST),
      .cand_i   (rec.c2_cand),
      .cnt_i    (rec.c2_cnt),
      .acc_i    (rec.c2_acc),
      .cand_o   (c2_cand),
      .cnt_o    (c2_cnt),
      .acc_o    (c2_acc),
      .accept_o (c2_accept)
  );

  // ===========================================================================
  // G1 RDI and ERDI filter
  // ===========================================================================

  logic [         2:0] g1_code;
  logic [G1_CNT_W-1:0] g1_persist;
  logic [         2:0] g1_cand;
  logic [G1_CNT_W-1:0] g1_cnt;
  logic [         2:0] g1_acc;
  logic                g1_accept;

  // ERDI off: only bit 5 is filtered
  assign g1_code    = cfg_i.erdi_en ? byte_i[3:1] : {byte_i[3], 2'b00};
  assign g1_persist = sdh_i ? RDI_PERSIST_SDH : RDI_PERSIST_SONET;

  fzo_rx_hpm_filt #(
      .WIDTH(3),
      .CNT_W(G1_CNT_W)
  ) u_g1_filt (
      .value_i  (g1_code),
      .persist_i(g1_persist),
      .cand_i   (rec.g1_cand),
      .cnt_i    (rec.g1_cnt),
      .acc_i    (rec.g1_acc),
      .cand_o   (g1_cand),
      .cnt_o    (g1_cnt),
      .acc_o    (g1_acc),
      .accept_o (g1_accept)
  );

  // ===========================================================================
  // Label defects from the accepted C2
  // ===========================================================================

  logic      c2_valid_new;
  logic      pdi_code;
  logic      c2_match;
  hpm_def_t  label_def;
  fzo_byte_t exp_c2;

  assign c2_valid_new = rec.c2_valid || c2_accept;
  assign exp_c2 = cfg_i.exp_c2;
  assign pdi_code = (c2_acc >= C2_PDI_LOW) && (c2_acc <= C2_PDI_HIGH);

  assign c2_match = (c2_acc == exp_c2)
                  || (c2_acc == C2_UNEQ)
                  || (c2_acc == C2_EQUIPPED && exp_c2 != C2_UNEQ)
                  || (exp_c2 == C2_EQUIPPED && c2_acc != C2_UNEQ)
                  || (sdh_i && c2_acc == C2_VCAIS)
                  || (!sdh_i && pdi_code);

  always_comb begin
    label_def = rec.def;
    label_def.uneq  = c2_valid_new && c2_acc == C2_UNEQ
                    && (!(sdh_i && cfg_i.nim) || rec.j1.zero == ZERO_PERSIST);
    label_def.vcais = c2_valid_new && sdh_i && cfg_i.nim && c2_acc == C2_VCAIS;
    label_def.pdi = c2_valid_new && !sdh_i && pdi_code;
    label_def.plm = c2_valid_new && (!sdh_i || !cfg_i.nim) && !c2_match;
  end

  // ===========================================================================
  // J1 framing and CRC-7
  // ===========================================================================

  // Compare, count and acceptance follow in the trace stage, once the trace
  // memory has returned the bytes of this position.
  fzo_trace_t                   j1_trc;
  hpm_rec_t                     j1_rec;
  logic                         j1_store;
  logic                         j1_end;
  logic       [TRACE_POS_W-1:0] j1_at;
  logic                         j1_crc_bad;

  fzo_trace_frame u_j1_frame (
      .trc_i      (rec.j1),
      .byte_i     (byte_i),
      .long_i     (cfg_i.j1_64),
      .crc_check_i(!cfg_i.j1_64),
      .trc_o      (j1_trc),
      .store_o    (j1_store),
      .at_o       (j1_at),
      .end_o      (j1_end),
      .crc_bad_o  (j1_crc_bad)
  );

  always_comb begin
    j1_rec    = rec;
    j1_rec.j1 = j1_trc;
    if (j1_crc_bad) begin
      j1_rec.crc_err_cnt = rec.crc_err_cnt + CRC_CNT_W'(1);
    end
  end

  // ===========================================================================
  // Record update
  // ===========================================================================

  logic     [3:0] b3_bits;
  hpm_def_t       rdi_def;
  logic     [3:0] rei_raw;

  assign b3_bits = popcount8(b3_diff_i);
  assign rei_raw = (byte_i[7:4] > 4'd8) ? 4'd0 : byte_i[7:4];
  assign rdi_def = g1_defects(g1_acc, cfg_i.erdi_en);

  logic unused_upd;
  assign unused_upd = ^{
    cfg_i.tim_en, cfg_i.lom_en, cfg_i.tim_ais, cfg_i.uneq_ais, cfg_i.plm_ais, g1_accept, rdi_def
  };

  assign j1_store_o = ev_i == EV_J1 && j1_store;
  assign j1_at_o = j1_at;
  assign j1_end_o = ev_i == EV_J1 && j1_end;
  assign j1_crc_bad_o = ev_i == EV_J1 && j1_crc_bad;

  always_comb begin
    rec_o       = rec;
    rei_o       = '0;
    bip_valid_o = 1'b0;
    bip_err_o   = '0;

    unique case (ev_i)
      EV_PTR: rec_o = rec;

      EV_SCRUB: rec_o = rec;

      EV_J1: rec_o = j1_rec;

      EV_B3: begin
        rec_o.b3_valid = b3_ok_i;
        rec_o.b3_cnt   = b3_bits;
      end

      EV_C2: begin
        rec_o.c2_cand  = c2_cand;
        rec_o.c2_cnt   = c2_cnt;
        rec_o.c2_acc   = c2_acc;
        rec_o.c2_valid = c2_valid_new;
        rec_o.def      = label_def;
      end

      EV_G1: begin
        rec_o.g1_cand  = g1_cand;
        rec_o.g1_cnt   = g1_cnt;
        rec_o.g1_acc   = g1_acc;
        rec_o.def.rdi  = rdi_def.rdi;
        rec_o.def.rdis = rdi_def.rdis;
        rec_o.def.rdic = rdi_def.rdic;
        rec_o.def.rdip = rdi_def.rdip;
        rec_o.b3_valid = 1'b0;
        rei_o          = CNT_W'(rei_raw);
        bip_valid_o    = rec.b3_valid;
        bip_err_o      = rec.b3_valid ? CNT_W'(rec.b3_cnt) : '0;
      end

      default: rec_o = rec;
    endcase
  end

endmodule
