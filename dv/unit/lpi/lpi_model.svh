// =============================================================================
// lpi_model.svh : bench model of the low-order pointer interpreter
// =============================================================================

// ===========================================================================
// Constants
// ===========================================================================

localparam int GROUPS = STS_NUM / 3;
localparam int WORDS_COL = STS_NUM / 4;
localparam int TRIBS = STS_NUM * TRIB_PER_STS;

localparam int ST_NORM = 1;
localparam int ST_AIS = 2;
localparam int ST_LOP = 3;

localparam int SZ_VT15 = 0;
localparam int SZ_VT2 = 1;
localparam int SZ_VT6 = 2;
localparam int SZ_TU3 = 4;

localparam int TU3_SIZE = 765;

typedef enum int {
  I_AIS,
  I_NDF,
  I_NORM,
  I_INC,
  I_DEC,
  I_NEW,
  I_INV
} lp_ind_e;

function automatic int vt_cols(int size);
  case (size)
    SZ_VT15: return 3;
    SZ_VT2:  return 4;
    default: return 12;
  endcase
endfunction

function automatic int vt_members(int size);
  case (size)
    SZ_VT15: return 4;
    SZ_VT2:  return 3;
    default: return 1;
  endcase
endfunction

// Bytes of one tributary frame that follow its V byte
function automatic int vt_run(int size);
  return 9 * vt_cols(size) - 1;
endfunction

function automatic int ptr_span(int size);
  return size == SZ_TU3 ? TU3_SIZE : 4 * vt_run(size);
endfunction

function automatic bit [1:0] size_bits(int size);
  case (size)
    SZ_VT15: return 2'b11;
    SZ_VT2:  return 2'b10;
    SZ_VT6:  return 2'b00;
    default: return 2'b10;
  endcase
endfunction

// ===========================================================================
// Registers as the model sees them
// ===========================================================================

localparam int MODE_NONE = 0;
localparam int MODE_VT = 1;
localparam int MODE_TU3 = 2;
localparam int MODE_TUG2 = 3;
localparam int SZ_UNUSED = 3;

bit m_sdh;
bit m_vote8;
bit m_ss_check;
bit [15:0] m_slot_reg[STS_MAX];

// ===========================================================================
// Counters of the run
// ===========================================================================

longint m_decisions;
longint m_inc_count;
longint m_dec_count;
longint m_ndf_count;
int m_trace = -1;
int m_trace_path = -1;
bit m_trace_votes = 0;
bit [2:0] m_irq_chg;

// ===========================================================================
// Tributary pointer records
// ===========================================================================

typedef struct {
  int state;
  int off;
  int cand;
  int ais;
  int inv;
  int ndf;
  int nw;
  int val;
  int win;
  int inc_cnt;
  int dec_cnt;
  // pointer frame in force and its events
  int pre_off;
  bit inc;
  bit dec;
  bit ndf_ev;
  bit ais_now;
} lp_rec_t;

lp_rec_t m_rec[TRIB_MAX];

// Records shown on the marks of a TU-3 from its H3 on
lp_rec_t m_shown[STS_MAX];
bit m_shown_pend[STS_MAX];
bit m_pend[TRIB_MAX];
longint m_touched[TRIB_MAX];
bit [7:0] m_v1[TRIB_MAX];
bit m_v1_im[TRIB_MAX];

function automatic lp_rec_t rec_init();
  lp_rec_t r = '{state: ST_LOP, default: 0};
  return r;
endfunction

function automatic int ones(int value, int bits);
  int n = 0;
  for (int i = 0; i < bits; i++) n += (value >> i) & 1;
  return n;
endfunction

function automatic int sat(int value, int limit);
  return value > limit ? limit : value;
endfunction

// ===========================================================================
// One pointer decision
// ===========================================================================

function automatic void decide(int t, bit [15:0] ptr, int size);
  lp_rec_t       r;
  bit      [3:0] n;
  int off, span, i_diff, d_diff, old_state;
  bit ndf_on, ndf_off, ais, ss_bad, range_ok, inc_vote, dec_vote, is_inv, valid, win_on, run_done;
  lp_ind_e ind;

  r        = m_rec[t];
  n        = ptr[15:12];
  off      = int'(ptr[9:0]);
  span     = ptr_span(size);
  ndf_on   = ones(int'(n ^ 4'b1001), 4) <= 1;
  ndf_off  = ones(int'(n ^ 4'b0110), 4) <= 1;
  ais      = ptr == 16'hFFFF;
  range_ok = off < span;
  ss_bad   = m_ss_check && !ais && ptr[11:10] != size_bits(size);

  // votes against the active offset
  i_diff   = 0;
  d_diff   = 0;
  for (int b = 0; b < 5; b++) begin
    i_diff += ((off >> (2 * b + 1)) ^ (r.off >> (2 * b + 1))) & 1;
    d_diff += ((off >> (2 * b)) ^ (r.off >> (2 * b))) & 1;
  end
  if (m_vote8) begin
    inc_vote = (i_diff + 5 - d_diff) >= 8;
    dec_vote = (d_diff + 5 - i_diff) >= 8;
  end else begin
    inc_vote = i_diff >= 3 && d_diff < 3;
    dec_vote = d_diff >= 3 && i_diff < 3;
  end

  // indication
  if (ais) ind = I_AIS;
  else if (ss_bad) ind = I_INV;
  else if (ndf_on && range_ok) ind = I_NDF;
  else if (r.state == ST_NORM && ndf_off && off == r.off) ind = I_NORM;
  else if (r.state == ST_NORM && ndf_off && inc_vote) ind = I_INC;
  else if (r.state == ST_NORM && ndf_off && dec_vote) ind = I_DEC;
  else if (ndf_off && range_ok) ind = I_NEW;
  else ind = I_INV;

  // counted runs
  old_state = r.state;
  is_inv    = ind == I_INV || (ind == I_NEW && r.state == ST_NORM);
  valid     = ind != I_AIS && ind != I_INV;
  r.ais     = ind == I_AIS ? sat(r.ais + 1, 3) : 0;
  r.inv     = is_inv ? sat(r.inv + 1, 8) : 0;
  r.ndf     = ind == I_NDF ? sat(r.ndf + 1, 8) : 0;
  r.val     = valid ? sat(r.val + 1, 3) : 0;
  if (ind == I_NEW) begin
    if (r.nw != 0 && off == r.cand) r.nw = sat(r.nw + 1, 3);
    else begin
      r.nw   = 1;
      r.cand = off;
    end
  end else r.nw = 0;
  win_on    = !m_sdh && r.state != ST_LOP;
  run_done  = r.val == 3 || r.ais == 3;
  r.win     = (!win_on || run_done) ? 0 : sat(r.win + 1, 8);

  r.pre_off = r.off;
  r.inc     = 0;
  r.dec     = 0;
  r.ndf_ev  = 0;
  r.ais_now = ais && !m_sdh;

  // transitions
  case (old_state)
    ST_NORM: begin
      case (ind)
        I_INC: begin
          r.off = r.off == span - 1 ? 0 : r.off + 1;
          r.inc = 1;
        end
        I_DEC: begin
          r.off = r.off == 0 ? span - 1 : r.off - 1;
          r.dec = 1;
        end
        I_NDF:
        if (r.ndf == 8) r.state = ST_LOP;
        else begin
          r.off     = off;
          r.pre_off = off;
          r.ndf_ev  = 1;
        end
        I_NEW:
        if (r.nw == 3) begin
          r.off     = off;
          r.pre_off = off;
          r.inv     = 0;
          r.nw      = 0;
        end else if (r.inv == 8) r.state = ST_LOP;
        I_INV:   if (r.inv == 8) r.state = ST_LOP;
        I_AIS:   if (r.ais == 3) r.state = ST_AIS;
        default: ;
      endcase
    end
    ST_AIS: begin
      if (ind == I_NDF) begin
        r.state   = ST_NORM;
        r.off     = off;
        r.pre_off = off;
        r.ndf_ev  = 1;
      end else if (ind == I_NEW && r.nw == 3) begin
        r.state   = ST_NORM;
        r.off     = off;
        r.pre_off = off;
        r.inv     = 0;
        r.nw      = 0;
      end else if (ind == I_INV && r.inv == 8) r.state = ST_LOP;
    end
    ST_LOP: begin
      if (ind == I_NEW && r.nw == 3) begin
        r.state   = ST_NORM;
        r.off     = off;
        r.pre_off = off;
        r.inv     = 0;
        r.nw      = 0;
      end else if (r.ais == 3) r.state = ST_AIS;
    end
    default: ;
  endcase

  // Telcordia window expiry wins over every other change of the frame
  if (r.win == 8) begin
    r.state   = ST_LOP;
    r.off     = m_rec[t].off;
    r.pre_off = r.off;
    r.inc     = 0;
    r.dec     = 0;
    r.ndf_ev  = 0;
  end
  if (r.state != old_state) r.win = 0;
  if (r.inc) r.inc_cnt = (r.inc_cnt + 1) % 256;
  if (r.dec) r.dec_cnt = (r.dec_cnt + 1) % 256;
  if ((old_state == ST_LOP) != (r.state == ST_LOP)) m_irq_chg |= 3'b001;
  if ((old_state == ST_AIS) != (r.state == ST_AIS)) m_irq_chg |= 3'b010;

  if (m_trace_votes && (ind == I_INC || ind == I_DEC || (i_diff + d_diff) >= 3))
    $display(
        "TRACE cycle %0d trib %0d ptr %h ind %s off %0d i_diff %0d d_diff %0d",
        cycle,
        t,
        ptr,
        ind.name(),
        r.off,
        i_diff,
        d_diff
    );
  if (t == m_trace)
    $display(
        "TRACE trib %0d ptr %h ind %s state %0d off %0d ais %0d inv %0d nw %0d win %0d",
        t,
        ptr,
        ind.name(),
        r.state,
        r.off,
        r.ais,
        r.inv,
        r.nw,
        r.win
    );
  m_rec[t] = r;
  m_decisions++;
  if (r.inc) m_inc_count++;
  if (r.dec) m_dec_count++;
  if (r.ndf_ev) m_ndf_count++;
endfunction

// ===========================================================================
// Geometry
// ===========================================================================

// Byte classes inside a low-order structure
localparam int BK_NONE = 0;
localparam int BK_VT = 1;
localparam int BK_TU3_PTR = 2;
localparam int BK_TU3_STUFF = 3;
localparam int BK_TU3 = 4;

typedef struct {
  int kind;
  int trib;
  int size;
  int vcol;
  int fbyte;
  int tu3_idx;
  int tu3_pos;
} lp_loc_t;

function automatic int group_type(bit [15:0] slot_word, int g);
  return int'(slot_word[2*g+2+:2]);
endfunction

// Where a byte at SPE row r and slot column c sits in the structure
function automatic lp_loc_t locate(bit [15:0] slot_word, int p, int r, int c);
  lp_loc_t loc;
  int k, size, g, j, members;
  loc      = '{kind: BK_NONE, default: 0};
  loc.trib = p * TRIB_PER_STS;
  case (int'(slot_word[1:0]))
    MODE_VT: begin
      if (c == 0 || c == 29 || c == 58) return loc;
      k = c - 1 - int'(c > 29) - int'(c > 58);
    end
    MODE_TUG2: begin
      if (c <= 2) return loc;
      k = c - 3;
    end
    MODE_TU3: begin
      loc.size = SZ_TU3;
      if (c == 0) return loc;
      if (c == 1) begin
        loc.kind    = r <= 2 ? BK_TU3_PTR : BK_TU3_STUFF;
        loc.tu3_idx = r;
        return loc;
      end
      loc.kind    = BK_TU3;
      loc.tu3_pos = 85 * ((r + 7) % 9) + c - 2;
      return loc;
    end
    default: return loc;
  endcase
  g    = k % VT_GRP_NUM;
  j    = k / VT_GRP_NUM;
  size = group_type(slot_word, g);
  if (size == SZ_UNUSED) return loc;
  members   = vt_members(size);
  loc.kind  = BK_VT;
  loc.size  = size;
  loc.vcol  = j / members;
  loc.trib  = p * TRIB_PER_STS + g * 4 + j % members;
  loc.fbyte = (r == 0 && loc.vcol == 0) ? -1 : vt_cols(size) * r + loc.vcol - 1;
  return loc;
endfunction

// Tributary type carried in the marks for a size class
function automatic fzo_trib_type_e trib_type(int size);
  case (size)
    SZ_VT2:  return TRIB_VT2;
    SZ_VT6:  return TRIB_VT6;
    SZ_TU3:  return TRIB_TU3;
    default: return TRIB_VT15;
  endcase
endfunction

// ===========================================================================
// Multiframe machines, one per path head
// ===========================================================================

typedef struct {
  bit run;
  int cur;
  int nxt;
  bit im;
  bit lom;
  int seq;
  int oom;
  int prev;
} lp_mf_t;

lp_mf_t m_mf[STS_MAX];

function automatic void mf_start(int h);
  m_mf[h] = '{run: 1, default: 0};
endfunction

function automatic void mf_h4(int h, bit [7:0] h4);
  lp_mf_t mf = m_mf[h];
  int     rx = int'(h4[1:0]);
  bit     was_lom = mf.lom;
  if (mf.seq != 0 && rx == ((mf.prev + 1) & 3)) mf.seq = sat(mf.seq + 1, 4);
  else begin
    if (mf.im && mf.seq != 0) begin
      mf.im  = 0;
      mf.oom = 0;
    end
    mf.seq = 1;
  end
  mf.prev = rx;
  if (!mf.im) begin
    if (mf.seq == 4) begin
      mf.im  = 1;
      mf.lom = 0;
      mf.oom = 0;
    end else begin
      mf.oom = sat(mf.oom + 1, 8);
      if (mf.oom == 8) mf.lom = 1;
    end
  end
  mf.nxt = mf.im ? rx : (mf.cur + 1) & 3;
  if (mf.lom != was_lom) m_irq_chg |= 3'b100;
  if (h == m_trace_path)
    $display(
        "TRACE frame %0d path %0d H4 %0d cur %0d next %0d IM %0d LOM %0d seq %0d oom %0d",
        cur_frame,
        h,
        rx,
        mf.cur,
        mf.nxt,
        mf.im,
        mf.lom,
        mf.seq,
        mf.oom
    );
  m_mf[h] = mf;
endfunction

// ===========================================================================
// Structure of each slot
// ===========================================================================

bit [15:0] m_active[STS_MAX];
int m_clr_expected;
int m_clr_log[$];
longint m_clr_time[$];

function automatic int mode_of(bit [15:0] word);
  return int'(word[1:0]);
endfunction

// Register value with the conditions on conc and on the head's register
function automatic bit [15:0] slot_effective(int p, fzo_lane_mark_t in_mark);
  bit [15:0] word = m_slot_reg[p];
  int        mode = mode_of(word);
  if (mode == MODE_VT && in_mark.conc != CONC_1) return '0;
  if ((mode == MODE_TU3 || mode == MODE_TUG2) && in_mark.conc != CONC_3C) return '0;
  if ((mode == MODE_TU3 || mode == MODE_TUG2) && in_mark.conc_member) begin
    int head_mode = mode_of(m_slot_reg[p%GROUPS]);
    if (head_mode != MODE_TU3 && head_mode != MODE_TUG2) return '0;
  end
  if (mode == MODE_NONE || mode == MODE_TU3) word[15:2] = '0;
  return word;
endfunction

function automatic int head_of(int p);
  return mode_of(m_active[p]) == MODE_VT ? p : p % GROUPS;
endfunction

function automatic void post_clear(fzo_clr_kind_e kind, int p, int g);
  m_clr_log.push_back(int'(kind) * 65536 + p * 8 + g);
  m_clr_time.push_back(cycle);
  if (kind == CLR_TUG3) begin
    for (int m = 0; m < TRIB_PER_STS; m++) m_pend[p*TRIB_PER_STS+m] = 1;
    for (int m = 0; m < TRIB_PER_STS; m++) m_touched[p*TRIB_PER_STS+m] = cycle + 9 * STS_NUM;
    m_shown_pend[p] = 1;
  end else begin
    for (int m = 0; m < 4; m++) m_pend[p*TRIB_PER_STS+g*4+m] = 1;
    for (int m = 0; m < 4; m++) m_touched[p*TRIB_PER_STS+g*4+m] = cycle + 9 * STS_NUM;
  end
endfunction

function automatic void apply_structure(int p, bit [15:0] word);
  bit [15:0] old = m_active[p];
  int old_mode = mode_of(old), new_mode = mode_of(word);
  if (word == old) return;
  m_active[p] = word;
  if (old_mode != new_mode) begin
    post_clear(CLR_TUG3, p, 0);
    if (new_mode == MODE_VT || ((new_mode == MODE_TU3 || new_mode == MODE_TUG2) && p < GROUPS))
      mf_start(p);
    else if (p < GROUPS || old_mode == MODE_VT) m_mf[p].run = 0;
  end else if (new_mode == MODE_VT || new_mode == MODE_TUG2) begin
    for (int g = 0; g < VT_GRP_NUM; g++)
    if (group_type(old, g) != group_type(word, g)) post_clear(CLR_VTG, p, g);
  end
endfunction

// ===========================================================================
// Reset
// ===========================================================================

function automatic void model_reset();
  model_reset_state();
  m_clr_log.delete();
  m_clr_time.delete();
endfunction

// A core reset keeps the logs of clears already posted
function automatic void model_reset_state();
  for (int t = 0; t < TRIB_MAX; t++) begin
    m_rec[t]     = rec_init();
    m_pend[t]    = 1;
    m_touched[t] = 0;
    m_v1[t]      = '0;
    m_v1_im[t]   = 0;
  end
  for (int p = 0; p < STS_MAX; p++) begin
    m_mf[p]         = '{default: 0};
    m_active[p]     = '0;
    m_slot_reg[p]   = '0;
    m_shown[p]      = rec_init();
    m_shown_pend[p] = 1;
  end
  m_sdh      = cfg_glob.sdh;
  m_vote8    = 0;
  m_ss_check = 0;
  m_irq_chg  = '0;
endfunction

// ===========================================================================
// Marks of one tributary byte
// ===========================================================================

function automatic void trib_defects(int t, lp_rec_t r, bit vt, bit pend, int h,
                                     fzo_lane_mark_t in_mark, inout fzo_lane_mark_t e);
  bit srv;
  if (pend) begin
    e.lo_ptr_state = PTR_LOP;
    e.lo_srv_fail  = 1;
    return;
  end
  if (vt && m_mf[h].lom) begin
    e.lo_ptr_state = PTR_AIS;
    e.lo_srv_fail  = 1;
    return;
  end
  srv = r.state == ST_AIS || r.state == ST_LOP || r.ais_now || in_mark.ho_srv_fail ||
      !(in_mark.ptr_state == PTR_NORM || in_mark.ptr_state == PTR_CONC);
  e.lo_ptr_state = fzo_ptr_state_e'(r.state);
  e.lo_srv_fail = srv;
endfunction

// POH row of a VC-3 byte at TU-3 position pos, counted from its J1
function automatic void tu3_poh(int pos, int off, inout fzo_lane_mark_t e);
  int from_j1 = (pos - off + TU3_SIZE) % TU3_SIZE;
  if (from_j1 % 85 != 0) return;
  e.lopoh   = 1;
  e.poh_row = 4'(from_j1 / 85);
endfunction

function automatic void clear_lo_marks(inout fzo_lane_mark_t e);
  e.vbyte        = 0;
  e.vbyte_idx    = 0;
  e.vt_spe       = 0;
  e.lo_start     = 0;
  e.lopoh        = 0;
  e.lo_type      = TRIB_VT15;
  e.trib         = '0;
  e.lo_ptr_state = PTR_INIT;
  e.lo_inc       = 0;
  e.lo_dec       = 0;
  e.lo_ndf       = 0;
  e.lo_srv_fail  = 0;
endfunction

// ===========================================================================
// One byte of the stream
// ===========================================================================

// The model sees exactly what the unit sees: the byte, its high-order
// marks and the SPE row and column those marks imply.
function automatic fzo_lane_mark_t model_byte(int p, int r, int c, fzo_lane_mark_t in_mark,
                                              bit [7:0] value);
  fzo_lane_mark_t e = in_mark;
  lp_loc_t        loc;
  lp_rec_t        rec;
  int h, t, span, phase, pos, eff, n_run;
  bit stuff;

  // phase step and structure at the boundary byte
  if (r == 0 && c == 0) begin
    int mode = mode_of(m_active[p]);
    h = head_of(p);
    if (p == h && m_mf[h].run) m_mf[h].cur = m_mf[h].nxt;
    if (mode == MODE_NONE || !m_mf[h].run || !m_mf[h].im || m_mf[h].cur == 0)
      apply_structure(p, slot_effective(p, in_mark));
  end
  if (mode_of(m_active[p]) == MODE_NONE) return e;
  h = head_of(p);

  // multiframe marks and H4
  clear_lo_marks(e);
  e.mf_phase = 2'(m_mf[h].cur);
  e.mf_valid = !m_mf[h].lom;
  if (r < 0) return e;
  if (p == h && in_mark.hopoh && in_mark.poh_row == 5 && m_mf[h].run) mf_h4(h, value);

  loc = locate(m_active[p], p, r, c);
  if (loc.kind == BK_NONE || loc.kind == BK_TU3_STUFF) return e;
  t         = loc.trib;
  e.trib    = fzo_trib_t'(t);
  e.lo_type = trib_type(loc.size);

  // TU-3
  if (loc.kind != BK_VT) begin
    span = TU3_SIZE;
    if (loc.kind == BK_TU3_PTR && loc.tu3_idx == 2) begin
      m_shown[p]      = m_rec[t];
      m_shown_pend[p] = m_pend[t];
    end
    rec = m_shown[p];
    // A record with a pending clear is marked as its reset value
    if (m_pend[t] || m_shown_pend[p]) rec = rec_init();
    trib_defects(t, rec, 0, m_pend[t] || m_shown_pend[p], h, in_mark, e);
    e.path = fzo_path_t'(p);
    if (loc.kind == BK_TU3_PTR && loc.tu3_idx == 2) begin
      e.vbyte     = 1;
      e.vbyte_idx = 2'd2;
      e.lo_inc    = rec.inc;
      e.lo_dec    = rec.dec;
      e.lo_ndf    = rec.ndf_ev;
      e.vt_spe    = rec.dec;
      e.lo_start  = rec.dec && rec.off == span - 1;
      if (rec.dec) tu3_poh(span - 1, rec.off, e);
    end
    if (loc.kind == BK_TU3) begin
      stuff      = rec.inc && loc.tu3_pos == 0;
      e.vt_spe   = !stuff;
      e.lo_start = !stuff && loc.tu3_pos == rec.off;
      if (!stuff) tu3_poh(loc.tu3_pos, rec.off, e);
    end
    if (loc.kind == BK_TU3_PTR && loc.tu3_idx == 0) begin
      m_v1[t] = value;
    end
    if (loc.kind == BK_TU3_PTR && loc.tu3_idx == 1) pointer_step(t, value, SZ_TU3, 1);
    return e;
  end

  // VT, TU-11, TU-12, TU-2
  rec   = m_pend[t] ? rec_init() : m_rec[t];
  phase = m_mf[h].cur;
  n_run = vt_run(loc.size);
  span  = 4 * n_run;
  trib_defects(t, rec, 1, m_pend[t], h, in_mark, e);
  if (loc.fbyte < 0) begin
    e.vbyte     = 1;
    e.vbyte_idx = 2'(phase);
    if (phase == 2) begin
      e.lo_inc   = rec.inc;
      e.lo_dec   = rec.dec;
      e.lo_ndf   = rec.ndf_ev;
      e.vt_spe   = rec.dec;
      e.lo_start = rec.dec && rec.off == n_run - 1;
    end
    if (phase == 0) begin
      m_v1[t]    = value;
      m_v1_im[t] = m_mf[h].im;
    end
    if (phase == 1) pointer_step(t, value, loc.size, m_mf[h].im && m_v1_im[t]);
    if (h == m_trace_path && t % TRIB_PER_STS == 0)
      $display(
          "TRACE frame %0d trib %0d V%0d %h IM %0d state %0d off %0d",
          cur_frame,
          t,
          phase + 1,
          value,
          m_mf[h].im,
          m_rec[t].state,
          m_rec[t].off
      );
    return e;
  end
  pos        = n_run * ((phase + 3) % 4) + loc.fbyte;
  eff        = pos < n_run ? rec.pre_off : rec.off;
  stuff      = rec.inc && pos == n_run;
  e.vt_spe   = !stuff;
  e.lo_start = !stuff && pos == eff;
  if (t == m_trace && e.lo_start)
    $display(
        "TRACE frame %0d trib %0d start at position %0d pending %0d", cur_frame, t, pos, m_pend[t]
    );
  return e;
endfunction

// Record update at V2 or H2
function automatic void pointer_step(int t, bit [7:0] second, int size, bit interpret);
  m_touched[t] = cycle;
  if (m_pend[t]) begin
    if (m_rec[t].state != ST_LOP) m_irq_chg |= 3'b001;
    if (m_rec[t].state == ST_AIS) m_irq_chg |= 3'b010;
    m_rec[t]  = rec_init();
    m_pend[t] = 0;
    return;
  end
  if (interpret) decide(t, {m_v1[t], second}, size);
  else begin
    // A pointer frame without a decision carries no event
    m_rec[t].pre_off = m_rec[t].off;
    m_rec[t].inc     = 0;
    m_rec[t].dec     = 0;
    m_rec[t].ndf_ev  = 0;
    m_rec[t].ais_now = 0;
  end
endfunction
