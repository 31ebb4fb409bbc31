// =============================================================================
// lpi_source.svh : line source of the low-order pointer testbench
// =============================================================================

// ===========================================================================
// Pointer words
// ===========================================================================

// Superframe 0 of a scenario comes after the tributaries have settled
localparam int SCEN_START = 6;

localparam bit [9:0] I_MASK = 10'h2AA;
localparam bit [9:0] D_MASK = 10'h155;

function automatic bit [15:0] ptr_norm(int off, int size);
  return {4'b0110, size_bits(size), 10'(off)};
endfunction

function automatic bit [15:0] ptr_ndf(int off, int size);
  return {4'b1001, size_bits(size), 10'(off)};
endfunction

function automatic bit [15:0] ptr_inc(int off, int size);
  return {4'b0110, size_bits(size), 10'(off) ^ I_MASK};
endfunction

function automatic bit [15:0] ptr_dec(int off, int size);
  return {4'b0110, size_bits(size), 10'(off) ^ D_MASK};
endfunction

// Flip n distinct bits of the ten offset bits
function automatic bit [15:0] flip_bits(bit [15:0] ptr, int n);
  bit [9:0] mask = '0;
  while ($countones(mask) < n) mask[rnd_range(0, 9)] = 1'b1;
  return ptr ^ {6'b0, mask};
endfunction

// A new offset that neither vote reads as a move
function automatic int new_offset(int old, int size);
  int off, i_diff, d_diff;
  do begin
    off    = rnd_range(0, ptr_span(size) - 1);
    i_diff = $countones(10'(off ^ old) & I_MASK);
    d_diff = $countones(10'(off ^ old) & D_MASK);
  end while (off == old || i_diff >= 3 || d_diff >= 3);
  return off;
endfunction

// Offset beyond the span that no vote reads as a move
function automatic int bad_offset(int old, int size);
  int off, i_diff, d_diff;
  do begin
    off    = rnd_range(ptr_span(size), 1023);
    i_diff = $countones(10'(off ^ old) & I_MASK);
    d_diff = $countones(10'(off ^ old) & D_MASK);
  end while (i_diff >= 3 || d_diff >= 3);
  return off;
endfunction

function automatic bit [15:0] invalid_ptr(int old, int size);
  case (rnd() % 4)
    0:       return ptr_norm(bad_offset(old, size), size);
    1:       return {4'b0000, size_bits(size), 10'(rnd_range(0, ptr_span(size) - 1))};
    2:       return {4'b1111, size_bits(size), 10'(rnd_range(0, ptr_span(size) - 1))};
    default: return {4'b1010, size_bits(size), 10'(rnd_range(0, ptr_span(size) - 1))};
  endcase
endfunction

// ===========================================================================
// Source structure and state
// ===========================================================================

bit [15:0] s_slot[STS_MAX];
int ho_off[STS_MAX];
bit ho_head[STS_MAX];
int ho_headslot[STS_MAX];
bit ho_au4[STS_MAX];
bit ho_fail[STS_MAX];
int ho_state[STS_MAX];
int ho_adj[STS_MAX];
int spe_count[STS_MAX];
int s_mf_shift[STS_MAX];
int s_h4_mode[STS_MAX];

int src_off[TRIB_MAX];
int src_sf[TRIB_MAX];
bit [15:0] src_word[TRIB_MAX];
int src_last_adj[TRIB_MAX];
bit src_dir[TRIB_MAX];
bit src_track[TRIB_MAX];
int src_sent[TRIB_MAX];
int model_just[TRIB_MAX];
bit src_due[TRIB_MAX];

function automatic int trib_size_src(int t);
  int p = t / TRIB_PER_STS;
  if (mode_of(s_slot[p]) == MODE_TU3) return SZ_TU3;
  return group_type(s_slot[p], (t % TRIB_PER_STS) / 4);
endfunction

// Tributaries that exist in the source structure
function automatic bit trib_exists(int t);
  int p = t / TRIB_PER_STS;
  int size;
  if (p >= STS_NUM) return 0;
  case (mode_of(
      s_slot[p]
  ))
    MODE_NONE: return 0;
    MODE_TU3:  return t % TRIB_PER_STS == 0;
    default: begin
      size = trib_size_src(t);
      return size != SZ_UNUSED && t % 4 < vt_members(size);
    end
  endcase
endfunction

function automatic bit [15:0] slot_word(int mode, int types[VT_GRP_NUM]);
  bit [15:0] word = 16'(mode);
  if (mode == MODE_VT || mode == MODE_TUG2)
    for (int g = 0; g < VT_GRP_NUM; g++) word[2*g+2+:2] = 2'(types[g]);
  return word;
endfunction

// ===========================================================================
// Source structure shapes
// ===========================================================================

// STS-3 group g holds slots g, g+G and g+2G. An AU-4 takes one whole STS-3
// group, and its TUG-3 k travels in slot g+k*G.
function automatic void shape_structure(string shape);
  for (int p = 0; p < STS_MAX; p++) begin
    s_slot[p]      = '0;
    ho_au4[p]      = 0;
    ho_head[p]     = 1;
    ho_headslot[p] = p;
  end
  for (int g3 = 0; g3 < GROUPS; g3++) begin
    bit au4;
    case (shape)
      "vt15":  au4 = 0;
      "au4":   au4 = 1;
      default: au4 = g3 % 2 == 1;
    endcase
    for (int k = 0; k < 3; k++) begin
      int p = g3 + k * GROUPS;
      int types               [VT_GRP_NUM];
      int mode;
      for (int g = 0; g < VT_GRP_NUM; g++) types[g] = (shape == "vt15") ? SZ_VT15 : (g + p) % 3;
      if (shape == "mix" && g3 % 4 == 2 && k == 1) types[3] = SZ_UNUSED;
      if (au4) begin
        ho_au4[p]      = 1;
        ho_head[p]     = k == 0;
        ho_headslot[p] = g3;
        mode           = (k == (g3 / 2) % 3) ? MODE_TU3 : MODE_TUG2;
      end else mode = (shape == "mix" && g3 % 8 == 4 && k == 2) ? MODE_NONE : MODE_VT;
      s_slot[p] = slot_word(mode, types);
    end
  end
endfunction

function automatic void src_init(bit same_offsets);
  for (int p = 0; p < STS_MAX; p++) begin
    int h = ho_headslot[p];
    if (same_offsets) ho_off[p] = 0;
    else ho_off[p] = (h * 97 + 13) % 783;
    ho_fail[p]    = 0;
    ho_state[p]   = 0;
    ho_adj[p]     = 0;
    spe_count[p]  = -1;
    s_mf_shift[p] = same_offsets ? 0 : h % 4;
    s_h4_mode[p]  = 0;
  end
  for (int t = 0; t < TRIB_MAX; t++) begin
    int size = trib_size_src(t);
    src_sf[t]       = 0;
    src_last_adj[t] = -100;
    src_dir[t]      = t % 2;
    src_track[t]    = 1;
    src_sent[t]     = 0;
    model_just[t]   = 0;
    src_due[t]      = 0;
    case (same_offsets ? 5 : t % 5)
      5:       src_off[t] = 50;
      0:       src_off[t] = 0;
      1:       src_off[t] = ptr_span(size) - 1;
      default: src_off[t] = rnd_range(0, ptr_span(size) - 1);
    endcase
    // A decrement from 85k puts row 9-k of the VC-3 POH on H3, and k = 0
    // makes the TU-3 cross the 764/0 wrap both ways.
    if (k_tu3_poh && size == SZ_TU3) src_off[t] = 85 * ((t / TRIB_PER_STS) % GROUPS % 9);
    src_word[t] = ptr_norm(src_off[t], size);
  end
endfunction

function automatic void src_reinit(int t);
  int size = trib_size_src(t);
  src_off[t]      = rnd_range(0, ptr_span(size) - 1);
  src_last_adj[t] = -100;
  src_track[t]    = 0;
  src_word[t]     = ptr_norm(src_off[t], size);
endfunction

// Pointer word of one tributary for its superframe s (frame s for a TU-3)
function automatic bit [15:0] src_pointer(int t, int s);
  int        size = trib_size_src(t);
  int        span = ptr_span(size);
  bit [15:0] word = ptr_norm(src_off[t], size);
  if (k_just && (test == "just" || test == "full") && resets_done == 0 && src_track[t] && s >= SCEN_START + 2) begin
    if (m_rec[t].state != ST_NORM || m_rec[t].off != src_off[t])
      $fatal(
          1,
          "TEST FAILED: model self-check tributary %0d: state %0d offset %0d, source %0d",
          t,
          m_rec[t].state,
          m_rec[t].off,
          src_off[t]
      );
    exp_done++;
  end
  if (k_just && s >= SCEN_START && (s - src_last_adj[t]) >= k_just_every) begin
    int errs = rnd_range(0, k_errs);
    bit up = src_dir[t];
    src_dir[t] = !src_dir[t];
    word       = up ? ptr_inc(src_off[t], size) : ptr_dec(src_off[t], size);
    if (k_errs3_pct != 0 && (rnd() % 100) < k_errs3_pct) begin
      errs         = 3;
      src_track[t] = 0;
    end
    word       = flip_bits(word, errs);
    src_due[t] = 1;
    if (up) src_off[t] = src_off[t] == span - 1 ? 0 : src_off[t] + 1;
    else src_off[t] = src_off[t] == 0 ? span - 1 : src_off[t] - 1;
    src_last_adj[t] = s;
  end
  scenario_word(t, s, size, word);
  return word;
endfunction

// ===========================================================================
// Bytes of the low-order structure
// ===========================================================================

// H4 of VC frame n of the path headed by slot p
function automatic bit [7:0] src_h4(int p, int n);
  int phase = (n + s_mf_shift[p] + 1) & 3;
  case (s_h4_mode[p])
    1:       return 8'hFE;
    2:       return {6'b111111, 2'(phase + 2)};
    default: return {6'b111111, 2'(phase)};
  endcase
endfunction

function automatic lp_loc_t locate_src(int p, int r, int c);
  return locate(s_slot[p], p, r, c);
endfunction

// A justification counts as sent when its V3 (TU-3 H3) leaves the source
function automatic void src_count_just(int t);
  if (src_due[t]) src_sent[t]++;
  src_due[t] = 0;
endfunction

function automatic bit [7:0] src_lo_byte(int p, int n, int r, int c);
  lp_loc_t loc;
  int phase, t;
  loc = locate_src(p, r, c);
  t   = loc.trib;
  case (loc.kind)
    BK_VT: begin
      if (loc.fbyte >= 0) return 8'(rnd());
      phase = (n + s_mf_shift[ho_headslot[p]]) & 3;
      if (phase == 0) begin
        src_word[t] = src_pointer(t, src_sf[t]);
        src_sf[t]++;
        return src_word[t][15:8];
      end
      if (phase == 1) return src_word[t][7:0];
      if (phase == 2) src_count_just(t);
      return (src_word[t] == 16'hFFFF) ? 8'hFF : 8'(rnd());
    end
    BK_TU3_PTR: begin
      if (loc.tu3_idx == 0) begin
        src_word[t] = src_pointer(t, src_sf[t]);
        src_sf[t]++;
        return src_word[t][15:8];
      end
      if (loc.tu3_idx == 1) return src_word[t][7:0];
      src_count_just(t);
      return (src_word[t] == 16'hFFFF) ? 8'hFF : 8'(rnd());
    end
    default: return 8'(rnd());
  endcase
endfunction

// ===========================================================================
// Stream words
// ===========================================================================

// High-order justification of every path head, applied from row 3 on as the
// high-order pointer interpreter marks it
function automatic void ho_frame_step(int f, int every);
  for (int h = 0; h < STS_NUM; h++) begin
    ho_adj[h] = 0;
    if (every == 0 || !ho_head[h] || f < 4 || (f + h) % every != 0) continue;
    ho_adj[h] = ((f / every + h) % 2) ? 1 : -1;
    if (ho_adj[h] > 0) ho_off[h] = ho_off[h] == 782 ? 0 : ho_off[h] + 1;
    else ho_off[h] = ho_off[h] == 0 ? 782 : ho_off[h] - 1;
  end
endfunction

int valid_pct;
bit [31:0] in_mark_rnd;

function automatic fzo_lane_mark_t ho_marks(int p, int row, int col, output int n, output int r,
                                            output int c);
  fzo_lane_mark_t mark;
  int pos, i, h;
  bit au4;
  mark           = '0;
  h              = ho_headslot[p];
  au4            = ho_au4[p];
  n              = 0;
  r              = -1;
  c              = -1;
  mark.ptr_state = ho_head[p] ? PTR_NORM : PTR_CONC;
  if (ho_state[h] != 0)
    mark.ptr_state = fzo_ptr_state_e'(ho_head[p] ? ho_state[h] : ho_state[h] + 3);
  mark.conc        = au4 ? CONC_3C : CONC_1;
  mark.conc_member = !ho_head[p];
  mark.path        = au4 ? fzo_path_t'(STS_NUM + h) : fzo_path_t'(p);
  mark.ho_srv_fail = ho_fail[h];
  if (col < 3) begin
    mark.soh = row < 3;
    mark.loh = row >= 3;
    if (row == 3) begin
      mark.hptr     = 1'b1;
      mark.hptr_idx = 2'(col);
      if (col == 2 && ho_head[p]) begin
        mark.ptr_inc = ho_adj[h] > 0;
        mark.ptr_dec = ho_adj[h] < 0;
      end
    end
    if (!(row == 3 && col == 2 && ho_adj[h] < 0)) return mark;
    mark.h3_data = 1'b1;
    pos          = -1;
  end else pos = row >= 3 ? (row - 3) * 87 + col - 3 : (row + 6) * 87 + col - 3;
  if (pos == 0 && row == 3 && ho_adj[h] > 0) begin
    mark.pj_stuff = 1'b1;
    return mark;
  end
  i = pos - ho_off[h];
  if (i < 0) i += 783;
  if (i == 0) spe_count[p]++;
  n            = spe_count[p];
  r            = i / 87;
  c            = i % 87;
  mark.spe     = 1'b1;
  mark.hopoh   = ho_head[p] && c == 0;
  mark.hoj1    = mark.hopoh && r == 0;
  mark.poh_row = mark.hopoh ? 4'(r) : 4'd0;
  mark.fstuff  = !au4 && (c == 29 || c == 58);
  return mark;
endfunction

function automatic void make_word(int row, int col, int w, output fzo_rx_word_t word,
                                  output fzo_rx_word_t expect_word, output bit [3:0] lo_mask);
  lo_mask       = '0;
  word          = '0;
  word.valid    = 1'b1;
  word.fs       = (row == 0 && col == 0 && w == 0);
  word.row      = fzo_row_t'(row);
  word.col      = fzo_col_t'(col);
  word.word_idx = fzo_word_idx_t'(w);
  expect_word   = word;
  for (int b = 0; b < 4; b++) begin
    int p = 4 * w + b;
    int n, r, c;
    fzo_byte_t value;
    fzo_lane_mark_t mark, out_mark;
    mark = ho_marks(p, row, col, n, r, c);
    if (col < 3 && !mark.spe) begin
      value = 8'(rnd());
      if (row == 3 && col == 0)
        value = ho_head[p] ? {4'b0110, 2'b10, 2'(ho_off[p] >> 8)} : 8'b1001_1011;
      if (row == 3 && col == 1) value = ho_head[p] ? 8'(ho_off[p]) : 8'hFF;
    end else if (mark.hopoh && r == 5) value = src_h4(p, n);
    else if (mark.hopoh) value = 8'(rnd());
    else value = src_lo_byte(p, n, r, c);

    // Marks this unit owns start with random values, to show they are replaced
    if (in_mark_rnd != 0) begin
      mark.mf_phase     = 2'(rnd());
      mark.mf_valid     = 1'(rnd());
      mark.vbyte        = 1'(rnd());
      mark.vbyte_idx    = 2'(rnd());
      mark.vt_spe       = 1'(rnd());
      mark.lo_start     = 1'(rnd());
      mark.lo_type      = fzo_trib_type_e'(rnd());
      mark.trib         = fzo_trib_t'(rnd());
      mark.lo_ptr_state = fzo_ptr_state_e'(rnd() % 7);
      mark.lo_inc       = 1'(rnd());
      mark.lo_dec       = 1'(rnd());
      mark.lo_ndf       = 1'(rnd());
      mark.lo_srv_fail  = 1'((rnd() % 1000) < in_mark_rnd);
    end

    out_mark = model_byte(p, r, c, mark, value);
    if (mode_of(m_active[p]) != MODE_NONE) begin
      lo_mask[b] = 1'b1;
      if (out_mark.lo_inc || out_mark.lo_dec) model_just[out_mark.trib]++;
    end
    word.mark[b]                = mark;
    word.data[31-8*b-:8]        = value;
    expect_word.mark[b]         = out_mark;
    expect_word.data[31-8*b-:8] = value;
  end
endfunction
