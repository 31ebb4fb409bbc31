// =============================================================================
// lpm_model.svh : low-order path monitor bench model
// =============================================================================

// ===========================================================================
// Tributary configuration and record
// ===========================================================================

class lpm_cfg;
  bit       nim;
  bit       tim_en;
  bit       erdi_en;
  bit       crc_off;
  bit [2:0] exp_label;
  bit [7:0] exp_ext;
  bit [1:0] tim_ais;
  bit [1:0] uneq_ais;
  bit [1:0] plm_ais;
  byte_t    exp_trace[16];

  function new();
    exp_label = 3'b001;
  endfunction

  function bit [31:0] word();
    return {10'b0, plm_ais, uneq_ais, tim_ais, exp_ext, 1'b0, exp_label, crc_off, erdi_en, tim_en,
            nim};
  endfunction
endclass

// Byte table entry and record of one tributary
class lpm_rec;
  // byte table, never cleared by a channel clear
  bit          run;
  int unsigned count;
  int unsigned size;
  bit    [1:0] sum;
  int unsigned v5_applied;
  int unsigned v5_unchecked;

  // record
  bit          live;
  int unsigned lo_type;
  bit    [2:0] label_cand;
  int unsigned label_cnt;
  bit    [2:0] label;
  bit          label_ok;
  bit    [2:0] rdi_cand;
  int unsigned rdi_cnt;
  bit    [2:0] rdi_code;
  bit          rfi_cand;
  int unsigned rfi_cnt;
  bit          rfi;
  bit   [10:0] ext_hist;
  bit          aligned;
  int unsigned ext_pos;
  bit    [7:0] ext_cand;
  int unsigned ext_cnt;
  bit    [7:0] ext;
  bit          ext_ok;
  bit          j2_aligned;
  int unsigned j2_pos;
  byte_t       j2_msg      [16];
  byte_t       j2_last     [16];
  byte_t       j2_acc      [16];
  bit          j2_mismatch;
  bit          j2_differs;
  bit          j2_ok;
  int unsigned j2_cnt;
  int unsigned j2_zero;
  int unsigned crc_errors;
  bit          uneq;
  bit          plm;
  bit          tim;
  bit          vcais;
  int unsigned bip_pend;
  int unsigned rei_pend;
  bit          v5_seen;
  bit          erdi;

  // Channel clear: every record field to its initial state
  function void clear();
    live       = 0;
    lo_type    = 0;
    label_cand = 0;
    label_cnt  = 0;
    label      = 0;
    label_ok   = 0;
    rdi_cand   = 0;
    rdi_cnt    = 0;
    rdi_code   = 0;
    rfi_cand   = 0;
    rfi_cnt    = 0;
    rfi        = 0;
    ext_hist   = 0;
    aligned    = 0;
    ext_pos    = 0;
    ext_cand   = 0;
    ext_cnt    = 0;
    ext        = 0;
    ext_ok     = 0;
    j2_aligned = 0;
    j2_pos     = 0;
    j2_ok      = 0;
    j2_cnt     = 0;
    j2_zero    = 0;
    crc_errors = 0;
    uneq       = 0;
    plm        = 0;
    tim        = 0;
    vcais      = 0;
    bip_pend   = 0;
    rei_pend   = 0;
    v5_seen    = 0;
  endfunction

  function bit [31:0] status();
    return {4'b0, rdip_bit(), rdic_bit(), rdis_bit(), rdi_bit(), rfi, vcais, tim, plm, uneq, live,
            rdi_code, j2_ok, aligned, ext_ok, ext, label_ok, label};
  endfunction

  // RDI code as filtered, decoded per the ERDI table
  function bit rdi_bit();
    if (!erdi) return rdi_code[2];
    return rdi_code inside {3'b100, 3'b101, 3'b111, 3'b110};
  endfunction

  function bit rdis_bit();
    return erdi && (rdi_code inside {3'b100, 3'b101, 3'b111});
  endfunction

  function bit rdic_bit();
    return erdi && rdi_code == 3'b110;
  endfunction

  function bit rdip_bit();
    return erdi && rdi_code == 3'b010;
  endfunction
endclass

// Expected event record of one V3 byte or TU-3 H3 byte
typedef struct {
  int unsigned  chan;
  int unsigned  lo_type;
  bit    [15:0] defect;
  bit           bip_valid;
  int unsigned  bip_err;
  int unsigned  rei;
  bit           pj_inc;
  bit           pj_dec;
  bit    [7:0]  prov;
} lpm_report_t;

// ===========================================================================
// Model
// ===========================================================================

class lpm_model;
  bit     sdh;
  lpm_cfg cfg[int unsigned];
  lpm_rec rec[int unsigned];

  function lpm_cfg cfg_of(int unsigned t);
    if (!cfg.exists(t)) cfg[t] = new();
    return cfg[t];
  endfunction

  function lpm_rec rec_of(int unsigned t);
    if (!rec.exists(t)) begin
      rec[t] = new();
      rec[t].clear();
    end
    return rec[t];
  endfunction

  static function bit [1:0] fold(byte_t value);
    return {value[7] ^ value[5] ^ value[3] ^ value[1], value[6] ^ value[4] ^ value[2] ^ value[0]};
  endfunction

  function int unsigned persistence();
    return sdh ? 5 : 10;
  endfunction

  // Label defects from the accepted labels and the configuration
  function void label_defects(lpm_rec r, lpm_cfg c);
    bit [2:0] a = r.label;
    bit [2:0] e = c.exp_label;
    bit       mismatch;
    r.uneq  = 0;
    r.plm   = 0;
    r.vcais = 0;
    if (!r.label_ok) return;
    mismatch = 1;
    if (a == e) mismatch = (a == 3'b101 && r.ext_ok && r.ext != c.exp_ext);
    else if (a == 3'b000) mismatch = 0;
    else if (a == 3'b001 && e != 3'b000) mismatch = 0;
    else if (e == 3'b001 && a != 3'b000) mismatch = 0;
    else if (a == 3'b111 && sdh) mismatch = 0;
    r.uneq = (a == 3'b000) && !(sdh && c.nim && r.j2_zero < 5);
    if (sdh) begin
      r.vcais = (a == 3'b111) && c.nim;
      r.plm   = mismatch && !c.nim;
    end else begin
      r.plm = mismatch;
    end
  endfunction

  function void filter3(ref bit [2:0] cand, ref int unsigned cnt, ref bit [2:0] acc,
                        input bit [2:0] value, input int unsigned limit);
    if (cnt > 0 && value == cand) begin
      if (cnt < limit) cnt++;
    end else begin
      cand = value;
      cnt  = 1;
    end
    if (cnt >= limit) acc = cand;
  endfunction

  function void v5(lpm_rec r, lpm_cfg c, byte_t value, bit [1:0] sum, bit whole, int unsigned size);
    bit [1:0] diff = sum ^ value[7:6];
    int unsigned violations;
    violations = whole ? int'(diff[1]) + int'(diff[0]) : 0;
    r.v5_applied++;
    if (!whole) r.v5_unchecked++;
    r.bip_pend = (r.bip_pend + violations > 7) ? 7 : r.bip_pend + violations;
    r.rei_pend = (r.rei_pend + value[5] > 7) ? 7 : r.rei_pend + value[5];
    r.v5_seen  = 1;

    // label
    if (r.label_cnt > 0 && value[3:1] == r.label_cand) begin
      if (r.label_cnt < 5) r.label_cnt++;
    end else begin
      r.label_cand = value[3:1];
      r.label_cnt  = 1;
    end
    if (r.label_cnt >= 5) begin
      r.label    = r.label_cand;
      r.label_ok = 1;
    end

    // RDI from V5 bit 8 unless ERDI takes it from Z7
    r.erdi = !sdh && c.erdi_en;
    if (!r.erdi) filter3(r.rdi_cand, r.rdi_cnt, r.rdi_code, {value[0], 2'b00}, persistence());

    // RFI of a VT1.5 only
    if (size == 1) begin
      if (r.rfi_cnt > 0 && value[4] == r.rfi_cand) begin
        if (r.rfi_cnt < persistence()) r.rfi_cnt++;
      end else begin
        r.rfi_cand = value[4];
        r.rfi_cnt  = 1;
      end
      if (r.rfi_cnt >= persistence()) r.rfi = r.rfi_cand;
    end
    label_defects(r, c);
  endfunction

  function void k4(lpm_rec r, lpm_cfg c, byte_t value);
    r.ext_hist = {r.ext_hist[9:0], value[7]};
    if (r.ext_hist == 11'b0111_1111_110) begin
      r.aligned = 1;
      r.ext_pos = 11;
    end else if (r.aligned) begin
      r.ext_pos = (r.ext_pos == 32) ? 1 : r.ext_pos + 1;
      if (r.ext_pos == 11) begin
        r.aligned = 0;
        r.ext_cnt = 0;
      end
    end
    if (r.aligned && r.ext_pos == 20) begin
      bit [7:0] value8 = r.ext_hist[7:0];
      if (r.ext_cnt > 0 && value8 == r.ext_cand) begin
        if (r.ext_cnt < 5) r.ext_cnt++;
      end else begin
        r.ext_cand = value8;
        r.ext_cnt  = 1;
      end
      if (r.ext_cnt >= 5) begin
        r.ext    = r.ext_cand;
        r.ext_ok = 1;
      end
    end
    r.erdi = !sdh && c.erdi_en;
    if (r.erdi) filter3(r.rdi_cand, r.rdi_cnt, r.rdi_code, value[3:1], persistence());
    label_defects(r, c);
  endfunction

  function void j2(lpm_rec r, lpm_cfg c, byte_t value);
    int pos = -1;
    r.j2_zero = (value == 8'h00) ? ((r.j2_zero < 5) ? r.j2_zero + 1 : 5) : 0;
    if (!c.tim_en) r.tim = 0;

    // framing on bit 1
    if (value[7]) begin
      if (!r.j2_aligned || r.j2_pos != 15) r.j2_cnt = 0;
      r.j2_aligned  = 1;
      pos           = 0;
      r.j2_differs  = 0;
      r.j2_mismatch = 0;
    end else if (r.j2_aligned) begin
      if (r.j2_pos == 15) begin
        r.j2_aligned = 0;
        r.j2_cnt     = 0;
      end else pos = r.j2_pos + 1;
    end
    if (pos < 0) return;
    r.j2_pos = pos;
    if (value != r.j2_last[pos]) r.j2_differs = 1;
    if (value != c.exp_trace[pos]) r.j2_mismatch = 1;
    r.j2_last[pos] = value;
    r.j2_msg[pos]  = value;
    if (pos != 15) return;

    // message end
    begin
      byte_t    check[16] = r.j2_msg;
      bit [6:0] crc;
      bit       accepted = 0;
      check[0][6:0] = 0;
      crc = crc7(check);
      if (!c.crc_off && crc != r.j2_msg[0][6:0]) begin
        r.j2_cnt = 0;
        r.crc_errors++;
      end else begin
        r.j2_cnt = (r.j2_differs || r.j2_cnt == 0) ? 1 : (r.j2_cnt < 3 ? r.j2_cnt + 1 : 3);
        if (r.j2_cnt == 3) begin
          r.j2_acc = r.j2_msg;
          r.j2_ok  = 1;
          accepted = 1;
        end
      end
      if (c.tim_en) begin
        if (accepted) r.tim = r.j2_mismatch;
        else begin
          r.tim = 0;
          if (r.j2_ok) foreach (r.j2_acc[i]) if (r.j2_acc[i] != c.exp_trace[i]) r.tim = 1;
        end
      end
    end
  endfunction

  // One tributary byte at the unit's input. Returns 1 with the record when
  // the byte is a V3.
  function bit byte_in(fzo_lane_mark_t m, byte_t value, bit ho_init, output lpm_report_t report);
    int unsigned t = m.trib;
    lpm_rec      r;
    lpm_cfg      c;
    bit    [1:0] sum_held;
    bit          start = 0;
    bit          whole = 0;
    int unsigned size;
    r = rec_of(t);
    c = cfg_of(t);

    // The size follows the provisioned type in the marks, and a VC count
    // made under another size does not run on
    case (m.lo_type)
      TRIB_VT15: size = 1;
      TRIB_VT2:  size = 2;
      TRIB_VT6:  size = 3;
      default:   size = 0;
    endcase
    if (r.size != size) r.run = 0;
    r.size = size;

    // VC bytes and BIP-2 sum
    if (m.vt_spe) begin
      if (m.lo_start) begin
        int unsigned length = r.count + 1;
        whole    = r.run && size != 0 && length == ((size == 1) ? 104 : (size == 2) ? 140 : 428);
        r.count  = 0;
        r.run    = 1;
        sum_held = r.sum;
        r.sum    = fold(value);
        start    = 1;
      end else begin
        if (r.count < 511) r.count++;
        r.sum ^= fold(value);
      end
    end

    // V5, J2 and K4 by their place in the VC
    if (m.vt_spe && size != 0) begin
      int unsigned n = (size == 1) ? 26 : (size == 2) ? 35 : 107;
      bit          is_v5 = start && !m.lopoh;
      bit          is_j2 = !start && r.run && r.count == n;
      bit          is_k4 = !start && r.run && r.count == 3 * n;
      if (is_v5 || is_j2 || is_k4) begin
        r.live    = 1;
        r.lo_type = m.lo_type;
        if (!m.lo_srv_fail) begin
          if (is_v5) v5(r, c, value, sum_held, whole, size);
          if (is_j2) j2(r, c, value);
          if (is_k4) k4(r, c, value);
        end
      end
    end

    if (!(m.vbyte && m.vbyte_idx == 2)) return 0;
    r.live                    = 1;
    r.lo_type                 = m.lo_type;
    report.chan               = t;
    report.lo_type            = m.lo_type;
    report.defect             = '0;
    report.defect[DEF_LP_AIS] = (m.lo_ptr_state == PTR_AIS);
    report.defect[DEF_LP_LOP] = (m.lo_ptr_state == PTR_LOP);
    report.defect[DEF_LP_UNEQ]  = r.uneq;
    report.defect[DEF_LP_PLM]   = r.plm;
    report.defect[DEF_LP_TIM]   = r.tim;
    report.defect[DEF_LP_VCAIS] = r.vcais;
    report.defect[DEF_LP_RFI]   = r.rfi;
    report.defect[DEF_LP_RDI]   = r.rdi_bit();
    report.defect[DEF_LP_RDIS]  = r.rdis_bit();
    report.defect[DEF_LP_RDIC]  = r.rdic_bit();
    report.defect[DEF_LP_RDIP]  = r.rdip_bit();
    report.defect[DEF_LP_SRV]   = m.lo_srv_fail;
    report.defect[DEF_LP_INIT]  = ho_init;
    report.bip_valid          = r.v5_seen;
    report.bip_err            = r.v5_seen ? r.bip_pend : 0;
    report.rei                = r.v5_seen ? r.rei_pend : 0;
    report.pj_inc             = m.lo_inc;
    report.pj_dec             = m.lo_dec;
    report.prov               = {c.erdi_en, c.plm_ais, c.uneq_ais, c.tim_ais, c.nim};
    r.bip_pend                = 0;
    r.rei_pend                = 0;
    r.v5_seen                 = 0;
    return 1;
  endfunction
endclass
