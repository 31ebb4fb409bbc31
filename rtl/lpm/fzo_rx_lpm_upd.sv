// =============================================================================
// fzo_rx_lpm_upd.sv : tributary record update for one byte
// =============================================================================

module fzo_rx_lpm_upd
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
  import fzo_trace_pkg::*;
(
    input lpm_ev_t         ev_i,
    input lpm_rec_t        rec_i,
    input logic            clear_i,
    input fzo_byte_t       byte_i,
    input lpm_cfg_t        cfg_i,
    input logic            sdh_i,
    input logic      [1:0] size_i,
    input logic      [1:0] bip_diff_i,
    input logic            whole_i,
    input logic            srv_fail_i,

    output lpm_rec_t                   rec_o,
    output logic                       pend_o,
    output logic     [     PEND_W-1:0] bip_o,
    output logic     [     PEND_W-1:0] rei_o,
    output logic                       j2_store_o,
    output logic     [TRACE_POS_W-1:0] j2_at_o,
    output logic                       j2_end_o,
    output logic                       j2_crc_bad_o
);

  // ===========================================================================
  // Channel clear
  // ===========================================================================

  lpm_rec_t rec;
  logic     real_ev;
  logic     apply;
  logic     erdi;

  assign rec     = clear_i ? '0 : rec_i;
  assign real_ev = ev_i.v5 || ev_i.j2 || ev_i.k4 || ev_i.rep;
  assign apply   = !srv_fail_i && !ev_i.scrub;
  assign erdi    = !sdh_i && cfg_i.erdi_en;

  // ===========================================================================
  // Filters
  // ===========================================================================

  logic [            2:0] label_cand;
  logic [LABEL_CNT_W-1:0] label_cnt;
  logic [            2:0] label_acc;
  logic                   label_accept;

  fzo_rx_hpm_filt #(
      .WIDTH(3),
      .CNT_W(LABEL_CNT_W)
  ) u_label_filt (
      .value_i  (byte_i[3:1]),
      .persist_i(LABEL_PERSIST),
      .cand_i   (rec.label_cand),
      .cnt_i    (rec.label_cnt),
      .acc_i    (rec.label_acc),
      .cand_o   (label_cand),
      .cnt_o    (label_cnt),
      .acc_o    (label_acc),
      .accept_o (label_accept)
  );

  logic [          2:0] rdi_code;
  logic [RDI_CNT_W-1:0] rdi_persist;
  logic [          2:0] rdi_cand;
  logic [RDI_CNT_W-1:0] rdi_cnt;
  logic [          2:0] rdi_acc;
  logic                 rdi_accept;

  // V5 bit 8 alone, or Z7 bits 5 to 7 with ERDI
  assign rdi_code    = ev_i.k4 ? byte_i[3:1] : {byte_i[0], 2'b00};
  assign rdi_persist = sdh_i ? RDI_PERSIST_SDH : RDI_PERSIST_SONET;

  fzo_rx_hpm_filt #(
      .WIDTH(3),
      .CNT_W(RDI_CNT_W)
  ) u_rdi_filt (
      .value_i  (rdi_code),
      .persist_i(rdi_persist),
      .cand_i   (rec.rdi_cand),
      .cnt_i    (rec.rdi_cnt),
      .acc_i    (rec.rdi_acc),
      .cand_o   (rdi_cand),
      .cnt_o    (rdi_cnt),
      .acc_o    (rdi_acc),
      .accept_o (rdi_accept)
  );

  logic                 rfi_cand;
  logic [RDI_CNT_W-1:0] rfi_cnt;
  logic                 rfi_acc;
  logic                 rfi_accept;

  fzo_rx_hpm_filt #(
      .WIDTH(1),
      .CNT_W(RDI_CNT_W)
  ) u_rfi_filt (
      .value_i  (byte_i[4]),
      .persist_i(rdi_persist),
      .cand_i   (rec.rfi_cand),
      .cnt_i    (rec.rfi_cnt),
      .acc_i    (rec.rfi_acc),
      .cand_o   (rfi_cand),
      .cnt_o    (rfi_cnt),
      .acc_o    (rfi_acc),
      .accept_o (rfi_accept)
  );

  // ===========================================================================
  // Extended signal label
  // ===========================================================================

  logic      [     MFAS_W-1:0] ext_hist;
  logic      [  EXT_POS_W-1:0] ext_pos;
  logic                        ext_align;
  logic                        ext_found;
  logic                        ext_label;
  fzo_byte_t                   ext_cand;
  logic      [LABEL_CNT_W-1:0] ext_cnt;
  fzo_byte_t                   ext_acc;
  logic                        ext_accept;

  assign ext_hist  = {rec.ext_hist[MFAS_W-2:0], byte_i[7]};
  assign ext_found = ext_hist == EXT_MFAS;

  always_comb begin
    ext_align = rec.ext_align;
    ext_pos   = rec.ext_pos + EXT_POS_W'(1);
    if (ext_found) begin
      ext_align = 1'b1;
      ext_pos   = EXT_POS_MFAS;
    end else if (ext_pos == EXT_POS_MFAS) begin
      ext_align = 1'b0;
    end
  end

  assign ext_label = ext_align && ext_pos == EXT_POS_LABEL;

  fzo_rx_hpm_filt #(
      .WIDTH(BYTE_W),
      .CNT_W(LABEL_CNT_W)
  ) u_ext_filt (
      .value_i  (ext_hist[BYTE_W-1:0]),
      .persist_i(LABEL_PERSIST),
      .cand_i   (rec.ext_cand),
      .cnt_i    (rec.ext_cnt),
      .acc_i    (rec.ext_acc),
      .cand_o   (ext_cand),
      .cnt_o    (ext_cnt),
      .acc_o    (ext_acc),
      .accept_o (ext_accept)
  );

  // ===========================================================================
  // Label defects
  // ===========================================================================

  // Defects use the label state after this byte and the current configuration
  logic      [2:0] lab;
  logic            lab_ok;
  fzo_byte_t       ext;
  logic            ext_ok;
  logic            label_match;
  lpm_def_t        label_def;

  always_comb begin
    lab    = rec.label_acc;
    lab_ok = rec.label_ok;
    ext    = rec.ext_acc;
    ext_ok = rec.ext_ok;
    if (ev_i.v5) begin
      lab    = label_acc;
      lab_ok = rec.label_ok || label_accept;
    end
    if (ev_i.k4 && ext_label) begin
      ext    = ext_acc;
      ext_ok = rec.ext_ok || ext_accept;
    end
  end

  assign label_match = (lab == cfg_i.exp_label
                        && !(lab == LABEL_EXTENDED && ext_ok && ext != cfg_i.exp_ext))
                     || (lab == LABEL_UNEQ)
                     || (lab == LABEL_EQUIPPED && cfg_i.exp_label != LABEL_UNEQ)
                     || (cfg_i.exp_label == LABEL_EQUIPPED && lab != LABEL_UNEQ)
                     || (sdh_i && lab == LABEL_VCAIS);

  always_comb begin
    label_def = rec.def;
    label_def.uneq  = lab_ok && lab == LABEL_UNEQ
                    && (!(sdh_i && cfg_i.nim) || rec.j2.zero == ZERO_PERSIST);
    label_def.vcais = lab_ok && sdh_i && cfg_i.nim && lab == LABEL_VCAIS;
    label_def.plm = lab_ok && (!sdh_i || !cfg_i.nim) && !label_match;
  end

  // ===========================================================================
  // J2 framing and CRC-7
  // ===========================================================================

  fzo_trace_t                 j2_trc;
  lpm_rec_t                   j2_rec;
  logic                       j2_store;
  logic                       j2_end;
  logic       [MSG_POS_W-1:0] j2_at;
  logic                       j2_crc_bad;

  fzo_trace_frame u_j2_frame (
      .trc_i      (rec.j2),
      .byte_i     (byte_i),
      .long_i     (1'b0),
      .crc_check_i(!cfg_i.j2_crc_off),
      .trc_o      (j2_trc),
      .store_o    (j2_store),
      .at_o       (j2_at),
      .end_o      (j2_end),
      .crc_bad_o  (j2_crc_bad)
  );

  always_comb begin
    j2_rec    = rec;
    j2_rec.j2 = j2_trc;
    if (j2_crc_bad) begin
      j2_rec.crc_err_cnt = rec.crc_err_cnt + CRC_CNT_W'(1);
    end
  end

  // ===========================================================================
  // Record update
  // ===========================================================================

  logic     [1:0] bip_count;
  logic     [1:0] rei_count;
  logic           rdi_take;
  logic     [2:0] rdi_now;
  lpm_def_t       rdi_def;

  // Only a whole VC is checked, so the first after a reset or jump counts 0
  assign bip_count    = !whole_i ? '0 : 2'(bip_diff_i[1]) + 2'(bip_diff_i[0]);
  assign rei_count    = {1'b0, byte_i[5]};
  assign rdi_take     = (ev_i.v5 && !erdi) || (ev_i.k4 && erdi);
  assign rdi_now      = rdi_take ? rdi_acc : rec.rdi_acc;
  assign rdi_def      = rdi_defects(rdi_now, erdi);

  assign j2_store_o   = ev_i.j2 && apply && j2_store;
  assign j2_at_o      = TRACE_POS_W'(j2_at);
  assign j2_end_o     = ev_i.j2 && apply && j2_end;
  assign j2_crc_bad_o = ev_i.j2 && apply && j2_crc_bad;

  logic unused_upd;
  // J2 positions stay below 16, so the top bits of j2_at are always 0
  assign unused_upd = ^{cfg_i.tim_en, cfg_i.tim_ais, cfg_i.uneq_ais, cfg_i.plm_ais, rdi_accept, label_def, rdi_def,
                        rfi_accept, j2_at[MSG_POS_W-1:TRACE_POS_W]};

  always_comb begin
    rec_o = rec;

    if (real_ev) begin
      rec_o.live = 1'b1;
    end

    if (ev_i.j2 && apply) begin
      rec_o      = j2_rec;
      rec_o.live = 1'b1;
    end

    if (ev_i.v5 && apply) begin
      rec_o.label_cand = label_cand;
      rec_o.label_cnt  = label_cnt;
      rec_o.label_acc  = label_acc;
      rec_o.label_ok   = lab_ok;
      rec_o.def.uneq   = label_def.uneq;
      rec_o.def.vcais  = label_def.vcais;
      rec_o.def.plm    = label_def.plm;
      if (size_i == SIZE_VT15) begin
        rec_o.rfi_cand = rfi_cand;
        rec_o.rfi_cnt  = rfi_cnt;
        rec_o.rfi_acc  = rfi_acc;
        rec_o.def.rfi  = rfi_acc;
      end
      if (rdi_take) begin
        rec_o.rdi_cand = rdi_cand;
        rec_o.rdi_cnt  = rdi_cnt;
        rec_o.rdi_acc  = rdi_acc;
      end
      rec_o.def.rdi  = rdi_def.rdi;
      rec_o.def.rdis = rdi_def.rdis;
      rec_o.def.rdic = rdi_def.rdic;
      rec_o.def.rdip = rdi_def.rdip;
      rec_o.pend     = 1'b1;
      rec_o.bip_pend = pend_add(rec.bip_pend, bip_count);
      rec_o.rei_pend = pend_add(rec.rei_pend, rei_count);
    end

    if (ev_i.k4 && apply) begin
      rec_o.ext_hist  = ext_hist;
      rec_o.ext_pos   = ext_pos;
      rec_o.ext_align = ext_align;
      if (!ext_align) begin
        rec_o.ext_cnt = '0;
      end else if (ext_label) begin
        rec_o.ext_cand = ext_cand;
        rec_o.ext_cnt  = ext_cnt;
        rec_o.ext_acc  = ext_acc;
        rec_o.ext_ok   = ext_ok;
      end
      rec_o.def.uneq  = label_def.uneq;
      rec_o.def.vcais = label_def.vcais;
      rec_o.def.plm   = label_def.plm;
      if (rdi_take) begin
        rec_o.rdi_cand = rdi_cand;
        rec_o.rdi_cnt  = rdi_cnt;
        rec_o.rdi_acc  = rdi_acc;
      end
      rec_o.def.rdi  = rdi_def.rdi;
      rec_o.def.rdis = rdi_def.rdis;
      rec_o.def.rdic = rdi_def.rdic;
      rec_o.def.rdip = rdi_def.rdip;
    end

    // The report takes the pending counts
    if (ev_i.rep) begin
      rec_o.pend     = 1'b0;
      rec_o.bip_pend = '0;
      rec_o.rei_pend = '0;
    end
  end

  // Counts of the report, including a V5 applied by the same byte
  always_comb begin
    pend_o = 1'b0;
    bip_o  = '0;
    rei_o  = '0;
    if (ev_i.rep) begin
      pend_o = rec.pend || (ev_i.v5 && apply);
      if (ev_i.v5 && apply) begin
        bip_o = pend_add(rec.bip_pend, bip_count);
        rei_o = pend_add(rec.rei_pend, rei_count);
      end else begin
        bip_o = rec.bip_pend;
        rei_o = rec.rei_pend;
      end
    end
  end

endmodule
