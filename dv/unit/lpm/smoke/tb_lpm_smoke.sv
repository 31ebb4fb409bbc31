// =============================================================================
// tb_lpm_smoke.sv : bring-up bench of the low-order path monitor
// =============================================================================

module tb_lpm_smoke;

  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int LATENCY = 4;
  localparam int REC_LAT = 6;
  localparam int WORD_NUM = STS_NUM / 4;
  localparam int TRIB_NUM = STS_NUM * 28;
  localparam int SPE_COLS = 87;
  localparam int J2_SHIFT = 14;
  localparam int EXT_SHIFT = 21;
  localparam logic [10:0] MFAS = 11'b011_1111_1110;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_rx_word_t                 word_in;
  fzo_rx_word_t                 word_out;
  fzo_clr_t                     hpi_clr;
  fzo_clr_t                     lpi_clr;
  fzo_event_t    [LANE_NUM-1:0] event_out;
  fzo_trib_t     [LANE_NUM-1:0] ais_trib;
  logic          [LANE_NUM-1:0] ais_answer;
  logic          [ STS_MAX-1:0] tu3_ais;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  logic                         init_busy;
  logic                         irq;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fzo_rx_lpm #(
      .STS_NUM(STS_NUM)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_glob_i         (cfg_glob),
      .tick_i             ('0),
      .hpi_all_clr_i      (hpi_clr),
      .lpi_all_clr_i      (lpi_clr),
      .hpm_lpm_word_i     (word_in),
      .lpm_es_word_o      (word_out),
      .lpm_dcpm_event_o   (event_out),
      .lpm_dcpm_ais_trib_o(ais_trib),
      .dcpm_lpm_ais_i     (ais_answer),
      .dcpm_lpm_tu3_ais_i (tu3_ais),
      .win_req_i          (win_req),
      .win_rsp_o          (win_rsp),
      .init_busy_o        (init_busy),
      .irq_o              (irq)
  );

  // ===========================================================================
  // Random numbers and options
  // ===========================================================================

  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  int frames;
  int valid_pct;
  int err_pct;
  bit sdh;
  bit dense;
  bit mixed;
  bit ais_test;
  bit host_test;
  bit ptr_test;
  bit trace_test;
  bit ext_test;
  bit clear_test;
  int errors;
  longint cycle;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ===========================================================================
  // Tributaries of the bench
  // ===========================================================================

  // Every slot carries seven groups of VT1.5 or VT2. Per tributary the bench
  // keeps its own sources and a model of the monitor written from its rules.
  int        grp_type   [STS_MAX][7];
  bit        exists     [TRIB_NUM];
  int        offset     [TRIB_NUM];
  bit  [1:0] vc_sum     [TRIB_NUM];
  int        vc_num     [TRIB_NUM];
  int        v_seen     [TRIB_NUM];
  int        vc_pos     [TRIB_NUM];
  bit  [2:0] label      [TRIB_NUM];
  bit        rdi_bit    [TRIB_NUM];
  bit        rfi_bit    [TRIB_NUM];
  bit  [2:0] erdi_code  [TRIB_NUM];
  bit        rei_bit    [TRIB_NUM];
  byte       trace      [TRIB_NUM][16];
  bit  [7:0] ext_label  [TRIB_NUM];
  bit        lop        [TRIB_NUM];

  // provisioning
  bit        nim        [TRIB_NUM];
  bit        erdi_en    [TRIB_NUM];
  bit        tim_en     [TRIB_NUM];
  bit  [2:0] exp_label  [TRIB_NUM];
  bit  [7:0] exp_ext    [TRIB_NUM];
  bit  [1:0] tim_ais    [TRIB_NUM];

  // model of the record
  bit        m_live     [TRIB_NUM];
  bit        m_size_ok  [TRIB_NUM];
  bit  [2:0] m_lab_cand [TRIB_NUM];
  int        m_lab_cnt  [TRIB_NUM];
  bit  [2:0] m_lab      [TRIB_NUM];
  bit        m_lab_ok   [TRIB_NUM];
  bit  [2:0] m_rdi_cand [TRIB_NUM];
  int        m_rdi_cnt  [TRIB_NUM];
  bit  [2:0] m_rdi      [TRIB_NUM];
  bit        m_rfi_cand [TRIB_NUM];
  int        m_rfi_cnt  [TRIB_NUM];
  bit        m_rfi      [TRIB_NUM];
  bit        m_pend     [TRIB_NUM];
  int        m_bip      [TRIB_NUM];
  int        m_rei      [TRIB_NUM];
  int        m_j2_zero  [TRIB_NUM];

  function automatic int step_of(int t);
    return grp_type[t/28][(t%28)/4] == 0 ? 26 : 35;
  endfunction

  function automatic bit [1:0] bip2(byte b);
    return {b[7] ^ b[5] ^ b[3] ^ b[1], b[6] ^ b[4] ^ b[2] ^ b[0]};
  endfunction

  // Bit-serial CRC-7, x^7 + x^3 + 1
  function automatic bit [6:0] crc7(byte msg[16]);
    bit [6:0] c;
    bit       f;
    c = '0;
    for (int i = 0; i < 16; i++) begin
      byte b;
      b = (i == 0) ? (msg[0] & 8'h80) : msg[i];
      for (int k = 7; k >= 0; k--) begin
        f = c[6] ^ b[k];
        c = {c[5:0], 1'b0};
        if (f) c = c ^ 7'h09;
      end
    end
    return c;
  endfunction

  task automatic make_trace(int t, int seed);
    byte msg[16];
    msg[0] = 8'h80;
    for (int i = 1; i < 16; i++) msg[i] = byte'(8'h20 + ((seed + i * 7) % 90));
    msg[0] = 8'h80 | byte'(crc7(msg));
    trace[t] = msg;
  endtask

  // ===========================================================================
  // Model of one applied byte
  // ===========================================================================

  function automatic void filt3(input bit [2:0] value, int persist, ref bit [2:0] cand,
                                ref int cnt, ref bit [2:0] acc, output bit accepted);
    if (cnt != 0 && value == cand) begin
      if (cnt < persist) cnt++;
    end else begin
      cand = value;
      cnt  = 1;
    end
    accepted = cnt == persist;
    if (accepted) acc = value;
  endfunction

  // The size is known from the marks at once, and the BIP-2 is checked from
  // the second V5 on, the first to close a whole VC
  function automatic void model_v5(int t, byte v5, bit [1:0] sum_prev, bit whole);
    bit [1:0] diff;
    bit       acc;
    int       persist;
    persist = sdh ? 5 : 10;
    diff = sum_prev ^ v5[7:6];
    m_pend[t] = 1;
    if (whole) m_bip[t] += diff[1] + diff[0];
    m_rei[t] += v5[5];
    if (m_bip[t] > 7) m_bip[t] = 7;
    if (m_rei[t] > 7) m_rei[t] = 7;
    filt3(v5[3:1], 5, m_lab_cand[t], m_lab_cnt[t], m_lab[t], acc);
    if (acc) m_lab_ok[t] = 1;
    if (step_of(t) == 26) begin
      bit [2:0] c, a;
      c = {2'b0, m_rfi_cand[t]};
      a = {2'b0, m_rfi[t]};
      filt3({2'b0, v5[4]}, persist, c, m_rfi_cnt[t], a, acc);
      m_rfi_cand[t] = c[0];
      m_rfi[t] = a[0];
    end
    if (sdh || !erdi_en[t]) filt3({v5[0], 2'b0}, persist, m_rdi_cand[t], m_rdi_cnt[t], m_rdi[t], acc);
  endfunction

  function automatic void model_k4(int t, byte k4);
    bit acc;
    if (!sdh && erdi_en[t]) filt3(k4[3:1], 10, m_rdi_cand[t], m_rdi_cnt[t], m_rdi[t], acc);
  endfunction

  function automatic fzo_defect_t model_defects(int t);
    fzo_defect_t d;
    bit          match;
    bit          erdi;
    bit [2:0]    a;
    bit [2:0]    e;
    d = '0;
    a = m_lab[t];
    e = exp_label[t];
    match = a == e || a == 3'b000 || (a == 3'b001 && e != 3'b000)
         || (e == 3'b001 && a != 3'b000) || (sdh && a == 3'b111);
    d[DEF_LP_UNEQ]  = m_lab_ok[t] && a == 3'b000 && (!(sdh && nim[t]) || m_j2_zero[t] >= 5);
    d[DEF_LP_VCAIS] = m_lab_ok[t] && sdh && nim[t] && a == 3'b111;
    d[DEF_LP_PLM]   = m_lab_ok[t] && (!sdh || !nim[t]) && !match;
    d[DEF_LP_RFI]   = m_rfi[t];
    erdi = !sdh && erdi_en[t];
    if (!erdi) begin
      d[DEF_LP_RDI] = m_rdi[t][2];
    end else begin
      case (m_rdi[t])
        3'b100, 3'b101, 3'b111: begin
          d[DEF_LP_RDI]  = 1;
          d[DEF_LP_RDIS] = 1;
        end
        3'b110: begin
          d[DEF_LP_RDI]  = 1;
          d[DEF_LP_RDIC] = 1;
        end
        3'b010: d[DEF_LP_RDIP] = 1;
        default: ;
      endcase
    end
    return d;
  endfunction

  // ===========================================================================
  // Expected records
  // ===========================================================================

  typedef struct {
    longint      at;
    int          trib;
    fzo_defect_t defect;
    bit          pend;
    int          bip;
    int          rei;
  } exp_rec_t;

  exp_rec_t exp_q[LANE_NUM][$];
  int       rec_count;
  int       ais_bytes;
  int       scrub_count;
  bit       scrub_seen[TRIB_NUM];

  // ===========================================================================
  // Byte generation
  // ===========================================================================

  int frame;
  int vc_errors;

  // One byte of slot p at SPE row r and column c
  task automatic gen_byte(int p, int r, int c, int lane, output byte data,
                          output fzo_lane_mark_t mark);
    int kk, g, j, member, v, w_cols, n_step, t, phase, q, pos, idx, k;
    bit ais_tu3;
    data = byte'(rnd());
    mark = '0;
    mark.ptr_state = PTR_NORM;
    mark.mf_valid = 1'b1;
    phase = frame % 4;
    mark.mf_phase = 2'(phase);
    if (c == 0 || c == 29 || c == 58) return;
    kk = c - 1 - (c > 29) - (c > 58);
    g = kk % 7;
    j = kk / 7;
    if (grp_type[p][g] == 0) begin
      member = j % 4;
      v = j / 4;
      w_cols = 3;
    end else begin
      member = j % 3;
      v = j / 3;
      w_cols = 4;
    end
    n_step = 9 * w_cols - 1;
    t = 28 * p + 4 * g + member;
    mark.trib = TRIB_W'(t);
    mark.lo_type = (grp_type[p][g] == 0) ? TRIB_VT15 : TRIB_VT2;
    mark.lo_ptr_state = lop[t] ? PTR_LOP : PTR_NORM;
    mark.lo_srv_fail = lop[t];
    if (r == 0 && v == 0) begin
      v_seen[t]++;
      mark.vbyte = 1'b1;
      mark.vbyte_idx = 2'(phase);
      data = (phase == 0) ? 8'h6C : (phase == 1) ? 8'h00 : byte'(rnd());
      if (phase == 2) begin
        exp_rec_t e;
        fzo_defect_t d;
        d = model_defects(t);
        d[DEF_LP_LOP] = lop[t];
        d[DEF_LP_SRV] = lop[t];
        e.at = cycle + REC_LAT;
        e.trib = t;
        e.defect = d;
        e.pend = m_pend[t];
        e.bip = m_pend[t] ? m_bip[t] : 0;
        e.rei = m_pend[t] ? m_rei[t] : 0;
        exp_q[lane].push_back(e);
        m_pend[t] = 0;
        m_bip[t] = 0;
        m_rei[t] = 0;
        m_live[t] = 1;
      end
      return;
    end
    q = (phase + 3) % 4;
    pos = n_step * q + w_cols * r + v - 1;
    idx = (pos - offset[t] + 4 * n_step) % (4 * n_step);
    mark.vt_spe = 1'b1;
    k = vc_num[t];
    if (idx == 0) begin
      bit [1:0] sum_prev;
      mark.lo_start = 1'b1;
      sum_prev = vc_sum[t];
      data[7:6] = vc_sum[t];
      if (vc_num[t] > 1 && (rnd() % 100) < err_pct) begin
        data[7:6] = vc_sum[t] ^ 2'(1 + rnd() % 3);
        vc_errors++;
      end
      data[5] = rei_bit[t];
      data[4] = rfi_bit[t];
      data[3:1] = label[t];
      data[0] = rdi_bit[t];
      vc_num[t]++;
      k = vc_num[t];
      m_size_ok[t] = 1;
      if (m_size_ok[t]) m_live[t] = 1;
      if (m_size_ok[t] && !lop[t]) model_v5(t, data, sum_prev, vc_num[t] >= 2);
      vc_sum[t] = bip2(data);
      return;
    end
    m_size_ok[t] = vc_num[t] >= 1;
    if (idx == n_step) begin
      data = trace[t][(k + J2_SHIFT) % 16];
      if (m_size_ok[t]) m_live[t] = 1;
      if (m_size_ok[t] && !lop[t]) m_j2_zero[t] = (data == 0) ? m_j2_zero[t] + 1 : 0;
    end else if (idx == 3 * n_step) begin
      int ebit;
      ebit = (k + EXT_SHIFT) % 32;
      data = '0;
      if (ebit < 11) data[7] = MFAS[10-ebit];
      else if (ebit >= 12 && ebit < 20) data[7] = ext_label[t][19-ebit];
      data[3:1] = erdi_code[t];
      if (m_size_ok[t]) m_live[t] = 1;
      if (m_size_ok[t] && !lop[t]) model_k4(t, data);
    end
    vc_sum[t] ^= bip2(data);
  endtask

  // ===========================================================================
  // Stream driver
  // ===========================================================================

  fzo_rx_word_t sent_q[$];
  longint       sent_at_q[$];

  int cur_r, cur_c, cur_w;

  task automatic next_word(output fzo_rx_word_t w);
    w = '0;
    w.valid = 1'b1;
    w.row = ROW_W'(cur_r);
    w.col = COL_W'(cur_c);
    w.word_idx = WORD_W'(cur_w);
    for (int l = 0; l < LANE_NUM; l++) begin
      byte b;
      fzo_lane_mark_t m;
      gen_byte(4 * cur_w + l, cur_r, cur_c, l, b, m);
      w.data[31-8*l-:8] = b;
      w.mark[l] = m;
    end
    cur_w++;
    if (cur_w == WORD_NUM) begin
      cur_w = 0;
      cur_c++;
      if (cur_c == SPE_COLS) begin
        cur_c = 0;
        cur_r++;
        if (cur_r == 9) begin
          cur_r = 0;
          frame++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Correlator stand-in for the AIS lookup
  // ===========================================================================

  // AIS of a tributary or a TU-3 slot in a given frame
  function automatic bit ais_rule(int t, int fr);
    return ais_test && fr >= 4 && fr < 9 && (t % 13) == 4;
  endfunction

  function automatic bit tu3_rule(int p, int fr);
    return ais_test && fr >= 6 && fr < 8 && p == 3;
  endfunction

  fzo_trib_t [LANE_NUM-1:0] ais_trib_d1;
  fzo_trib_t [LANE_NUM-1:0] ais_trib_d2;
  int                       frame_at_edge;

  always_ff @(posedge clk) begin
    ais_trib_d1   <= ais_trib;
    ais_trib_d2   <= ais_trib_d1;
    frame_at_edge <= frame;
  end

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      ais_answer[l] = ais_rule(int'(ais_trib_d2[l]), frame);
    end
    for (int p = 0; p < STS_MAX; p++) begin
      tu3_ais[p] = tu3_rule(p, frame);
    end
  end

  // ===========================================================================
  // Host access
  // ===========================================================================

  int host_wait_max;

  task automatic host_access(bit write, int addr, int wdata, output int rdata, output bit err);
    int waited;
    @(negedge clk);
    win_req.req   = 1'b1;
    win_req.write = write;
    win_req.addr  = WIN_AW'(addr);
    win_req.wdata = wdata;
    win_req.wstrb = 4'hF;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp.ack && waited < 20000);
    rdata = win_rsp.rdata;
    err = win_rsp.err;
    if (!win_rsp.ack) fail($sformatf("host access 0x%0h never acknowledged", addr));
    if (waited > host_wait_max) host_wait_max = waited;
    @(negedge clk);
    win_req = '0;
  endtask

  function automatic int trib_addr(int t);
    return 32 * (t / 28) + (t % 28);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // stream, four cycles late, AIS bytes replaced
      if (sent_at_q.size() != 0 && sent_at_q[0] + LATENCY == cycle) begin
        fzo_rx_word_t e;
        e = sent_q.pop_front();
        void'(sent_at_q.pop_front());
        for (int l = 0; l < LANE_NUM; l++) begin
          if (e.valid && e.mark[l].lo_ptr_state != PTR_INIT
              && (ais_rule(int'(e.mark[l].trib), frame_at_edge)
                  || tu3_rule(4 * int'(e.word_idx) + l, frame_at_edge))) begin
            e.data[31-8*l-:8] = 8'hFF;
            ais_bytes++;
          end
        end
        if (word_out !== e) fail("stream word differs");
      end

      // event records
      for (int l = 0; l < LANE_NUM; l++) begin
        fzo_event_t ev;
        ev = event_out[l];
        if (ev.valid) begin
          if (ev.layer != LAYER_LP || int'(ev.chan) >= TRIB_NUM || (ev.chan / 28) % 4 != l)
            fail($sformatf("record on lane %0d with bad layer or channel %0d", l, ev.chan));
          else if (ev.lo_type != ((grp_type[ev.chan/28][(ev.chan%28)/4] == 0) ? TRIB_VT15 : TRIB_VT2))
            fail($sformatf("record of tributary %0d with type %0d", ev.chan, ev.lo_type));
          else if (ev.scrub) begin
            scrub_count++;
            scrub_seen[ev.chan] = 1;
            if (!m_live[ev.chan] && cycle - clear_at[ev.chan] > 12) fail($sformatf("scrub record of tributary %0d not live", ev.chan));
            if (ev.bip_valid || ev.rei_valid || ev.pj_inc != 0 || ev.pj_dec != 0)
              fail("scrub record with counts");
          end else if (exp_q[l].size() == 0) begin
            fail($sformatf("unexpected record of tributary %0d", ev.chan));
          end else begin
            exp_rec_t e;
            fzo_defect_t got;
            e = exp_q[l].pop_front();
            got = ev.defect;
            got[DEF_LP_TIM] = 1'b0;
            rec_count++;
            if (e.at != cycle || int'(ev.chan) != e.trib)
              fail($sformatf("record of %0d at %0d, expected %0d at %0d", ev.chan, cycle,
                             e.trib, e.at));
            else if (got != e.defect)
              fail($sformatf("tributary %0d defects %h, expected %h", e.trib, got, e.defect));
            else if (ev.bip_valid != e.pend || ev.rei_valid != e.pend
                     || int'(ev.bip_err) != e.bip || int'(ev.rei) != e.rei)
              fail($sformatf("tributary %0d counts %0d/%0d %0d/%0d, expected %0d/%0d %0d",
                             e.trib, ev.bip_valid, ev.bip_err, ev.rei_valid, ev.rei, e.pend,
                             e.bip, e.rei));
            else if (ev.prov.nim != nim[e.trib] || ev.prov.tim_ais != fzo_ais_mode_e'(tim_ais[e.trib]))
              fail($sformatf("tributary %0d provisioning", e.trib));
          end
        end
        if (exp_q[l].size() != 0 && exp_q[l][0].at < cycle) begin
          fail($sformatf("missing record of tributary %0d", exp_q[l][0].trib));
          void'(exp_q[l].pop_front());
        end
      end
    end
  end

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // ===========================================================================
  // Test steps
  // ===========================================================================

  localparam int CLEAR_TRIB = 28 * 5 + 8;

  bit reset_test;
  longint clear_at[TRIB_NUM];

  task automatic model_reset();
    for (int t = 0; t < TRIB_NUM; t++) begin
      vc_num[t] = 0;
      v_seen[t] = 0;
      m_size_ok[t] = 0;
      model_clear(t);
    end
  endtask

  task automatic model_clear(int t);
    m_live[t] = 0;
    m_lab_cand[t] = '0;
    m_lab_cnt[t] = 0;
    m_lab[t] = '0;
    m_lab_ok[t] = 0;
    m_rdi_cand[t] = '0;
    m_rdi_cnt[t] = 0;
    m_rdi[t] = '0;
    m_rfi_cand[t] = 0;
    m_rfi_cnt[t] = 0;
    m_rfi[t] = 0;
    m_pend[t] = 0;
    m_bip[t] = 0;
    m_rei[t] = 0;
    m_j2_zero[t] = 0;
    clear_at[t] = cycle;
  endtask

  task automatic bring_up();
    int rdata;
    bit err;

    // a register access in the first cycle after reset
    host_access(0, 0, 0, rdata, err);
    if (err) fail("IRQ register read failed");

    wait (!init_busy);

    // provisioning of every tributary, and expected traces of a few
    for (int t = 0; t < TRIB_NUM; t++) begin
      int cfgw;
      cfgw = int'(nim[t]) | (int'(tim_en[t]) << 1) | (int'(erdi_en[t]) << 2)
           | (int'(exp_label[t]) << 4) | (int'(exp_ext[t]) << 8) | (int'(tim_ais[t]) << 16);
      host_access(1, 32'h2000 + trib_addr(t), cfgw, rdata, err);
      if (err) fail("configuration write failed");
    end
    for (int t = 0; t < TRIB_NUM; t += 37) begin
      for (int w = 0; w < 4; w++) begin
        int word;
        word = {trace[t][4*w], trace[t][4*w+1], trace[t][4*w+2], trace[t][4*w+3]};
        if ((t % 2) == 0) word ^= 32'h0000_0100;
        host_access(1, 32'h10000 + 4 * trib_addr(t) + w, word, rdata, err);
        if (err) fail("expected trace write failed");
      end
    end
    host_access(0, 32'h2000 + trib_addr(5), 0, rdata, err);
    if (rdata[0] != nim[5] || rdata[6:4] != exp_label[5]) fail("configuration read back");
    host_access(0, 32'h2000 + 32 * STS_NUM, 0, rdata, err);
    if (!err) fail("slot out of range accepted");
    host_access(0, 32'h2000 + 28, 0, rdata, err);
    if (!err) fail("column 28 accepted");
    host_access(1, 32'h4000, 0, rdata, err);
    if (!err) fail("status write accepted");
  endtask

  // Clears of the bench: one VT group, then one STS-3 group
  task automatic post_clears(int fr, ref int done);
    if (!clear_test) return;
    if (fr == 10 && done == 0 && cur_r == 4) begin
      lpi_clr = '{valid: 1'b1, kind: CLR_VTG, slot: SLOT_W'(5), group: 3'd2};
      for (int m = 0; m < 4; m++) model_clear(28 * 5 + 8 + m);
      done = 1;
    end else if (fr == 13 && done == 1 && cur_r == 6) begin
      hpi_clr = '{valid: 1'b1, kind: CLR_STS3, slot: SLOT_W'(1), group: 3'd0};
      for (int r = 0; r < 3; r++)
        for (int k = 0; k < 28; k++) model_clear(28 * (1 + r * STS_NUM / 3) + k);
      done = 2;
    end
  endtask

  task automatic run_traffic(int nframes);
    int rdata;
    bit err;
    int clears;
    clears = 0;
    frame = 0;
    cur_r = 0;
    cur_c = 0;
    cur_w = 0;
    fork
      begin
        while (frame < nframes) begin
          fzo_rx_word_t w;
          @(negedge clk);
          lpi_clr = '0;
          hpi_clr = '0;
          if (ptr_test) begin
            for (int t = 0; t < TRIB_NUM; t++) lop[t] = (frame >= 8 && frame < 16) && (t % 17) == 3;
          end
          post_clears(frame, clears);
          if ((rnd() % 100) < valid_pct) begin
            next_word(w);
          end else begin
            w = '0;
            w.data = rnd();
          end
          word_in = w;
          sent_q.push_back(w);
          sent_at_q.push_back(cycle);
        end
        @(negedge clk);
        word_in = '0;
        lpi_clr = '0;
        hpi_clr = '0;
      end
      begin
        // A V5 alone makes a cleared record live again
        if (clear_test) begin
          wait (clears == 1);
          wait (m_live[CLEAR_TRIB]);
          repeat (12) @(posedge clk);
          host_access(0, 32'h4000 + trib_addr(CLEAR_TRIB), 0, rdata, err);
          if (!rdata[18]) fail("cleared tributary not live after its V5");
          if (frame >= 14) fail("cleared tributary checked after its next V3");
        end
      end
      begin
        if (host_test) begin
          while (frame < nframes - 1) begin
            int t;
            t = int'(rnd() % TRIB_NUM);
            host_access(0, 32'h4000 + trib_addr(t), 0, rdata, err);
            if (err) fail("status read failed");
            host_access(0, 32'h10000 + 4 * trib_addr(t), 0, rdata, err);
            host_access(0, 32'h2000 + trib_addr(t), 0, rdata, err);
          end
        end
      end
    join
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  int seed;

  initial begin
    int rdata;
    bit err;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = 32'h1234_5678 ^ seed;
    if (!$value$plusargs("frames=%d", frames)) frames = 24;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 81;
    if (!$value$plusargs("errors=%d", err_pct)) err_pct = 30;
    sdh        = $test$plusargs("sdh");
    dense      = $test$plusargs("dense");
    mixed      = $test$plusargs("mixed");
    ais_test   = $test$plusargs("ais");
    host_test  = $test$plusargs("host");
    ptr_test   = $test$plusargs("ptr");
    trace_test = $test$plusargs("trace");
    ext_test   = $test$plusargs("ext");
    clear_test = $test$plusargs("clear");
    reset_test = $test$plusargs("reset");

    // structure and sources
    for (int p = 0; p < STS_NUM; p++)
      for (int g = 0; g < 7; g++) grp_type[p][g] = mixed ? int'(rnd() % 2) : 0;
    grp_type[CLEAR_TRIB/28][(CLEAR_TRIB%28)/4] = 0;
    for (int t = 0; t < TRIB_NUM; t++) begin
      int st;
      st = step_of(t);
      exists[t]    = (t % 28) % 4 < ((st == 26) ? 4 : 3);
      offset[t]    = dense ? 7 : int'(rnd() % (4 * st));
      label[t]     = 3'(2 + rnd() % 3);
      rdi_bit[t]   = (t % 5) == 1;
      rfi_bit[t]   = (t % 7) == 2;
      rei_bit[t]   = (t % 3) == 0;
      erdi_en[t]   = !sdh && (t % 4) == 3;
      erdi_code[t] = erdi_en[t] ? 3'((t / 4) % 8) : 3'b000;
      nim[t]       = (t % 6) == 5;
      tim_en[t]    = 1'b1;
      tim_ais[t]   = 2'(t % 4);
      exp_label[t] = ((t % 9) == 4) ? 3'b110 : label[t];
      exp_ext[t]   = 8'h00;
      ext_label[t] = 8'(8'h09 + t % 100);
      if ((t % 11) == 6) label[t] = 3'b000;
      if (clear_test && t / 4 == CLEAR_TRIB / 4) offset[t] = 45;
      make_trace(t, t);
    end

    cfg_glob = '0;
    cfg_glob.sdh = sdh;
    cfg_glob.lo_en = 1'b1;
    word_in = '0;
    hpi_clr = '0;
    lpi_clr = '0;
    win_req = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    bring_up();
    run_traffic(reset_test ? frames / 2 : frames);

    // a core reset in mid-traffic clears every record and the configuration
    if (reset_test) begin
      repeat (333) begin
        fzo_rx_word_t w;
        @(negedge clk);
        next_word(w);
        word_in = w;
      end
      rst_n = 1'b0;
      word_in = '0;
      sent_q.delete();
      sent_at_q.delete();
      for (int l = 0; l < LANE_NUM; l++) exp_q[l].delete();
      model_reset();
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      bring_up();
      run_traffic(frames);
    end

    repeat (20) @(posedge clk);

    // final state of every tributary
    for (int t = 0; t < TRIB_NUM; t++) begin
      int addr;
      addr = trib_addr(t);
      host_access(0, 32'h4000 + addr, 0, rdata, err);
      if (!exists[t]) begin
        if (rdata != 0) fail($sformatf("tributary %0d outside the structure has status %h", t, rdata));
        continue;
      end
      if (rdata[3] != m_lab_ok[t] || (m_lab_ok[t] && rdata[2:0] != m_lab[t]))
        fail($sformatf("tributary %0d label status %h", t, rdata));
      if (rdata[18] != m_live[t]) fail($sformatf("tributary %0d live %0d", t, rdata[18]));
      if (trace_test && !lop[t]) begin
        bit tim_exp;
        tim_exp = !((t % 37) == 0 && (t % 2) == 1);
        if (!rdata[14]) fail($sformatf("tributary %0d trace not accepted", t));
        if (rdata[21] != tim_exp) fail($sformatf("tributary %0d TIM %0d", t, rdata[21]));
        for (int w = 0; w < 4; w++) begin
          int word;
          int got;
          word = {trace[t][4*w], trace[t][4*w+1], trace[t][4*w+2], trace[t][4*w+3]};
          host_access(0, 32'h18000 + 4 * addr + w, 0, got, err);
          if (got != word) fail($sformatf("tributary %0d accepted trace word %0d", t, w));
        end
        host_access(0, 32'h6000 + addr, 0, rdata, err);
        if (rdata != 0) fail($sformatf("tributary %0d CRC errors %0d", t, rdata));
      end
      if (ext_test && !lop[t]) begin
        if (!rdata[13]) fail($sformatf("tributary %0d extended label not aligned", t));
        if (frames >= 640 && (!rdata[12] || rdata[11:4] != ext_label[t]))
          fail($sformatf("tributary %0d extended label %h", t, rdata[11:4]));
      end
    end

    if (host_test) begin
      $display("longest host wait %0d cycles", host_wait_max);
      if (host_wait_max > (STS_NUM == 48 ? 1000 : 4000)) fail("host wait beyond its bound");
    end
    $display("%0d records checked, %0d scrub records, %0d errored V5 sent", rec_count,
             scrub_count, vc_errors);
    if (rec_count == 0) fail("no record checked");
    if (ais_test) begin
      $display("%0d bytes replaced by AIS", ais_bytes);
      if (ais_bytes == 0) fail("no AIS byte seen");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
