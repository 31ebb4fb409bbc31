// =============================================================================
// tb_tx_lpg.sv : unit testbench of the transmit low-order generator
// =============================================================================

module tb_tx_lpg;

  timeunit 1ns; timeprecision 100ps;

  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int WORDS = STS_NUM / 4;
  localparam int K_NUM = 28;
  localparam int TRIBS = STS_NUM * K_NUM;
  localparam int N_VT = 26;
  localparam int LAT = 5;
  localparam int TU3_SLOT = 1;
  localparam int TU3_COLS = 87;
  localparam int PF_MAX = 128;
  localparam int TRIB_BASE = 'h4000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_tick_t                    tick;
  fzo_clr_t                     lpi_clr;
  fzo_clr_t                     hpi_clr;
  fzo_tx_word_t                 in_word;
  fzo_tx_word_t                 out_word;
  fzo_back_req_t [LANE_NUM-1:0] trib_req;
  fzo_back_rsp_t [LANE_NUM-1:0] trib_rsp;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  logic                         init_busy;
  logic                         irq;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fzo_tx_lpg #(
      .STS_NUM(STS_NUM)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_glob_i        (cfg_glob),
      .tick_i            (tick),
      .lpi_clr_i         (lpi_clr),
      .hpi_clr_i         (hpi_clr),
      .lpi_lpg_word_i    (in_word),
      .lpg_hptr_word_o   (out_word),
      .tx_dcpm_trib_req_o(trib_req),
      .dcpm_tx_trib_rsp_i(trib_rsp),
      .win_req_i         (win_req),
      .win_rsp_o         (win_rsp),
      .init_busy_o       (init_busy),
      .irq_o             (irq)
  );

  // ===========================================================================
  // Source plan, one entry per tributary and pointer frame
  // ===========================================================================

  // Pointer frame P of a VT runs from the byte after the V2 of frame 4P+1 to
  // that V2 of frame 4P+5. A TU-3 pointer frame P runs from the H3 of frame
  // P to the H2 of frame P+1.
  typedef struct {
    fzo_ptr_state_e st;
    int             off;
    int             just;
  } src_t;

  src_t            src            [TRIBS]                           [PF_MAX];

  // Host provisioning as the bench wrote it
  logic            term           [TRIBS];
  logic            fais           [TRIBS];
  logic            funeq          [TRIBS];
  logic      [2:0] label          [TRIBS];
  logic            erdi_en        [TRIBS];
  logic      [7:0] ext_label      [TRIBS];

  // Model state
  int              mode           [TRIBS];  // 0 AIS, 1 PASS, 2 UNEQ
  logic            pend           [TRIBS];
  int              hold           [TRIBS];
  int              rei_pend       [TRIBS];
  logic            rdi_lvl        [TRIBS];
  int              rei_sent       [TRIBS];
  int              rdi_sent       [TRIBS];
  int              rei_blocks     [TRIBS];
  int              mark_count;
  logic            bad_v1_trib    [TRIBS];
  int              pjc_gen_inc    [TRIBS];
  int              pjc_gen_dec    [TRIBS];
  int              pjc_add_inc    [TRIBS];
  int              pjc_add_dec    [TRIBS];

  // Tributary byte positions and path overhead state
  int              sub_m          [TRIBS];
  int              size_m         [TRIBS];
  int              vidx_m         [TRIBS];
  int              vc_m           [TRIBS];
  logic            vc_run_m       [TRIBS];
  logic            poh_gen_m      [TRIBS];
  logic            k4_ext_m       [TRIBS];
  logic            k4_bit_m       [TRIBS];
  logic            z7_m           [TRIBS];
  logic      [2:0] code_m         [TRIBS];
  int              bridge_m       [TRIBS];
  int              j2_pos_m       [TRIBS];
  int              k4_pos_m       [TRIBS];
  logic            sel_m          [TRIBS];
  logic            swap_m         [TRIBS];
  fzo_byte_t       msg_m          [TRIBS]                           [     2] [16];
  logic      [2:0] erdi_lvl       [TRIBS];
  logic            rfi_lvl        [TRIBS];
  int              own_bytes;
  int              swaps;
  int              returns;
  logic            own_seen       [TRIBS];
  int              j2_bytes;
  int              tu3_ais_bytes;
  int              tu3_own_bytes;
  int              tu3_uneq_bytes;
  int              tu3_own_poh;
  int              k4_bytes;
  int              z7_bytes;

  // Far-end J2 messages
  fzo_byte_t       far_msg        [TRIBS]                           [    16];
  int              far_pos        [TRIBS];
  int              far_msgs;

  // Far-end BIP-2 over the output bytes
  logic      [1:0] far_bip        [TRIBS];
  logic            far_ok         [TRIBS];
  int              bip_checked;
  int              pjc_checked;
  int              v5_gen;
  int              ais_bytes;
  int              uneq_bytes;

  localparam int M_AIS = 0;
  localparam int M_PASS = 1;
  localparam int M_UNEQ = 2;
  localparam int M_OWN = 3;

  function automatic int step_of(int size);
    case (size)
      1:       return 26;
      2:       return 35;
      3:       return 107;
      default: return 0;
    endcase
  endfunction

  // CRC-7 by long division of M(x) * x^7 by x^7 + x^3 + 1, byte 0 as 80h
  function automatic logic [6:0] crc7_div(fzo_byte_t msg[16]);
    logic bits[135];
    logic g   [  8];
    g = '{1, 0, 0, 0, 1, 0, 0, 1};
    for (int i = 0; i < 135; i++) bits[i] = 1'b0;
    for (int i = 0; i < 16; i++) begin
      fzo_byte_t b;
      b = (i == 0) ? 8'h80 : msg[i];
      for (int j = 0; j < 8; j++) bits[8*i+j] = b[7-j];
    end
    for (int i = 0; i < 128; i++) begin
      if (bits[i]) for (int j = 0; j < 8; j++) bits[i+j] ^= g[j];
    end
    for (int j = 0; j < 7; j++) crc7_div[6-j] = bits[128+j];
  endfunction

  // Extended label frame of K4 bit 1, position p of 32 multiframes
  function automatic logic ext_frame_bit(int p, logic [7:0] lab);
    logic f[32];
    for (int i = 0; i < 32; i++) f[i] = 1'b0;
    for (int i = 1; i <= 9; i++) f[i] = 1'b1;
    for (int i = 0; i < 8; i++) f[12+i] = lab[7-i];
    return f[p];
  endfunction

  // Message as sent from 15 characters: CRC in byte 0, bit 1 clear elsewhere
  task automatic make_msg(input fzo_byte_t chars[16], output fzo_byte_t msg[16]);
    for (int i = 1; i < 16; i++) msg[i] = {1'b0, chars[i][6:0]};
    msg[0] = 8'h80;
    msg[0] = {1'b1, crc7_div(msg)};
  endtask

  function automatic logic [1:0] bip_of(fzo_byte_t b);
    return {b[7] ^ b[5] ^ b[3] ^ b[1], b[6] ^ b[4] ^ b[2] ^ b[0]};
  endfunction

  function automatic fzo_slot_t slot_of(int t);
    return fzo_slot_t'(t / K_NUM);
  endfunction

  // ===========================================================================
  // Expected output, one entry per input cycle
  // ===========================================================================

  typedef struct {
    logic       valid;
    fzo_byte_t  data[4];
    logic       v5_term[4];
    logic       v5_uneq[4];
    logic       v5_any[4];
    logic       vt_spe[4];
    logic       lo_ais[4];
    logic       lo_uneq[4];
    // low-order position marks of the output word
    logic       out_vt_spe[4];
    logic       out_lo_start[4];
    logic       out_lopoh[4];
    logic [3:0] out_poh_row[4];
    logic       j2[4];
    int         trib[4];
  } exp_t;

  exp_t exp_q[$];

  // Back-reporting answers in the order the correlator model gave them
  typedef struct {
    int         chan;
    logic [3:0] rei;
    logic       rdi;
    logic [2:0] erdi;
    logic       rfi;
  } ans_t;

  ans_t          ans_q   [LANE_NUM][$];
  fzo_back_rsp_t rsp_pipe[LANE_NUM][2];

  // ===========================================================================
  // Correlator model
  // ===========================================================================

  always @(posedge clk) begin
    for (int l = 0; l < LANE_NUM; l++) begin
      fzo_back_rsp_t a;
      a = '0;
      if (rst_n && trib_req[l].valid) begin
        int   t;
        ans_t e;
        t = int'(trib_req[l].chan);
        if ((t % K_NUM == 0 && slot_of(t) == TU3_SLOT) || (int'(slot_of(t)) % 4 != l))
          $fatal(1, "TEST FAILED: request for tributary %0d on lane %0d", t, l);
        a.rei  = 4'(rei_pend[t]);
        a.rdi  = rdi_lvl[t];
        a.rfi  = rfi_lvl[t];
        a.erdi = erdi_lvl[t];
        if (trib_req[l].take) rei_pend[t] = 0;
        e = '{chan: t, rei: a.rei, rdi: a.rdi, erdi: a.erdi, rfi: a.rfi};
        ans_q[l].push_back(e);
      end
      rsp_pipe[l][1] <= rsp_pipe[l][0];
      rsp_pipe[l][0] <= a;
    end
  end

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) trib_rsp[l] = rsp_pipe[l][1];
  end

  // ===========================================================================
  // Output comparison and far end
  // ===========================================================================

  int cycle;
  int out_frame;

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    if (rst_n && exp_q.size() > LAT) begin
      exp_t e;
      e = exp_q.pop_front();
      if (e.valid != out_word.valid) $fatal(1, "TEST FAILED: valid out of step");
      for (int l = 0; l < LANE_NUM; l++) begin
        fzo_byte_t got;
        fzo_byte_t want;
        int        t;
        got  = out_word.data[31-8*l-:8];
        want = e.data[l];
        t    = e.trib[l];
        if (e.v5_term[l]) begin
          ans_t a;
          int   run;
          if (ans_q[l].size() == 0) $fatal(1, "TEST FAILED: V5 of %0d without a request", t);
          a = ans_q[l].pop_front();
          if (a.chan != t) $fatal(1, "TEST FAILED: request for %0d, V5 of %0d", a.chan, t);
          run = hold[t];
          if (z7_m[t]) begin
            if (a.erdi[2]) begin
              code_m[t] = a.erdi;
              hold[t]   = 19;
            end else if (hold[t] > 0) begin
              hold[t]--;
            end else begin
              code_m[t] = a.erdi;
            end
            want = {got[7:6], a.rei != 0, a.rfi && size_m[t] == 1, label[t], code_m[t][2]};
          end else begin
            if (a.rdi) hold[t] = cfg_glob.sdh ? 0 : 19;
            else if (hold[t] > 0) hold[t]--;
            want = {got[7:6], a.rei != 0, a.rfi && size_m[t] == 1, label[t], a.rdi || run > 0};
          end
          if (a.rei != 0) rei_sent[t]++;
          if (want[0]) rdi_sent[t]++;
          v5_gen++;
        end else if (e.v5_uneq[l]) begin
          want = {got[7:6], 6'd0};
          v5_gen++;
        end
        if (out_word.tx[l].lo_ais !== e.lo_ais[l])
          $fatal(
              1,
              "TEST FAILED: cycle %0d lane %0d trib %0d lo_ais %b, expected %b",
              cycle,
              l,
              t,
              out_word.tx[l].lo_ais,
              e.lo_ais[l]
          );
        if (out_word.tx[l].lo_uneq !== e.lo_uneq[l])
          $fatal(
              1,
              "TEST FAILED: cycle %0d lane %0d trib %0d lo_uneq %b, expected %b",
              cycle,
              l,
              t,
              out_word.tx[l].lo_uneq,
              e.lo_uneq[l]
          );
        if ({out_word.mark[l].vt_spe, out_word.mark[l].lo_start, out_word.mark[l].lopoh,
             out_word.mark[l].poh_row} !== {e.out_vt_spe[l], e.out_lo_start[l], e.out_lopoh[l],
                                            e.out_poh_row[l]})
          $fatal(
              1,
              "TEST FAILED: cycle %0d lane %0d trib %0d marks %b%b%b %0d, expected %b%b%b %0d",
              cycle,
              l,
              t,
              out_word.mark[l].vt_spe,
              out_word.mark[l].lo_start,
              out_word.mark[l].lopoh,
              out_word.mark[l].poh_row,
              e.out_vt_spe[l],
              e.out_lo_start[l],
              e.out_lopoh[l],
              e.out_poh_row[l]
          );
        if (got !== want)
          $fatal(
              1,
              "TEST FAILED: cycle %0d lane %0d trib %0d byte %h, expected %h",
              cycle,
              l,
              t,
              got,
              want
          );
        if (e.j2[l]) begin
          if (got[7]) far_pos[t] = 0;
          if (far_pos[t] >= 0) begin
            far_msg[t][far_pos[t]] = got;
            far_pos[t]++;
            if (far_pos[t] == 16) begin
              if (far_msg[t][0][6:0] != crc7_div(far_msg[t]))
                $fatal(
                    1,
                    "TEST FAILED: tributary %0d J2 message with CRC-7 %h, recomputed %h",
                    t,
                    far_msg[t][0][6:0],
                    crc7_div(
                        far_msg[t]
                    )
                );
              far_msgs++;
              far_pos[t] = -1;
            end
          end
        end
        if (e.v5_any[l]) begin
          if ((e.v5_term[l] || e.v5_uneq[l]) && far_ok[t]) begin
            if (got[7:6] != far_bip[t])
              $fatal(
                  1, "TEST FAILED: tributary %0d BIP-2 %b, recomputed %b", t, got[7:6], far_bip[t]
              );
            bip_checked++;
          end
          far_bip[t] = bip_of(got);
          far_ok[t]  = 1'b1;
        end else if (e.vt_spe[l]) begin
          far_bip[t] ^= bip_of(got);
        end
      end
    end
  end

  // ===========================================================================
  // Stream source
  // ===========================================================================

  int idle_pct;

  task automatic idle(int n);
    for (int i = 0; i < n; i++) begin
      exp_t e;
      e       = '{valid: 1'b0, default: '0};
      in_word = '0;
      for (int l = 0; l < 4; l++) begin
        e.data[l] = 8'h00;
        e.trib[l] = 0;
      end
      exp_q.push_back(e);
      @(posedge clk);
      #0.1;
    end
  endtask

  // Byte of a VT1.5 tributary in frame f, row r, own column v
  task automatic vt_byte(int f, int r, int v, int t, output fzo_byte_t d, output fzo_lane_mark_t m,
                         output logic add_v1);
    int   ph;
    int   p;
    int   q;
    int   n;
    int   pos;
    int   o;
    src_t s;
    src_t nx;
    logic v2;
    ph     = f % 4;
    v2     = (ph == 1) && (r == 0) && (v == 0);
    p      = (ph == 0 || v2) ? f / 4 - 1 : f / 4;
    m      = '0;
    d      = 8'($urandom);
    add_v1 = 1'b0;
    if (p < 0) begin
      s = '{st: PTR_LOP, off: 0, just: 0};
    end else begin
      s = src[t][p];
    end
    m.trib         = fzo_trib_t'(t);
    m.lo_type      = TRIB_VT15;
    m.lo_ptr_state = s.st;
    m.lo_srv_fail  = (s.st != PTR_NORM);
    m.mf_phase     = 2'(ph);
    m.mf_valid     = 1'b1;
    if (r == 0 && v == 0) begin
      m.vbyte     = 1'b1;
      m.vbyte_idx = 2'(ph);
      add_v1      = (ph == 0) && !bad_v1_trib[t];
      nx          = src[t][p+1];
      if (ph == 0 || ph == 1) begin
        logic [9:0] code;
        code = 10'(nx.off);
        if (nx.just > 0) code ^= 10'b1010101010;
        if (nx.just < 0) code ^= 10'b0101010101;
        d = (ph == 0) ? {4'b0110, 2'b11, code[9:8]} : code[7:0];
        if (nx.st != PTR_NORM) d = 8'hFF;
      end
      if (ph == 2 && s.just < 0) begin
        m.vt_spe = 1'b1;
        m.lo_dec = 1'b1;
      end
      if (ph == 2 && s.just > 0) m.lo_inc = 1'b1;
    end else begin
      n   = 3 * r + v - 1;
      q   = (ph + 3) % 4;
      pos = N_VT * q + n;
      o   = s.off;
      if (q == 0) o = (s.off - s.just + 4 * N_VT) % (4 * N_VT);
      m.vt_spe = !(s.just > 0 && q == 1 && n == 0);
      if (m.vt_spe && pos == o) m.lo_start = 1'b1;
    end
    if (s.st == PTR_AIS) d = 8'hFF;
  endtask

  // Byte of the TU-3 of TU3_SLOT in frame f, row r, column c (1 to 86)
  task automatic tu3_byte(int f, int r, int c, int t, output fzo_byte_t d,
                          output fzo_lane_mark_t m);
    int   p;
    src_t s;
    m              = '0;
    d              = 8'($urandom);
    p              = (r < 2) ? f - 1 : f;
    s              = (p < 0) ? '{st: PTR_LOP, off: 0, just: 0} : src[t][p];
    m.trib         = fzo_trib_t'(t);
    m.lo_type      = TRIB_TU3;
    m.conc         = CONC_3C;
    m.path         = fzo_path_t'(t / K_NUM);
    m.lo_ptr_state = s.st;
    m.lo_srv_fail  = (s.st != PTR_NORM);
    if (c == 1) begin
      if (r == 2) begin
        m.vbyte     = 1'b1;
        m.vbyte_idx = 2'd2;
        m.lo_inc    = (s.just > 0);
        m.lo_dec    = (s.just < 0);
      end
    end else begin
      m.vt_spe = 1'b1;
      if (r == 3 && c == 2) begin
        m.lo_start = 1'b1;
        m.lopoh    = 1'b1;
      end
    end
    if (s.st == PTR_AIS) d = 8'hFF;
  endtask

  // Model of one tributary byte at the stage input
  task automatic model_byte(int t, logic tu3, fzo_byte_t d, fzo_lane_mark_t m, logic add_v1,
                            int row, inout exp_t e, input int l);
    logic decide;
    logic v1;
    logic ok;
    logic vb;
    logic v5;
    logic own_v5;
    logic j2;
    logic k4;
    logic send;
    int   pos;
    int   n;
    v1     = m.vbyte && m.vbyte_idx == 0 && row == 0;
    decide = v1 || (m.vbyte && row == 2);
    vb     = m.vbyte && row == 0;
    v5     = m.lo_start && !m.lopoh;
    ok     = !m.lo_srv_fail;
    if (decide) begin
      int nm;
      if (pend[t] || fais[t]) nm = M_AIS;
      else if (funeq[t]) nm = ok ? M_UNEQ : M_OWN;
      else nm = ok ? M_PASS : M_AIS;
      if ((nm == M_PASS || nm == M_UNEQ) && bridge_m[t] > 0) nm = M_AIS;
      if ((nm == M_PASS || nm == M_UNEQ) && own_seen[t]) begin
        own_seen[t] = 1'b0;
        returns++;
      end
      if (nm == M_OWN) begin
        bridge_m[t] = 3;
        own_seen[t] = 1'b1;
      end else if (nm == M_AIS && bridge_m[t] > 0) bridge_m[t]--;
      mode[t] = nm;
      pend[t] = 1'b0;
    end
    // justification counts at V3 or TU-3 H3
    if (m.vbyte && m.vbyte_idx == 2 && (m.lo_inc || m.lo_dec)) begin
      logic sent;
      sent = (mode[t] == M_PASS || mode[t] == M_UNEQ) && !m.lo_srv_fail;
      if (m.lo_inc) pjc_add_inc[t]++;
      if (m.lo_dec) pjc_add_dec[t]++;
      if (m.lo_inc && sent) pjc_gen_inc[t]++;
      if (m.lo_dec && sent) pjc_gen_dec[t]++;
    end

    // POH positions from the state before this byte
    own_v5      = mode[t] == M_OWN && !vb && sub_m[t] == 0 && vidx_m[t] == 1;
    n           = step_of(size_m[t]);
    pos         = v5 ? 0 : vc_m[t] + 1;
    j2          = m.vt_spe && !v5 && vc_run_m[t] && n != 0 && pos == n;
    k4          = m.vt_spe && !v5 && vc_run_m[t] && n != 0 && pos == 3 * n;
    send        = poh_gen_m[t] && mode[t] == M_PASS && ok;

    e.trib[l]   = t;
    e.vt_spe[l] = (mode[t] == M_OWN) ? !vb : m.vt_spe;
    e.v5_any[l] = (mode[t] == M_OWN) ? own_v5 : v5;
    e.j2[l]     = j2 && send;
    case (mode[t])
      M_PASS:  e.data[l] = m.lo_srv_fail ? 8'hFF : d;
      M_UNEQ:  e.data[l] = m.vt_spe ? 8'h00 : d;
      M_OWN: begin
        // own TU-3 H1 is 0110 10 00, H2 and H3 0
        if (tu3) e.data[l] = (!m.vbyte && !m.vt_spe && row == 0) ? 8'b0110_1000 : 8'h00;
        else e.data[l] = (vb && m.vbyte_idx == 0) ? {4'b0110, 2'b11, 2'b00} : 8'h00;
      end
      default: e.data[l] = 8'hFF;
    endcase
    if (mode[t] == M_AIS || (mode[t] == M_PASS && m.lo_srv_fail)) ais_bytes++;
    if (mode[t] == M_UNEQ && m.vt_spe) uneq_bytes++;
    if (mode[t] == M_OWN) own_bytes++;
    e.v5_term[l] = v5 && mode[t] == M_PASS && ok && term[t];
    e.v5_uneq[l] = (v5 && mode[t] == M_UNEQ) || own_v5;
    e.lo_ais[l]  = tu3 && (mode[t] == M_AIS || (mode[t] == M_PASS && m.lo_srv_fail));
    e.lo_uneq[l] = tu3 && (mode[t] == M_UNEQ || mode[t] == M_OWN);
    if (e.lo_ais[l]) tu3_ais_bytes++;
    if (tu3 && mode[t] == M_OWN) tu3_own_bytes++;
    if (tu3 && mode[t] == M_UNEQ && m.vt_spe) tu3_uneq_bytes++;
    if ((mode[t] == M_PASS || mode[t] == M_UNEQ) && ok && (add_v1 != v1)) mark_count++;

    // J2 from the selected buffer, swapped at the start of a message
    if (j2 && send) begin
      if (j2_pos_m[t] == 0 && swap_m[t]) begin
        sel_m[t]  = !sel_m[t];
        swap_m[t] = 1'b0;
        swaps++;
      end
      e.data[l]   = msg_m[t][sel_m[t]][j2_pos_m[t]];
      j2_pos_m[t] = (j2_pos_m[t] + 1) % 16;
      j2_bytes++;
    end
    if (k4) begin
      if (send && k4_ext_m[t]) e.data[l][7] = k4_bit_m[t];
      if (send && z7_m[t]) begin
        e.data[l][3:1] = code_m[t];
        z7_bytes++;
      end
      if (send) k4_bytes++;
      k4_pos_m[t] = (k4_pos_m[t] + 1) % 32;
    end

    // State after the byte
    if (v5) begin
      poh_gen_m[t] = e.v5_term[l];
      k4_ext_m[t]  = label[t] == 3'b101;
      k4_bit_m[t]  = ext_frame_bit(k4_pos_m[t], ext_label[t]);
      z7_m[t]      = erdi_en[t] && !cfg_glob.sdh;
      vc_m[t]      = 0;
      vc_run_m[t]  = 1'b1;
    end else if (m.vt_spe && vc_m[t] < 511) begin
      vc_m[t] = pos;
    end
    if (vb) begin
      sub_m[t]  = 0;
      vidx_m[t] = m.vbyte_idx;
    end else if (sub_m[t] < 127) begin
      sub_m[t]++;
    end
  endtask

  // Marks of a TU-3 byte sent with the own pointer, offset 0 at row 2,
  // column 2, positions numbered as in the TU-3 pointer
  fzo_lane_mark_t own_m;

  task automatic own_tu3_marks(int r, int c, fzo_lane_mark_t m);
    int pos;
    own_m = m;
    own_m.vt_spe   = 1'b0;
    own_m.lo_start = 1'b0;
    own_m.lopoh    = 1'b0;
    own_m.poh_row  = '0;
    if (c < 2) return;
    pos = 85 * ((r + 7) % 9) + c - 2;
    own_m.vt_spe = 1'b1;
    if (pos % 85 == 0) begin
      own_m.lopoh   = 1'b1;
      own_m.poh_row = 4'(pos / 85);
    end
    own_m.lo_start = pos == 0;
  endtask

  // One frame of the stream: slot TU3_SLOT carries a TU-3, every other slot
  // 28 VT1.5 in the column order of the standard
  task automatic send_frame(int f);
    for (int r = 0; r < 9; r++) begin
      for (int c = 0; c < 87; c++) begin
        for (int w = 0; w < WORDS; w++) begin
          exp_t e;
          e = '{valid: 1'b1, default: '0};
          if ($urandom_range(99) < idle_pct) idle(1);
          in_word          = '0;
          in_word.valid    = 1'b1;
          in_word.fs       = (r == 0 && c == 0 && w == 0);
          in_word.row      = fzo_row_t'(r);
          in_word.col      = fzo_col_t'(c);
          in_word.word_idx = fzo_word_idx_t'(w);
          for (int l = 0; l < 4; l++) begin
            int             s;
            fzo_byte_t      d;
            fzo_lane_mark_t m;
            logic           av1;
            s         = 4 * w + l;
            d         = 8'($urandom);
            m         = '0;
            av1       = 1'b0;
            e.data[l] = d;
            if (s == TU3_SLOT && c >= 1 && !(c == 1 && r >= 3)) begin
              tu3_byte(f, r, c, s * K_NUM, d, m);
              model_byte(s * K_NUM, 1'b1, d, m, 1'b0, r, e, l);
              if (mode[s*K_NUM] == M_OWN) own_tu3_marks(r, c, m);
            end else if (s != TU3_SLOT && c != 0 && c != 29 && c != 58) begin
              int k;
              int g;
              int j;
              int t;
              k = (c < 29) ? c - 1 : (c < 58) ? c - 2 : c - 3;
              g = k % 7;
              j = k / 7;
              t = s * K_NUM + 4 * g + j % 4;
              vt_byte(f, r, j / 4, t, d, m, av1);
              model_byte(t, 1'b0, d, m, av1, r, e, l);
            end
            e.out_vt_spe[l]   = m.vt_spe;
            e.out_lo_start[l] = m.lo_start;
            e.out_lopoh[l]    = m.lopoh;
            e.out_poh_row[l]  = m.poh_row;
            if (s == TU3_SLOT && mode[s*K_NUM] == M_OWN && c >= 1 && !(c == 1 && r >= 3)) begin
              e.out_vt_spe[l]   = own_m.vt_spe;
              e.out_lo_start[l] = own_m.lo_start;
              e.out_lopoh[l]    = own_m.lopoh;
              e.out_poh_row[l]  = own_m.poh_row;
              if (own_m.lopoh) tu3_own_poh++;
            end
            in_word.data[31-8*l-:8] = d;
            in_word.mark[l]         = m;
            in_word.tx[l].add_v1    = av1;
          end
          exp_q.push_back(e);
          @(posedge clk);
          #0.1;
        end
      end
    end
    in_word = '0;
  endtask

  // ===========================================================================
  // Host access
  // ===========================================================================

  task automatic win_access(logic write, int addr, fzo_data_t wdata, output fzo_data_t rdata,
                            output logic err);
    int waited;
    win_req = '{req: 1'b1, write: write, addr: WIN_AW'(addr), wdata: wdata, wstrb: 4'hF};
    waited  = 0;
    do begin
      idle(1);
      waited++;
      if (waited > 200) $fatal(1, "TEST FAILED: no ack for %h", addr);
    end while (!win_rsp.ack);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    idle(1);
    win_req = '0;
  endtask

  function automatic fzo_data_t trib_word(int t);
    return {16'd0, ext_label[t], 1'b0, erdi_en[t], label[t], funeq[t], fais[t], term[t]};
  endfunction

  // New J2 characters into the staging registers, then the commit
  task automatic j2_commit(int t, fzo_byte_t chars[16]);
    fzo_data_t r;
    logic      err;
    fzo_byte_t msg [16];
    for (int i = 0; i < 4; i++) begin
      win_access(1'b1, 4 + i, {chars[4*i], chars[4*i+1], chars[4*i+2], chars[4*i+3]}, r, err);
      if (err) $fatal(1, "TEST FAILED: J2 staging write answered with err");
    end
    win_access(1'b1, 8, 32'(32 * (t / K_NUM) + t % K_NUM), r, err);
    if (err) $fatal(1, "TEST FAILED: J2 commit of %0d answered with err", t);
    make_msg(chars, msg);
    msg_m[t][!sel_m[t]] = msg;
    swap_m[t]           = 1'b1;
  endtask

  task automatic random_chars(output fzo_byte_t chars[16]);
    for (int i = 0; i < 16; i++) chars[i] = 8'($urandom_range(32, 126)) | (8'($urandom) & 8'h80);
  endtask

  task automatic trib_write(int t);
    fzo_data_t r;
    logic      err;
    int        a;
    a = TRIB_BASE + 32 * (t / K_NUM) + t % K_NUM;
    win_access(1'b1, a, trib_word(t), r, err);
    if (err) $fatal(1, "TEST FAILED: TRIB write of %0d answered with err", t);
  endtask

  task automatic trib_check(int t);
    fzo_data_t r;
    logic      err;
    int        a;
    a = TRIB_BASE + 32 * (t / K_NUM) + t % K_NUM;
    win_access(1'b0, a, '0, r, err);
    if (err || r != trib_word(t)) $fatal(1, "TEST FAILED: TRIB %0d reads %h err %b", t, r, err);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  string test_name;
  int    frames;

  // Source plan of every tributary: offsets, justifications, failures
  task automatic plan_sources();
    for (int t = 0; t < TRIBS; t++) begin
      int s;
      int k;
      int off;
      s   = t / K_NUM;
      k   = t % K_NUM;
      off = (s % 8 < 4) ? 0 : 30 + k;
      for (int p = 0; p < PF_MAX; p++) begin
        src[t][p] = '{st: PTR_NORM, off: off, just: 0};
      end
      // every fourth tributary justifies, alternating increment and decrement
      if (off != 0 && k % 4 == 1) begin
        for (int p = 1; p < PF_MAX; p++) begin
          int j;
          j         = (p % 2 == 1) ? 1 : -1;
          off       = off + j;
          src[t][p] = '{st: PTR_NORM, off: off, just: j};
        end
      end
    end
    // TU-3 on its own slot, justifying every fourth frame, also in frame 12
    // where forced AIS is released
    begin
      int t;
      int off;
      t   = TU3_SLOT * K_NUM;
      off = 100;
      for (int p = 0; p < PF_MAX; p++) begin
        int j;
        j         = (p % 4 == 0) ? 1 : 0;
        off       = off + j;
        src[t][p] = '{st: PTR_NORM, off: off, just: j};
      end
    end
  endtask

  task automatic set_state(int t, int p0, int p1, fzo_ptr_state_e st);
    for (int p = p0; p <= p1 && p < PF_MAX; p++) src[t][p].st = st;
  endtask

  // Release superframe of a VT with a source increment in it
  task automatic justify_at(int t, int p, int j);
    src[t][p].just = j;
    for (int q = p; q < PF_MAX; q++) src[t][q].off = src[t][p-1].off + j;
  endtask

  task automatic between_frames(int f);
    // host actions before frame f, applied from its V1 bytes
    int t;
    case (test_name)
      "ais": begin
        if (f == 4) begin
          for (int s = 0; s < STS_NUM; s += 5) begin
            t       = s * K_NUM + 2;
            fais[t] = 1'b1;
            trib_write(t);
          end
          fais[TU3_SLOT*K_NUM] = 1'b1;
          trib_write(TU3_SLOT * K_NUM);
        end
        if (f == 12) begin
          for (int s = 0; s < STS_NUM; s += 5) begin
            t       = s * K_NUM + 2;
            fais[t] = 1'b0;
            trib_write(t);
          end
          fais[TU3_SLOT*K_NUM] = 1'b0;
          trib_write(TU3_SLOT * K_NUM);
        end
        if (f == 8) begin
          lpi_clr = '{valid: 1'b1, kind: CLR_VTG, slot: fzo_slot_t'(6), group: 3'd2};
          for (int m = 0; m < 4; m++) pend[6*K_NUM+8+m] = 1'b1;
          idle(1);
          lpi_clr = '{valid: 1'b1, kind: CLR_TUG3, slot: fzo_slot_t'(7), group: 3'd0};
          hpi_clr = '{valid: 1'b1, kind: CLR_STS3, slot: fzo_slot_t'(3), group: 3'd0};
          for (int k = 0; k < K_NUM; k++) pend[7*K_NUM+k] = 1'b1;
          for (int r = 0; r < 3; r++)
          for (int k = 0; k < K_NUM; k++) pend[(3+r*STS_NUM/3)*K_NUM+k] = 1'b1;
          idle(1);
          lpi_clr = '0;
          hpi_clr = '0;
        end
      end
      "tu3_uneq": begin
        if (f == 2 || f == 16) begin
          funeq[TU3_SLOT*K_NUM] = (f == 2);
          trib_write(TU3_SLOT * K_NUM);
        end
      end
      "uneq": begin
        if (f == 4 || f == 12) begin
          for (int s = 0; s < STS_NUM; s += 3) begin
            for (int k = 0; k < K_NUM; k += 7) begin
              // tributary 14 keeps forced unequipped after its own pointer
              if (k == 14 && f == 12) continue;
              t        = s * K_NUM + k;
              funeq[t] = (f == 4);
              trib_write(t);
            end
          end
          funeq[TU3_SLOT*K_NUM] = (f == 4);
          trib_write(TU3_SLOT * K_NUM);
        end
      end
      "rdi": begin
        // one answer with RDI for every tributary, in frame 9 or 10
        if (f == 9 || f == 11) begin
          for (int s = 0; s < STS_NUM; s += 7) begin
            rdi_lvl[s*K_NUM+4]   = (f == 9);
            erdi_lvl[s*K_NUM+4]  = (f == 9) ? 3'b101 : 3'b001;
            erdi_lvl[s*K_NUM+8]  = (f == 9) ? 3'b110 : 3'b001;
            erdi_lvl[s*K_NUM+12] = (f == 9) ? 3'b010 : 3'b001;
            rfi_lvl[s*K_NUM+16]  = (f == 9);
          end
        end
      end
      "poh": begin
        // rewrite in the middle of the first message, a second commit
        // before the first is taken
        if (f == 20 || f == 21) begin
          for (t = 0; t < TRIBS; t += (f == 20) ? 10 : 20) begin
            fzo_byte_t chars[16];
            if (!term[t] || t / K_NUM == TU3_SLOT) continue;
            random_chars(chars);
            j2_commit(t, chars);
          end
        end
      end
      "rei": begin
        // V5 of these tributaries in frames 4P+2, so the blocks before
        // frames 25 and 26 meet in one field
        if (f == 10 || f == 18 || f == 25 || f == 26) begin
          for (int s = 4; s < STS_NUM; s += 8) begin
            t           = s * K_NUM + 6;
            rei_pend[t] = 1;
            if (f != 26) rei_blocks[t]++;
          end
        end
      end
      default: ;
    endcase
    idle(30);
  endtask

  task automatic prepare();
    plan_sources();
    for (int t = 0; t < TRIBS; t++) begin
      term[t]        = (t % 2 == 0);
      fais[t]        = 1'b0;
      funeq[t]       = 1'b0;
      label[t]       = 3'(t % 7 + 1);
      mode[t]        = M_AIS;
      pend[t]        = 1'b0;
      hold[t]        = 0;
      rei_pend[t]    = 0;
      rdi_lvl[t]     = 1'b0;
      rei_sent[t]    = 0;
      rdi_sent[t]    = 0;
      rei_blocks[t]  = 0;
      far_ok[t]      = 1'b0;
      far_bip[t]     = '0;
      bad_v1_trib[t] = 1'b0;
      pjc_gen_inc[t] = 0;
      pjc_gen_dec[t] = 0;
      pjc_add_inc[t] = 0;
      pjc_add_dec[t] = 0;
      erdi_en[t]     = (t % 3 == 0);
      ext_label[t]   = 8'(t * 37 + 11);
      erdi_lvl[t]    = 3'b001;
      rfi_lvl[t]     = 1'b0;
      sub_m[t]       = 0;
      size_m[t]      = (t == TU3_SLOT * K_NUM) ? 0 : 1;
      vidx_m[t]      = 0;
      vc_m[t]        = 0;
      vc_run_m[t]    = 1'b0;
      poh_gen_m[t]   = 1'b0;
      k4_ext_m[t]    = 1'b0;
      k4_bit_m[t]    = 1'b0;
      z7_m[t]        = 1'b0;
      code_m[t]      = '0;
      bridge_m[t]    = 0;
      j2_pos_m[t]    = 0;
      k4_pos_m[t]    = 0;
      sel_m[t]       = 1'b0;
      swap_m[t]      = 1'b0;
      far_pos[t]     = -1;
      own_seen[t]    = 1'b0;
      begin
        fzo_byte_t zero[16];
        fzo_byte_t msg [16];
        for (int i = 0; i < 16; i++) zero[i] = 8'h00;
        make_msg(zero, msg);
        msg_m[t][0] = msg;
        msg_m[t][1] = msg;
      end
    end
    case (test_name)
      "ais": begin
        for (int s = 0; s < STS_NUM; s += 4) begin
          set_state(s * K_NUM + 3, 2, 3, PTR_AIS);
          set_state(s * K_NUM + 5, 2, 4, PTR_LOP);
        end
        for (int s = 0; s < STS_NUM; s += 5) begin
          // source increments in the superframe that releases forced AIS
          if (src[s*K_NUM+2][3].off >= 30) justify_at(s * K_NUM + 2, 3, 1);
        end
        set_state(TU3_SLOT * K_NUM, 20, 22, PTR_AIS);
      end
      "uneq": begin
        // the TU-3 source fails under forced unequipped
        set_state(TU3_SLOT * K_NUM, 6, 8, PTR_LOP);
        for (int s = 0; s < STS_NUM; s += 3) begin
          set_state(s * K_NUM + 7, 1, 3, PTR_LOP);
          set_state(s * K_NUM + 14, 0, 0, PTR_LOP);
          if (src[s*K_NUM][3].off >= 30) justify_at(s * K_NUM, 3, -1);
        end
      end
      "tu3_uneq": begin
        // own pointer spans, each followed by its three bridge frames
        set_state(TU3_SLOT * K_NUM, 4, 5, PTR_LOP);
        set_state(TU3_SLOT * K_NUM, 10, 10, PTR_LOP);
      end
      "rdi":   cfg_glob.sdh = 1'b0;
      "start": begin
        // forced unequipped before the first V1, on sources in LOP for the
        // first three pointer frames and on valid sources
        for (int s = 0; s < STS_NUM; s += 2) begin
          if (s == TU3_SLOT) continue;
          for (int k = 3; k < K_NUM; k += 8) begin
            funeq[s*K_NUM+k] = 1'b1;
            if (k != 19) set_state(s * K_NUM + k, 0, 2, PTR_LOP);
          end
        end
      end
      "dense": begin
        // V1 and V5 of every tributary in the phase-0 frame, a read in every
        // valid word of the runs, no idle word inside a frame
        idle_pct = 0;
        for (int t = 0; t < TRIBS; t++) begin
          if (t / K_NUM == TU3_SLOT) continue;
          for (int p = 0; p < PF_MAX; p++) src[t][p] = '{st: PTR_NORM, off: 78, just: 0};
        end
      end
      "marks": begin
        bad_v1_trib[9*K_NUM+1]   = 1'b1;
        bad_v1_trib[10*K_NUM+13] = 1'b1;
      end
      default: ;
    endcase
  endtask

  task automatic finish_checks();
    fzo_data_t r;
    logic      err;
    int        checked;
    checked = 0;
    for (int t = 0; t < TRIBS; t += 37) begin
      trib_check(t);
      checked++;
    end
    // one second boundary, then the count words of the second that ended
    tick.sec = 1'b1;
    idle(1);
    tick.sec = 1'b0;
    idle(2);
    for (int t = 0; t < TRIBS; t++) begin
      int        a;
      int        diff;
      fzo_data_t want;
      if (t % 3 != 0 && t != TU3_SLOT * K_NUM) continue;
      a    = 32 * (t / K_NUM) + t % K_NUM;
      diff = (pjc_gen_inc[t] - pjc_gen_dec[t]) - (pjc_add_inc[t] - pjc_add_dec[t]);
      if (diff < 0) diff = -diff;
      win_access(1'b0, 'h2000 + a, '0, r, err);
      want = {
        pjc_gen_inc[t] + pjc_gen_dec[t] > 0, 3'd0, 12'(pjc_gen_dec[t]), 4'd0, 12'(pjc_gen_inc[t])
      };
      if (err || r != want) $fatal(1, "TEST FAILED: PJC_GEN of %0d %h, expected %h", t, r, want);
      win_access(1'b0, 'h6000 + a, '0, r, err);
      want = {4'd0, 12'(pjc_add_dec[t]), 4'd0, 12'(pjc_add_inc[t])};
      if (err || r != want) $fatal(1, "TEST FAILED: PJC_ADD of %0d %h, expected %h", t, r, want);
      win_access(1'b0, 'h0800 + a, '0, r, err);
      if (err || r != 32'(diff))
        $fatal(1, "TEST FAILED: PJCDIFF of %0d %h, expected %0d", t, r, diff);
      if (pjc_add_inc[t] + pjc_add_dec[t] > 0) pjc_checked++;
    end
    if (pjc_checked == 0) $fatal(1, "TEST FAILED: no justification counted");

    win_access(1'b0, 3, '0, r, err);
    if (err || r != 32'(mark_count))
      $fatal(1, "TEST FAILED: MARK_COUNT %0d, expected %0d", r, mark_count);
    win_access(1'b0, 1, '0, r, err);
    if (r[0] != (mark_count != 0)) $fatal(1, "TEST FAILED: IRQ_CHG %b", r);
    win_access(1'b0, 'h4000 + 32 * 2 + 28, '0, r, err);
    if (!err) $fatal(1, "TEST FAILED: tributary 28 of a slot answered without err");
    for (int l = 0; l < LANE_NUM; l++) begin
      if (ans_q[l].size() != 0)
        $fatal(
            1, "TEST FAILED: %0d requests on lane %0d without a terminated V5", ans_q[l].size(), l
        );
    end
    case (test_name)
      "rei": begin
        for (int s = 0; s < STS_NUM; s += 2) begin
          int t;
          t = s * K_NUM + 6;
          if (s % 8 != 4) continue;
          if (rei_sent[t] != rei_blocks[t] || rei_blocks[t] != 3)
            $fatal(
                1,
                "TEST FAILED: tributary %0d sent REI %0d times for %0d blocks",
                t,
                rei_sent[t],
                rei_blocks[t]
            );
        end
      end
      "rdi": begin
        if (z7_bytes == 0) $fatal(1, "TEST FAILED: no Z7 generated");
        for (int s = 0; s < STS_NUM; s += 7) begin
          int t;
          t = s * K_NUM + 4;
          if (s == TU3_SLOT) continue;
          if (term[t] && rdi_sent[t] != 20)
            $fatal(1, "TEST FAILED: tributary %0d sent RDI-V in %0d V5 bytes", t, rdi_sent[t]);
        end
      end
      "ais": begin
        if (ais_bytes == 0 || tu3_ais_bytes == 0)
          $fatal(1, "TEST FAILED: %0d AIS-V bytes, %0d TU-3 AIS bytes", ais_bytes, tu3_ais_bytes);
      end
      "uneq": begin
        if (uneq_bytes == 0) $fatal(1, "TEST FAILED: no unequipped byte");
        if (tu3_uneq_bytes == 0 || tu3_own_bytes == 0)
          $fatal(
              1,
              "TEST FAILED: %0d unequipped and %0d own-pointer TU-3 bytes",
              tu3_uneq_bytes,
              tu3_own_bytes
          );
        if (own_bytes == 0 || returns == 0)
          $fatal(
              1,
              "TEST FAILED: %0d own-pointer bytes, %0d returns to the source pointer",
              own_bytes,
              returns
          );
      end
      "poh": begin
        if (far_msgs == 0 || k4_bytes == 0 || swaps == 0)
          $fatal(
              1,
              "TEST FAILED: %0d J2 messages, %0d K4 bytes, %0d trace swaps",
              far_msgs,
              k4_bytes,
              swaps
          );
      end
      "tu3_uneq": begin
        if (tu3_uneq_bytes == 0 || tu3_own_bytes == 0 || tu3_own_poh < 9)
          $fatal(
              1,
              "TEST FAILED: %0d unequipped, %0d own-pointer TU-3 bytes, %0d own POH marks",
              tu3_uneq_bytes,
              tu3_own_bytes,
              tu3_own_poh
          );
      end
      "marks": if (mark_count == 0) $fatal(1, "TEST FAILED: no mark mismatch");
      "start": begin
        if (own_bytes == 0 || uneq_bytes == 0 || j2_bytes == 0)
          $fatal(
              1,
              "TEST FAILED: %0d own-pointer bytes, %0d unequipped bytes, %0d J2 bytes",
              own_bytes,
              uneq_bytes,
              j2_bytes
          );
      end
      default: ;
    endcase
    if (bip_checked == 0) $fatal(1, "TEST FAILED: no BIP-2 checked");
    $display("%0d V5 bytes generated, %0d BIP-2 checked, %0d AIS-V bytes, %0d unequipped bytes",
             v5_gen, bip_checked, ais_bytes, uneq_bytes);
    $display("%0d tributaries with justification counts checked", pjc_checked);
    $display("%0d J2 bytes, %0d far-end J2 messages, %0d trace swaps, %0d K4 bytes", j2_bytes,
             far_msgs, swaps, k4_bytes);
    $display("%0d Z7 codes, %0d own-pointer bytes, %0d returns to the source pointer", z7_bytes,
             own_bytes, returns);
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pass";
    if (!$value$plusargs("frames=%d", frames)) frames = 16;
    cfg_glob       = '0;
    cfg_glob.sdh   = 1'b1;
    tick           = '0;
    lpi_clr        = '0;
    hpi_clr        = '0;
    in_word        = '0;
    win_req        = '0;
    idle_pct       = 19;
    cycle          = 0;
    far_msgs       = 0;
    own_bytes      = 0;
    swaps          = 0;
    returns        = 0;
    j2_bytes       = 0;
    tu3_ais_bytes  = 0;
    tu3_own_bytes  = 0;
    tu3_uneq_bytes = 0;
    tu3_own_poh    = 0;
    k4_bytes       = 0;
    z7_bytes       = 0;
    rsp_pipe       = '{default: '{default: '0}};
    prepare();
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    while (init_busy) idle(1);
    for (int t = 0; t < TRIBS; t++) trib_write(t);
    if (test_name == "poh") begin
      for (int t = 0; t < TRIBS; t += 5) begin
        fzo_byte_t chars[16];
        if (!term[t] || t / K_NUM == TU3_SLOT) continue;
        random_chars(chars);
        j2_commit(t, chars);
      end
    end
    idle(20);
    for (int f = 0; f < frames; f++) begin
      between_frames(f);
      send_frame(f);
    end
    idle(40);
    finish_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
