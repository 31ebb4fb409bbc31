// =============================================================================
// tb_hpm.sv : high-order path monitor unit testbench
// =============================================================================

module tb_hpm #(
    parameter int unsigned STS_NUM = 48
);

  import fzo_pkg::*;

  localparam int unsigned WPC = STS_NUM / 4;
  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned SPE_LEN = 783;
  localparam int unsigned REC_LATENCY = 5;
  localparam int unsigned WORD_LATENCY = 2;
  localparam int unsigned ACK_BOUND = STS_NUM + 64;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_tick_t                    tick;
  fzo_rx_word_t                 word_in;
  fzo_rx_word_t                 word_out;
  fzo_event_t    [LANE_NUM-1:0] events;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  fzo_clr_t                     hpi_clr;
  fzo_clr_t                     lpi_clr;
  logic                         init_busy;
  logic                         irq;

  always #1 clk = ~clk;

  fzo_rx_hpm #(
      .STS_NUM(STS_NUM)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_glob_i      (cfg_glob),
      .tick_i          (tick),
      .hpi_all_clr_i   (hpi_clr),
      .lpi_all_clr_i   (lpi_clr),
      .lpi_hpm_word_i  (word_in),
      .hpm_lpm_word_o  (word_out),
      .hpm_dcpm_event_o(events),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .init_busy_o     (init_busy),
      .irq_o           (irq)
  );

  longint unsigned cyc = 0;
  longint unsigned budget;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > budget) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cyc);
  end

  // ===========================================================================
  // Knobs
  // ===========================================================================

  string test_name;
  int frames;
  int seed;
  bit sdh;
  bit sparse;
  bit gaps;
  int b3_rate;  // per mille of VCs with injected B3 errors
  int c2_mode;  // 0 fixed, 1 random runs
  int g1_mode;  // 0 quiet, 1 random runs
  int j1_mode;  // 0 steady, 1 changes and errors
  int h3_mode;  // 0 normal pointers, 1 random pointer states
  int cfg_rate;  // per mille of frames with a configuration change
  int host_reads;  // host reads through every frame's overhead burst
  int reset_frame;  // frame with a core reset in mid traffic, -1 none
  int clr_rate;  // per mille of frames with a posted channel clear

  // ===========================================================================
  // Line structure and transmit programs
  // ===========================================================================

  int slot_kind[STS_NUM];  // 0 STS-1, 1 head, 2 member
  int slot_path[STS_NUM];
  fzo_conc_e slot_conc[STS_NUM];
  bit path_used[PATH_NUM];
  fzo_conc_e path_conc[PATH_NUM];
  int path_ptr[PATH_NUM];

  fzo_ptr_state_e tx_state[PATH_NUM];
  bit tx_srv[PATH_NUM];
  bit tx_inc[PATH_NUM];
  bit tx_dec[PATH_NUM];
  byte unsigned tx_c2[PATH_NUM];
  int tx_c2_run[PATH_NUM];
  byte unsigned tx_g1[PATH_NUM];
  int tx_g1_run[PATH_NUM];
  byte unsigned tx_trace[PATH_NUM][64];
  int tx_tpos[PATH_NUM];
  int tx_b3_err[PATH_NUM];
  bit tx_mf[PATH_NUM];
  int vc_num[PATH_NUM];

  // ===========================================================================
  // Reference model state, per path
  // ===========================================================================

  typedef struct {
    int           conc;
    byte unsigned c2_cand;
    int           c2_cnt;
    byte unsigned c2_acc;
    bit           c2_valid;
    int           g1_cand;
    int           g1_cnt;
    int           g1_acc;
    bit           aligned;
    int           pos;
    bit           prev_cr;
    bit           match;
    int           cnt;
    bit           j1_valid;
    bit           mode64;
    bit           rx_diff[64];
    bit           acc_diff[64];
    int           crc_errors;
    int           zeros;
    byte unsigned acc[64];
    byte unsigned cand[64];
    bit           b3_valid;
    int           b3_cnt;
    bit           uneq,         plm, tim, vcais, pdi, rdi, rdis, rdic, rdip;
  } model_t;

  typedef struct packed {
    logic       nim;
    logic       j1_64;
    logic       tim_en;
    logic       erdi_en;
    logic       lom_en;
    fzo_byte_t  exp_c2;
    logic [1:0] tim_ais;
    logic [1:0] uneq_ais;
    logic [1:0] plm_ais;
  } cfg_t;

  model_t             m             [PATH_NUM];
  cfg_t               cfg_m         [PATH_NUM];
  byte unsigned       exp_m         [PATH_NUM] [64];
  byte unsigned       bip_cur       [PATH_NUM];
  byte unsigned       bip_prev      [PATH_NUM];
  int                 j1_seen       [PATH_NUM];
  bit                 prev_ok       [PATH_NUM];

  // persistence bookkeeping for directed checks
  int                 rdi_declare_vc[PATH_NUM];
  int                 rdi_clear_vc  [PATH_NUM];
  int                 c2_accept_vc  [PATH_NUM];
  int                 j1_accept_vc  [PATH_NUM];
  logic         [8:0] irq_exp = '0;
  int                 tim_clear_vc  [PATH_NUM];
  int                 rec_count;
  int                 bip_records;
  int                 bip_errors;

  typedef struct {
    fzo_event_t      ev;
    longint unsigned stamp;
  } exp_rec_t;

  exp_rec_t exp_q[LANE_NUM][$];

  function automatic void model_clear_path(int p);
    m[p] = '{default: 0};
    for (int i = 0; i < 64; i++) begin
      m[p].acc[i]  = 0;
      m[p].cand[i] = 0;
    end
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < PATH_NUM; p++) begin
      model_clear_path(p);
      cfg_m[p] = '{
          nim: 0,
          j1_64: 0,
          tim_en: 0,
          erdi_en: 0,
          lom_en: 0,
          exp_c2: 8'h01,
          tim_ais: 0,
          uneq_ais: 0,
          plm_ais: 0
      };
      for (int i = 0; i < 64; i++) exp_m[p][i] = 0;
      j1_seen[p] = 0;
      prev_ok[p] = 0;
    end
  endfunction

  // C2 from the accepted value (signal label rules of the specification)
  function automatic void model_label(int p);
    byte unsigned a = m[p].c2_acc;
    byte unsigned e = cfg_m[p].exp_c2;
    bit           v = m[p].c2_valid;
    bit           pdi_code = a >= 8'hE1 && a <= 8'hFC;
    bit           ok;
    ok = (a == e) || (a == 0) || (a == 1 && e != 0) || (e == 1 && a != 0)
       || (sdh && a == 8'hFF) || (!sdh && pdi_code);
    m[p].uneq = v && a == 0 && (!(sdh && cfg_m[p].nim) || m[p].zeros >= 5);
    m[p].vcais = v && sdh && cfg_m[p].nim && a == 8'hFF;
    m[p].pdi = v && !sdh && pdi_code;
    m[p].plm = v && (!sdh || !cfg_m[p].nim) && !ok;
  endfunction

  function automatic void model_c2(int p, byte unsigned c2);
    if (m[p].c2_cnt > 0 && c2 == m[p].c2_cand) begin
      if (m[p].c2_cnt < 5) m[p].c2_cnt++;
    end else begin
      m[p].c2_cand = c2;
      m[p].c2_cnt  = 1;
    end
    if (m[p].c2_cnt == 5) begin
      if (!m[p].c2_valid || m[p].c2_acc != c2) c2_accept_vc[p] = vc_num[p];
      m[p].c2_acc   = c2;
      m[p].c2_valid = 1;
    end
    model_label(p);
  endfunction

  function automatic void model_g1(int p, byte unsigned g1);
    int code = cfg_m[p].erdi_en ? ((g1 >> 1) & 7) : (((g1 >> 3) & 1) << 2);
    int persist = sdh ? 5 : 10;
    bit rdi_old = m[p].rdi;
    if (m[p].g1_cnt > 0 && code == m[p].g1_cand) begin
      if (m[p].g1_cnt < persist) m[p].g1_cnt++;
    end else begin
      m[p].g1_cand = code;
      m[p].g1_cnt  = 1;
    end
    if (m[p].g1_cnt >= persist) m[p].g1_acc = code;
    m[p].rdi  = 0;
    m[p].rdis = 0;
    m[p].rdic = 0;
    m[p].rdip = 0;
    if (!cfg_m[p].erdi_en) begin
      m[p].rdi = m[p].g1_acc[2];
    end else begin
      case (m[p].g1_acc)
        4, 5, 7: begin
          m[p].rdi  = 1;
          m[p].rdis = 1;
        end
        6: begin
          m[p].rdi  = 1;
          m[p].rdic = 1;
        end
        2:       m[p].rdip = 1;
        default: ;
      endcase
    end
    if (m[p].rdi && !rdi_old) rdi_declare_vc[p] = vc_num[p];
    if (!m[p].rdi && rdi_old) rdi_clear_vc[p] = vc_num[p];
  endfunction

  // CRC-7 of G.707 (x^7 + x^3 + 1), bit-serial over 16 bytes with the CRC
  // field of byte 0 taken as zero
  function automatic bit [6:0] crc7_msg(byte unsigned msg[64]);
    bit [6:0] c = 0;
    for (int i = 0; i < 16; i++) begin
      byte unsigned v = (i == 0) ? (msg[0] & 8'h80) : msg[i];
      for (int b = 7; b >= 0; b--) begin
        bit fb = c[6] ^ v[b];
        c = {c[5:0], 1'b0};
        if (fb) c = c ^ 7'h09;
      end
    end
    return c;
  endfunction

  // last stored J1 byte of each path, for expected-trace writes that meet it
  int           j1_last_at    [PATH_NUM];
  longint       j1_last_access[PATH_NUM];
  byte unsigned j1_last_byte  [PATH_NUM];
  int           j1_msg_num    [PATH_NUM];
  int           j1_accepts    [PATH_NUM] [$];
  bit    [31:0] end_old_word0 [PATH_NUM];
  bit           end_old_valid [PATH_NUM];

  function automatic void model_j1(int p, byte unsigned r, longint access);
    int len = cfg_m[p].j1_64 ? 64 : 16;
    bit store = 0;
    bit done = 0;
    int at = m[p].pos;
    int next;
    bit crlf;
    bit same;
    bit tim_old = m[p].tim;
    if (m[p].mode64 != cfg_m[p].j1_64) begin
      m[p].mode64  = cfg_m[p].j1_64;
      m[p].aligned = 0;
      m[p].cnt     = 0;
      m[p].prev_cr = 0;
    end
    if (r == 0) begin
      if (m[p].zeros < 5) m[p].zeros++;
    end else m[p].zeros = 0;
    crlf = m[p].prev_cr && r == 8'h0A;
    next = (at + 1) % 64;
    if (len == 16) begin
      if (r[7]) begin
        if (!(m[p].aligned && m[p].pos == 0)) m[p].cnt = 0;
        m[p].aligned = 1;
        at           = 0;
        store        = 1;
      end else if (m[p].aligned) begin
        if (m[p].pos == 0) begin
          m[p].aligned = 0;
          m[p].cnt     = 0;
        end else store = 1;
      end
      done = store && at == 15;
      next = (at + 1) % 16;
    end else begin
      if (!m[p].aligned) begin
        if (crlf) begin
          m[p].aligned = 1;
          m[p].cnt     = 0;
          next         = 0;
        end
      end else begin
        store = 1;
        if (at == 63) begin
          if (crlf) done = 1;
          else begin
            m[p].aligned = 0;
            m[p].cnt     = 0;
          end
        end else if (crlf) begin
          m[p].cnt = 0;
          next     = 0;
        end
      end
    end
    m[p].prev_cr = (r == 8'h0D);
    // each stored byte against the previous message and the expected trace
    same         = (r == m[p].cand[at]) && (at == 0 || m[p].match);
    if (store) begin
      if (at == 0) begin
        for (int i = 0; i < 64; i++) begin
          m[p].rx_diff[i]  = 0;
          m[p].acc_diff[i] = 0;
        end
      end
      m[p].rx_diff[at]  = r != exp_m[p][at];
      m[p].acc_diff[at] = m[p].acc[at] != exp_m[p][at];
      j1_last_at[p]     = at;
      j1_last_access[p] = access;
      j1_last_byte[p]   = r;
      m[p].match        = same;
      m[p].cand[at]     = r;
      m[p].pos          = next;
    end else if (m[p].aligned) m[p].pos = next;
    if (done) begin
      bit accepted = 0;
      bit rxd = 0;
      bit accd = 0;
      j1_msg_num[p]++;
      end_old_word0[p] = {m[p].acc[0], m[p].acc[1], m[p].acc[2], m[p].acc[3]};
      end_old_valid[p] = m[p].j1_valid;
      if (len == 16 && crc7_msg(m[p].cand) != m[p].cand[0][6:0]) begin
        m[p].cnt = 0;
        m[p].crc_errors++;
      end else begin
        if (m[p].cnt == 0 || !same) m[p].cnt = 1;
        else if (m[p].cnt < 3) m[p].cnt++;
        if (m[p].cnt == 3) begin
          bit differs = !m[p].j1_valid;
          for (int i = 0; i < 64; i++) begin
            if (i < len && m[p].acc[i] != m[p].cand[i]) differs = 1;
            m[p].acc[i] = m[p].cand[i];
          end
          if (differs) begin
            j1_accept_vc[p] = vc_num[p];
            j1_accepts[p].push_back(j1_msg_num[p]);
            irq_exp[8] = 1'b1;
          end
          accepted = 1;
        end
      end
      for (int i = 0; i < len; i++) begin
        rxd |= m[p].rx_diff[i];
        accd |= m[p].acc_diff[i];
      end
      // TIM is decided at the end of every whole message
      m[p].tim = cfg_m[p].tim_en && (accepted ? rxd : m[p].j1_valid && accd);
      if (accepted) m[p].j1_valid = 1;
    end
    if (!cfg_m[p].tim_en) m[p].tim = 0;
    if (tim_old && !m[p].tim) tim_clear_vc[p] = vc_num[p];
  endfunction

  // An expected word written while the path's last J1 byte was in flight.
  // The byte used the new word when its access was in the acknowledge cycle
  // of the write or later.
  function automatic void model_exp_written(int p, int word, longint ack);
    int at = j1_last_at[p];
    if (at / 4 == word && j1_last_access[p] >= ack) begin
      m[p].rx_diff[at]  = j1_last_byte[p] != exp_m[p][at];
      m[p].acc_diff[at] = m[p].acc[at] != exp_m[p][at];
    end
  endfunction

  function automatic fzo_defect_t model_defects(int p, fzo_ptr_state_e st, bit srv);
    fzo_defect_t d = '0;
    d[DEF_HP_AIS]   = st == PTR_AIS || st == PTR_AISC;
    d[DEF_HP_LOP]   = st == PTR_LOP || st == PTR_LOPC;
    d[DEF_HP_INIT]  = st == PTR_INIT;
    d[DEF_HP_SRV]   = srv;
    d[DEF_HP_LOM]   = cfg_m[p].lom_en && !tx_mf[p];
    d[DEF_HP_UNEQ]  = m[p].uneq;
    d[DEF_HP_PLM]   = m[p].plm;
    d[DEF_HP_TIM]   = m[p].tim;
    d[DEF_HP_VCAIS] = m[p].vcais;
    d[DEF_HP_PDI]   = m[p].pdi;
    d[DEF_HP_RDI]   = m[p].rdi;
    d[DEF_HP_RDIS]  = m[p].rdis;
    d[DEF_HP_RDIC]  = m[p].rdic;
    d[DEF_HP_RDIP]  = m[p].rdip;
    return d;
  endfunction

  function automatic void push_rec(int lane, fzo_event_t ev, longint unsigned stamp);
    exp_rec_t e;
    e.ev    = ev;
    e.stamp = stamp + REC_LATENCY;
    exp_q[lane].push_back(e);
  endfunction

  function automatic int popcount(byte unsigned v);
    int n = 0;
    for (int i = 0; i < 8; i++) n += v[i];
    return n;
  endfunction

  `include "tb_hpm_drive.svh"

endmodule
