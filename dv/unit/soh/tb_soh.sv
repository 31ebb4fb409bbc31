// =============================================================================
// tb_soh.sv : section and line monitor unit testbench
// =============================================================================

module tb_soh #(
    parameter int unsigned STS_NUM = 48
);

  import fzo_pkg::*;

  localparam int unsigned WPC = STS_NUM / LANE_NUM;
  localparam int unsigned M1_SLOT = 2 * STS_NUM / 3 + 2;
  localparam int unsigned M0_SLOT = 2 * STS_NUM / 3 + 1;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned HIST = 16;
  localparam byte CHAR_CR = 8'h0D;
  localparam byte CHAR_LF = 8'h0A;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic          clk = 1'b0;
  logic          rst_n;
  fzo_cfg_glob_t cfg_glob;
  fzo_tick_t     tick;
  fzo_rx_word_t  word_in;
  fzo_frm_sts_t  sts_in;
  fzo_rx_word_t  word_out;
  fzo_event_t    event_out;
  fzo_aps_t      aps_out;
  fzo_oh_byte_t  dcc_out;
  fzo_oh_byte_t  ow_out;
  fzo_win_req_t  win_req;
  fzo_win_rsp_t  win_rsp;
  logic          init_busy;
  logic          irq;

  always #1 clk = ~clk;

  fzo_rx_soh #(
      .STS_NUM(STS_NUM)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_glob_i      (cfg_glob),
      .tick_i          (tick),
      .frm_soh_word_i  (word_in),
      .frm_soh_sts_i   (sts_in),
      .tx_soh_aps_i    ('0),
      .soh_hpi_word_o  (word_out),
      .soh_dcpm_event_o(event_out),
      .soh_aps_o       (aps_out),
      .soh_dcc_drop_o  (dcc_out),
      .soh_ow_drop_o   (ow_out),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .init_busy_o     (init_busy),
      .irq_o           (irq)
  );

  // ===========================================================================
  // Test control
  // ===========================================================================

  string  test_name;
  int     frames;
  int     seed;
  bit     sparse;
  longint cyc;
  longint alive;
  longint budget;
  int     frame_no;
  int     b2_err_rate;
  int     b1_err_rate;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d, frame %0d)", msg, cyc, frame_no);
    $fatal(1, "TEST FAILED: %s", msg);
  endfunction

  always @(posedge clk) begin
    cyc   <= cyc + 1;
    alive <= rst_n ? alive + 1 : 0;
    if (cyc > budget) begin
      fail("cycle budget exceeded");
    end
  end

  function automatic int popcount8(byte value);
    int n = 0;
    for (int i = 0; i < 8; i++) n += value[i];
    return n;
  endfunction

  // Bench random numbers come from one xorshift generator seeded by +seed,
  // so a run depends on the seed alone.
  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  // Configuration mirror
  logic        [31:0] cfg_reg;
  logic        [63:0] exp_trace;
  byte                exp_bytes    [     64];

  // Parity
  byte                run_par      [STS_NUM];
  byte                done_par     [STS_NUM];
  bit                 b2_clean;
  bit                 b2_ready;
  bit                 b2_col_err;
  int unsigned        slot_count   [STS_NUM];

  // Line counters
  longint             n_b1_viol;
  longint             n_b1_eb;
  longint             n_b2_viol;
  longint             n_b2_eb;
  longint             n_rei;
  longint             n_rei_eb;
  longint             n_j0_crc;

  // Record accumulators
  int                 rec_b1;
  int                 rec_b2;
  int                 rec_rei;
  bit                 rec_b1_seen;
  bit                 rec_b2_seen;
  bit                 rec_rei_seen;
  int                 miss_count;
  longint             last_start;
  bit                 tim_state;

  // K1/K2, AIS-L, RDI-L, FOP
  byte                k1_hold;
  byte                k1_last;
  byte                k2_last;
  int                 k1_run;
  int                 k2_run;
  byte                k1_acc;
  byte                k2_acc;
  bit                 k1_seen;
  bit                 k2_seen;
  int                 k_gap;
  bit                 ais_state;
  int                 ais_count;
  bit                 rdi_state;
  int                 rdi_count;
  bit                 fop_state;
  bit                 fop_incons;
  bit                 fop_code;
  bit                 fop_mode;
  bit                 seen_incons;

  // S1
  byte                s1_last;
  int                 s1_run;
  byte                s1_acc;
  bit                 s1_valid;

  // J0
  int                 j0_idx;
  bit                 j0_start_ok;
  bit                 j0_prev_cr;
  byte                j0_cur       [     64];
  byte                j0_prev      [     64];
  int                 j0_run;
  byte                j0_acc       [     64];
  bit                 j0_valid;
  int                 j0_mode_seen;

  // Interrupt change model
  bit          [ 6:0] irq_model;
  int                 n_changes    [      7];
  int                 n_b2_cmp;

  // Expected output queues
  typedef struct {
    longint     at;
    fzo_event_t rec;
  } exp_event_t;

  typedef struct {
    longint     at;
    logic [3:0] index;
    byte        data;
  } exp_byte_t;

  exp_event_t   event_queue  [   $];
  exp_byte_t    dcc_queue    [   $];
  exp_byte_t    ow_queue     [   $];
  longint       aps_at;
  fzo_aps_t     aps_expect;
  fzo_rx_word_t word_hist    [HIST];
  int           n_records;
  int           n_aps_pulses;
  int           n_dcc;
  int           n_ow;

  function automatic int j0_mode();
    return (cfg_reg[1:0] == 2'd3) ? 0 : int'(cfg_reg[1:0]);
  endfunction

  function automatic void model_reset();
    cfg_reg = '0;
    foreach (exp_bytes[i]) exp_bytes[i] = 8'h00;
    foreach (run_par[i]) begin
      run_par[i]    = 8'h00;
      done_par[i]   = 8'h00;
      slot_count[i] = 0;
    end
    b2_clean     = 0;
    b2_ready     = 0;
    b2_col_err   = 0;
    n_b1_viol    = 0;
    n_b1_eb      = 0;
    n_b2_viol    = 0;
    n_b2_eb      = 0;
    n_rei        = 0;
    n_rei_eb     = 0;
    n_j0_crc     = 0;
    rec_b1       = 0;
    rec_b2       = 0;
    rec_rei      = 0;
    rec_b1_seen  = 0;
    rec_b2_seen  = 0;
    rec_rei_seen = 0;
    miss_count   = 0;
    last_start   = -10;
    tim_state    = 0;
    k1_hold      = 0;
    k1_last      = 0;
    k2_last      = 0;
    k1_run       = 0;
    k2_run       = 0;
    k1_acc       = 0;
    k2_acc       = 0;
    k1_seen      = 0;
    k2_seen      = 0;
    k_gap        = 0;
    ais_state    = 0;
    ais_count    = 0;
    rdi_state    = 0;
    rdi_count    = 0;
    fop_state    = 0;
    fop_incons   = 0;
    fop_code     = 0;
    fop_mode     = 0;
    seen_incons  = 0;
    s1_last      = 0;
    s1_run       = 0;
    s1_acc       = 0;
    s1_valid     = 0;
    j0_idx       = 0;
    j0_start_ok  = 0;
    j0_prev_cr   = 0;
    foreach (j0_cur[i]) begin
      j0_cur[i]  = 0;
      j0_prev[i] = 0;
      j0_acc[i]  = 0;
    end
    j0_run       = 0;
    j0_valid     = 0;
    j0_mode_seen = 0;
    irq_model    = '0;
    event_queue.delete();
    dcc_queue.delete();
    ow_queue.delete();
    aps_at     = -1;
    aps_expect = '0;
  endfunction

  // ===========================================================================
  // Reference model: J0
  // ===========================================================================

  // CRC-7 by long division of the message times x^7
  function automatic byte crc7_div(byte msg[16]);
    bit bits[135];
    for (int i = 0; i < 16; i++) begin
      for (int b = 0; b < 8; b++) begin
        bits[i*8+b] = msg[i][7-b];
      end
    end
    for (int b = 1; b < 8; b++) bits[b] = 0;
    for (int i = 128; i < 135; i++) bits[i] = 0;
    for (int i = 0; i < 128; i++) begin
      if (bits[i]) begin
        bits[i] ^= 1;
        bits[i+4] ^= 1;
        bits[i+7] ^= 1;
      end
    end
    return {1'b0, bits[128], bits[129], bits[130], bits[131], bits[132], bits[133], bits[134]};
  endfunction

  function automatic void j0_finish(bit ok, int len);
    bit same = 1;
    for (int i = 0; i < len; i++) if (j0_cur[i] != j0_prev[i]) same = 0;
    if (!ok) begin
      j0_run = 0;
    end else if (!same || j0_run == 0) begin
      j0_run = 1;
    end else if (j0_run < 3) begin
      j0_run++;
      if (j0_run == 3) begin
        for (int i = 0; i < len; i++) j0_acc[i] = j0_cur[i];
        j0_valid = 1;
        begin
          irq_model[6] = 1;
          n_changes[6]++;
        end
      end
    end
    for (int i = 0; i < len; i++) j0_prev[i] = j0_cur[i];
  endfunction

  function automatic void model_j0(byte value);
    bit crlf;
    int mode = j0_mode();
    if (int'(cfg_reg[1:0]) != j0_mode_seen) begin
      j0_mode_seen = int'(cfg_reg[1:0]);
      j0_idx       = 0;
      j0_start_ok  = 0;
      j0_prev_cr   = 0;
      j0_run       = 0;
    end
    if (mode == 0) begin
      j0_cur[0] = value;
      // a single byte that reaches three frames is copied alone
      j0_finish(1, 1);
    end else if (mode == 1) begin
      if (value[7]) begin
        if (j0_idx != 0) j0_run = 0;
        j0_idx      = 0;
        j0_start_ok = 1;
      end else if (j0_idx == 0) begin
        j0_start_ok = 0;
      end
      j0_cur[j0_idx] = value;
      if (j0_idx == 15) begin
        byte msg    [16];
        bit  crc_ok;
        for (int i = 0; i < 16; i++) msg[i] = j0_cur[i];
        crc_ok = (crc7_div(msg) == {1'b0, j0_cur[0][6:0]});
        if (j0_start_ok && !crc_ok) n_j0_crc++;
        j0_finish(j0_start_ok && crc_ok, 16);
        j0_idx = 0;
      end else begin
        j0_idx++;
      end
    end else begin
      crlf           = j0_prev_cr && (value == CHAR_LF);
      j0_cur[j0_idx] = value;
      if (crlf || j0_idx == 63) begin
        j0_finish(j0_start_ok && crlf && (j0_idx == 63), 64);
        j0_start_ok = crlf;
        j0_idx      = 0;
      end else begin
        j0_idx++;
      end
      j0_prev_cr = (value == CHAR_CR);
    end
  endfunction

  function automatic bit model_tim();
    int len;
    bit mismatch = 0;
    len = (j0_mode() == 1) ? 16 : (j0_mode() == 2) ? 64 : 1;
    for (int i = 0; i < len; i++) if (j0_acc[i] != exp_bytes[i]) mismatch = 1;
    return cfg_glob.sdh && cfg_reg[3] && j0_valid && mismatch;
  endfunction

  // ===========================================================================
  // Reference model: K1/K2 and S1
  // ===========================================================================

  function automatic void model_k2(byte k2);
    bit         consistent;
    byte        old_k1 = k1_acc;
    byte        old_k2 = k2_acc;
    bit         old_fop = fop_state;
    int         ais_limit;
    bit         ais_now;
    bit         rdi_now;
    logic [3:0] req;

    k1_run  = (k1_hold == k1_last && k1_run != 0) ? ((k1_run < 3) ? k1_run + 1 : 3) : 1;
    k1_last = k1_hold;
    if (k1_run == 3) begin
      k1_acc  = k1_hold;
      k1_seen = 1;
    end
    k2_run  = (k2 == k2_last && k2_run != 0) ? ((k2_run < 3) ? k2_run + 1 : 3) : 1;
    k2_last = k2;
    if (k2_run == 3) begin
      k2_acc  = k2;
      k2_seen = 1;
    end

    consistent = (k1_run == 3);
    if (consistent) k_gap = 0;
    else if (k_gap < 12) k_gap++;
    fop_incons = (k_gap == 12);
    if (fop_incons) seen_incons = 1;
    req = k1_acc[7:4];
    if (cfg_reg[5]) begin
      fop_code = k2_seen && (k2_acc[2:0] == 3'b100 || k2_acc[2:0] == 3'b101);
      fop_mode = 0;
    end else begin
      fop_code = k1_seen && (req == 4'b0011 || req == 4'b0101 || req == 4'b0111 || req == 4'b1001);
      fop_mode = k2_seen && (k2_acc[3] != cfg_reg[6]);
    end
    fop_state = fop_incons || fop_code || fop_mode;

    ais_limit = cfg_glob.sdh ? 3 : 5;
    ais_now   = (k2[2:0] == 3'b111);
    if (ais_now != ais_state) begin
      ais_count++;
      if (ais_count >= ais_limit) begin
        ais_state = ais_now;
        ais_count = 0;
        begin
          irq_model[0] = 1;
          n_changes[0]++;
        end
      end
    end else begin
      ais_count = 0;
    end
    rdi_now = (k2[2:0] == 3'b110);
    if (rdi_now != rdi_state) begin
      rdi_count++;
      if (rdi_count >= 5) begin
        rdi_state = rdi_now;
        rdi_count = 0;
        begin
          irq_model[1] = 1;
          n_changes[1]++;
        end
      end
    end else begin
      rdi_count = 0;
    end

    if (fop_state != old_fop) begin
      irq_model[3] = 1;
      n_changes[3]++;
    end
    if (k1_acc != old_k1 || k2_acc != old_k2) begin
      irq_model[4] = 1;
      n_changes[4]++;
    end
    aps_at           = cyc + 3;
    aps_expect.valid = (k1_acc != old_k1) || (k2_acc != old_k2) || (fop_state != old_fop);
    aps_expect.k1    = k1_acc;
    aps_expect.k2    = k2_acc;
    aps_expect.fop   = fop_state;
  endfunction

  function automatic void model_s1(byte value);
    s1_run  = (value == s1_last && s1_run != 0) ? ((s1_run < 8) ? s1_run + 1 : 8) : 1;
    s1_last = value;
    if (s1_run == 8) begin
      if (value != s1_acc) begin
        irq_model[5] = 1;
        n_changes[5]++;
      end
      s1_acc   = value;
      s1_valid = 1;
    end
  endfunction

  function automatic int ql_decode(byte value, bit sdh);
    if (sdh) begin
      case (value[3:0])
        4'b0000: return 0;
        4'b0010: return 1;
        4'b0100: return 2;
        4'b1000: return 3;
        4'b1011: return 4;
        4'b1111: return 5;
        default: return 15;
      endcase
    end
    case (value[3:0])
      4'b0000: return 0;
      4'b0001: return 1;
      4'b0111: return 6;
      4'b0100: return 7;
      4'b1101: return 8;
      4'b1010: return 9;
      4'b1100: return 10;
      4'b1110: return 11;
      4'b1111: return 5;
      default: return 15;
    endcase
  endfunction

  function automatic int rei_decode(byte m0, byte m1);
    int value;
    if (STS_NUM == 192 && cfg_reg[2]) begin
      value = int'({m0, m1}) & 'hFFFF;
      return (value <= 1536) ? value : 0;
    end
    value = int'(m1) & 'hFF;
    if (STS_NUM == 12 && value > 96) return 0;
    return value;
  endfunction

  // ===========================================================================
  // Reference model: records
  // ===========================================================================

  function automatic void model_start(bit pulse_only);
    fzo_event_t rs;
    fzo_event_t ms;
    if (cyc - last_start == 1) return;
    last_start                = cyc;
    rs                        = '0;
    ms                        = '0;
    tim_state                 = model_tim();
    rs.valid                  = 1;
    rs.layer                  = LAYER_RS;
    rs.defect[DEF_RS_LOS]     = sts_in.los;
    rs.defect[DEF_RS_OOF]     = sts_in.oof;
    rs.defect[DEF_RS_LOF]     = sts_in.lof;
    rs.defect[DEF_RS_TIM]     = tim_state;
    rs.defect[DEF_RS_TIM_AIS] = cfg_reg[4];
    rs.bip_valid              = rec_b1_seen;
    rs.bip_err                = fzo_cnt_t'((rec_b1 > 8191) ? 8191 : rec_b1);
    ms.valid                  = 1;
    ms.layer                  = LAYER_MS;
    ms.defect[DEF_MS_AIS]     = ais_state;
    ms.defect[DEF_MS_RDI]     = rdi_state;
    ms.defect[DEF_MS_FOP]     = fop_state;
    ms.bip_valid              = rec_b2_seen;
    ms.bip_err                = fzo_cnt_t'((rec_b2 > 8191) ? 8191 : rec_b2);
    ms.rei_valid              = rec_rei_seen;
    ms.rei                    = fzo_cnt_t'((rec_rei > 8191) ? 8191 : rec_rei);
    event_queue.push_back('{at: cyc + 2, rec: rs});
    event_queue.push_back('{at: cyc + 3, rec: ms});
    rec_b1       = 0;
    rec_b2       = 0;
    rec_rei      = 0;
    rec_b1_seen  = 0;
    rec_b2_seen  = 0;
    rec_rei_seen = 0;
  endfunction

  // One input window as the DUT sees it
  function automatic void model_window(fzo_rx_word_t w, fzo_frm_sts_t s, bit frame_pulse);
    bit  old_tim;
    int  p;
    byte value;
    int  v;
    int  r;
    bit  in_frame = s.in_frame;
    bit  trigger = w.valid && w.word_idx == WPC - 1 && w.row == 8 && w.col == 2;

    // tim and irq bit 2 follow the record start
    if (trigger) begin
      miss_count = 0;
      begin
        old_tim = tim_state;
        model_start(0);
        if (tim_state != old_tim) begin
          irq_model[2] = 1;
          n_changes[2]++;
        end
      end
    end else if (frame_pulse) begin
      if (miss_count < 3) miss_count++;
      if (miss_count == 3) begin
        old_tim = tim_state;
        model_start(1);
        if (tim_state != old_tim) begin
          irq_model[2] = 1;
          n_changes[2]++;
        end
      end
    end

    if (!in_frame) begin
      b2_clean = 0;
      b2_ready = 0;
    end else if (w.valid && w.row == 0 && w.col == 0 && w.word_idx == 0) begin
      b2_ready = b2_clean;
      b2_clean = 1;
    end
    if (!w.valid) return;

    for (int b = 0; b < 4; b++) begin
      p     = 4 * int'(w.word_idx) + b;
      value = w.data[31-8*b-:8];
      if (w.row == 4 && w.col == 0 && b2_ready && in_frame) begin
        v = popcount8(done_par[p] ^ value);
        n_b2_viol += v;
        rec_b2 += v;
        rec_b2_seen = 1;
        n_b2_cmp++;
        if (v != 0) b2_col_err = 1;
        slot_count[p] = (slot_count[p] + v > 65535) ? 65535 : slot_count[p] + v;
      end
      if (w.row == 0 && w.col == 0) begin
        done_par[p] = run_par[p];
        run_par[p]  = 0;
      end else if (w.row >= 3 || w.col >= 3) begin
        run_par[p] ^= value;
      end
    end
    if (w.row == 4 && w.col == 0 && w.word_idx == WPC - 1) begin
      if (b2_col_err) n_b2_eb++;
      b2_col_err = 0;
    end

    if (w.word_idx == 0 && in_frame) begin
      value = w.data[31:24];
      if (w.row == 0 && w.col == 2) model_j0(value);
      if (w.row == 1 && w.col == 0 && s.b1_valid) begin
        v = popcount8(value ^ s.b1_calc);
        n_b1_viol += v;
        if (v != 0) n_b1_eb++;
        rec_b1 += v;
        rec_b1_seen = 1;
      end
      if (w.row == 4 && w.col == 1) k1_hold = value;
      if (w.row == 4 && w.col == 2) model_k2(value);
      if (w.row == 8 && w.col == 0) model_s1(value);
    end
    if (in_frame && w.row == 8 && w.col == 1 && w.word_idx == M1_SLOT / 4) begin
      r = rei_decode(w.data[31-8*(M0_SLOT%4)-:8], w.data[31-8*(M1_SLOT%4)-:8]);
      n_rei += r;
      if (r != 0) n_rei_eb++;
      rec_rei += r;
      rec_rei_seen = 1;
    end

    if (cfg_glob.dcc_en && w.word_idx == 0 && w.col <= 2) begin
      value = w.data[31:24];
      if (w.row == 2) dcc_queue.push_back('{at: cyc + 2, index: 4'(w.col), data: value});
      if (w.row >= 5 && w.row <= 7) begin
        dcc_queue.push_back('{at: cyc + 2, index: 4'(3 + 3 * (w.row - 5) + w.col), data: value});
      end
      if (w.row == 1 && w.col != 0)
        ow_queue.push_back('{at: cyc + 2, index: 4'(w.col - 1), data: value});
      if (w.row == 8 && w.col == 2) ow_queue.push_back('{at: cyc + 2, index: 4'd2, data: value});
    end
  endfunction

  // ===========================================================================
  // Output checks, every cycle
  // ===========================================================================

  function automatic void check_outputs();
    if (!rst_n) begin
      if (event_out.valid || dcc_out.strobe || ow_out.strobe || aps_out.valid || word_out.valid) begin
        fail("output active during reset");
      end
      return;
    end
    if (alive > LATENCY + 1 && word_out !== word_hist[(cyc-LATENCY)%HIST]) begin
      fail("stream word not passed through with 4 cycles of delay");
    end
    if (event_queue.size() > 0 && event_queue[0].at < cyc) fail("expected record missing");
    if (event_out.valid) begin
      if (event_queue.size() == 0 || event_queue[0].at != cyc) fail("unexpected record");
      if (event_out !== event_queue[0].rec) begin
        $display("got      %p", event_out);
        $display("expected %p", event_queue[0].rec);
        fail("record content");
      end
      void'(event_queue.pop_front());
      n_records++;
    end else if (event_queue.size() > 0 && event_queue[0].at == cyc) begin
      fail("record not sent");
    end
    if (dcc_queue.size() > 0 && dcc_queue[0].at < cyc) fail("expected DCC byte missing");
    if (dcc_out.strobe) begin
      if (dcc_queue.size() == 0 || dcc_queue[0].at != cyc) fail("unexpected DCC strobe");
      if (dcc_out.index != dcc_queue[0].index || dcc_out.data != dcc_queue[0].data) begin
        fail($sformatf(
             "DCC byte index %0d data %02h, expected %0d %02h",
             dcc_out.index,
             dcc_out.data,
             dcc_queue[0].index,
             dcc_queue[0].data
             ));
      end
      void'(dcc_queue.pop_front());
      n_dcc++;
    end
    if (ow_queue.size() > 0 && ow_queue[0].at < cyc) fail("expected order-wire byte missing");
    if (ow_out.strobe) begin
      if (ow_queue.size() == 0 || ow_queue[0].at != cyc) fail("unexpected order-wire strobe");
      if (ow_out.index != ow_queue[0].index || ow_out.data != ow_queue[0].data) begin
        fail("order-wire byte");
      end
      void'(ow_queue.pop_front());
      n_ow++;
    end
    if (cyc == aps_at) begin
      if (aps_out !== aps_expect) begin
        $display("aps got %p expected %p", aps_out, aps_expect);
        fail("APS port");
      end
      if (aps_out.valid) n_aps_pulses++;
    end else if (aps_out.valid) begin
      fail("APS valid pulse outside its cycle");
    end
  endfunction

  // ===========================================================================
  // Stimulus queue and engine
  // ===========================================================================

  typedef enum int {
    ITEM_WORD,
    ITEM_HOST,
    ITEM_RESET
  } item_kind_e;

  typedef struct {
    item_kind_e    kind;
    fzo_rx_word_t  word;
    bit            b2_fix;
    logic [31:0]   b2_mask;
    fzo_frm_sts_t  sts;
    fzo_cfg_glob_t cg;
    bit            pulse;
    bit            write;
    int            addr;
    logic [31:0]   wdata;
    bit            check;
    logic [31:0]   expect_data;
    bit            expect_err;
  } item_t;

  item_t         items            [$];
  fzo_frm_sts_t  sts_gen;
  fzo_cfg_glob_t cg_gen;
  bit            host_busy;
  item_t         host_item;
  int            host_wait;
  int            reset_left;
  bit            reset_host_first;

  function automatic item_t new_item(item_kind_e kind);
    item_t it;
    it.kind        = kind;
    it.word        = '0;
    it.b2_fix      = 0;
    it.b2_mask     = '0;
    it.pulse       = 0;
    it.write       = 0;
    it.addr        = 0;
    it.wdata       = '0;
    it.check       = 0;
    it.expect_data = '0;
    it.expect_err  = 0;
    it.sts         = sts_gen;
    it.cg          = cg_gen;
    return it;
  endfunction

  function automatic void push_idle(int count);
    for (int i = 0; i < count; i++) items.push_back(new_item(ITEM_WORD));
  endfunction

  function automatic void push_pulse();
    item_t it = new_item(ITEM_WORD);
    it.pulse = 1;
    items.push_back(it);
  endfunction

  function automatic void host_op(bit write, int addr, logic [31:0] wdata, bit check,
                                  logic [31:0] expect_data, bit expect_err);
    item_t it = new_item(ITEM_HOST);
    it.write       = write;
    it.addr        = addr;
    it.wdata       = wdata;
    it.check       = check;
    it.expect_data = expect_data;
    it.expect_err  = expect_err;
    items.push_back(it);
  endfunction

  function automatic void host_write(int addr, logic [31:0] wdata);
    host_op(1, addr, wdata, 0, '0, 0);
  endfunction

  function automatic void host_expect(int addr, logic [31:0] value);
    host_op(0, addr, '0, 1, value, 0);
  endfunction

  // A write takes effect in the cycle of its ack, so the mirror follows then
  function automatic void host_done(item_t it);
    if (win_rsp.err != it.expect_err) begin
      fail($sformatf("window %05h answered err=%0d", it.addr, win_rsp.err));
    end
    if (it.write && !win_rsp.err) begin
      if (it.addr == 'h000) cfg_reg = it.wdata & 32'h7F;
      if (it.addr >= 'h1100 && it.addr < 'h1140) exp_bytes[it.addr-'h1100] = it.wdata[7:0];
      if (it.addr == 'h004) irq_model &= ~it.wdata[6:0];
    end
    if (!it.write && it.check && win_rsp.rdata !== it.expect_data) begin
      fail($sformatf(
           "register %05h reads %08h, expected %08h", it.addr, win_rsp.rdata, it.expect_data));
    end
    if (!it.write && win_rsp.err && win_rsp.rdata != 0) fail("err read data not zero");
  endfunction

  function automatic void drive_word(fzo_rx_word_t w, bit pulse);
    word_in             = w;
    tick.sys_frame      = pulse;
    word_hist[cyc%HIST] = w;
    if (w.valid && w.fs) frame_no++;
    model_window(w, sts_in, pulse);
  endfunction

  // Every falling edge: check the outputs of this cycle, then drive it
  always @(negedge clk) begin
    check_outputs();
    word_in             = '0;
    tick                = '0;
    word_hist[cyc%HIST] = '0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        model_reset();
        rst_n = 1;
      end
    end
    if (rst_n && host_busy) begin
      if (win_rsp.ack) begin
        if (host_wait != 0) fail("window ack not in the cycle after the request");
        host_done(host_item);
        win_req   = '0;
        host_busy = 0;
      end else begin
        host_wait++;
        if (host_wait > 2) fail("window ack delay exceeds its bound");
      end
      drive_word('0, 0);
    end else if (rst_n && items.size() > 0) begin
      item_t it;
      it       = items.pop_front();
      cfg_glob = it.cg;
      sts_in   = it.sts;
      case (it.kind)
        ITEM_WORD: begin
          fzo_rx_word_t w;
          w = it.word;
          if (it.b2_fix) begin
            for (int b = 0; b < 4; b++) begin
              w.data[31-8*b-:8] = done_par[4*int'(w.word_idx)+b] ^ it.b2_mask[31-8*b-:8];
            end
          end
          drive_word(w, it.pulse);
        end
        ITEM_HOST: begin
          win_req = '{
              req: 1'b1,
              write: it.write,
              addr: WIN_AW'(it.addr),
              wdata: it.wdata,
              wstrb: 4'hF
          };
          host_item = it;
          host_busy = 1;
          host_wait = 0;
          drive_word('0, 0);
        end
        default: begin
          rst_n      = 0;
          win_req    = '0;
          host_busy  = 0;
          reset_left = 3;
        end
      endcase
    end
  end

  task automatic sync();
    push_idle(8);
    wait (items.size() == 0 && !host_busy);
    @(negedge clk);
  endtask

  // ===========================================================================
  // Frame builder
  // ===========================================================================

  // Generator requests
  int     frames_req;
  bit     check_req;
  bit     oof_mode;
  longint reset_at;

  // Overhead of the next frame
  byte    oh_j0;
  byte    oh_k1;
  byte    oh_k2;
  byte    oh_s1;
  byte    oh_m0;
  byte    oh_m1;
  byte    oh_b1_mask;
  byte    b1_calc_cur;
  byte    b2_mask      [STS_NUM];
  longint oof_from;
  longint oof_to;
  longint frame_words;
  int     frames_built;
  bit     mark_random;

  function automatic fzo_rx_word_t build_word(int row, int col, int w);
    int           p;
    byte          value;
    fzo_rx_word_t word;
    word          = '0;
    word.valid    = 1;
    word.fs       = (row == 0 && col == 0 && w == 0);
    word.row      = fzo_row_t'(row);
    word.col      = fzo_col_t'(col);
    word.word_idx = fzo_word_idx_t'(w);
    word.data     = rnd();
    if (mark_random) begin
      logic [255:0] bits;
      for (int i = 0; i < 8; i++) bits[32*i+:32] = rnd();
      word.mark = bits[$bits(word.mark)-1:0];
    end
    for (int b = 0; b < 4; b++) begin
      p     = 4 * w + b;
      value = word.data[31-8*b-:8];
      if (row == 0 && col == 0) value = 8'hF6;
      if (row == 0 && col == 1) value = 8'h28;
      if (p == 0 && col < 3) begin
        if (row == 0 && col == 2) value = oh_j0;
        if (row == 1 && col == 0) value = b1_calc_cur ^ oh_b1_mask;
        if (row == 4 && col == 1) value = oh_k1;
        if (row == 4 && col == 2) value = oh_k2;
        if (row == 8 && col == 0) value = oh_s1;
      end
      if (row == 8 && col == 1 && p == M0_SLOT) value = oh_m0;
      if (row == 8 && col == 1 && p == M1_SLOT) value = oh_m1;
      word.data[31-8*b-:8] = value;
    end
    return word;
  endfunction

  // The B2 bytes are filled in by the engine from the model's parity of the
  // previous frame, with the planned errors.
  function automatic void queue_frame();
    item_t it;
    item_t rd;
    int    idle_pct = sparse ? 0 : 19;
    for (int row = 0; row < 9; row++) begin
      for (int col = 0; col < 90; col++) begin
        if (sparse && col >= 3) continue;
        for (int w = 0; w < WPC; w++) begin
          it = new_item(ITEM_WORD);
          if (row == 0 && col == 0 && w == 0) begin
            sts_gen.b1_calc  = b1_calc_cur;
            sts_gen.b1_valid = (frames_built > 0);
          end
          sts_gen.in_frame = !(frame_words >= oof_from && frame_words < oof_to);
          sts_gen.oof      = !sts_gen.in_frame;
          it.sts           = sts_gen;
          it.word          = build_word(row, col, w);
          if (row == 4 && col == 0) begin
            it.b2_fix = 1;
            for (int b = 0; b < 4; b++) it.b2_mask[31-8*b-:8] = b2_mask[4*w+b];
          end
          if (frame_words == reset_at) begin
            rd       = new_item(ITEM_HOST);
            rd.check = 1;
            items.push_back(new_item(ITEM_RESET));
            items.push_back(rd);
          end
          items.push_back(it);
          frame_words++;
          if (rnd() % 100 < idle_pct) push_idle(1);
        end
      end
    end
    frames_built++;
  endfunction

  // ===========================================================================
  // Stimulus plans
  // ===========================================================================

  byte j0_msg_a [64];
  byte j0_msg_b [64];
  byte j0_stream[ $];
  byte k2_plan  [ $];
  byte k1_plan  [ $];
  byte s1_plan  [ $];

  function automatic void make_msg16(ref byte msg[64], input int salt);
    byte m[16];
    m[0] = 8'h80;
    for (int i = 1; i < 16; i++) m[i] = byte'(8'h20 + ((i * 7 + salt) % 90));
    m[0] = 8'h80 | crc7_div(m);
    for (int i = 0; i < 64; i++) msg[i] = (i < 16) ? m[i] : 8'h00;
  endfunction

  function automatic void make_msg64(ref byte msg[64], input int salt);
    for (int i = 0; i < 62; i++) msg[i] = byte'(8'h20 + ((i * 5 + salt) % 90));
    msg[62] = CHAR_CR;
    msg[63] = CHAR_LF;
  endfunction

  function automatic void push_msg(ref byte msg[64], input int len, input int copies);
    for (int c = 0; c < copies; c++) for (int i = 0; i < len; i++) j0_stream.push_back(msg[i]);
  endfunction

  function automatic void plan_frame();
    for (int p = 0; p < STS_NUM; p++) begin
      b2_mask[p] = 0;
      if (b2_err_rate != 0 && rnd() % 1000 < b2_err_rate) b2_mask[p] = byte'(rnd());
    end
    oh_b1_mask = 0;
    if (b1_err_rate != 0 && rnd() % 1000 < b1_err_rate) oh_b1_mask = byte'(rnd());
    b1_calc_cur = byte'(rnd());
    if (j0_stream.size() > 0) oh_j0 = j0_stream.pop_front();
    if (k1_plan.size() > 0) oh_k1 = k1_plan.pop_front();
    if (k2_plan.size() > 0) oh_k2 = k2_plan.pop_front();
    if (s1_plan.size() > 0) oh_s1 = s1_plan.pop_front();
    case (rnd() % 8)
      0: begin
        oh_m0 = 8'h06;
        oh_m1 = 8'h00;
      end
      1: begin
        oh_m0 = 8'h06;
        oh_m1 = 8'h01;
      end
      2: begin
        oh_m0 = 8'hFF;
        oh_m1 = 8'hFF;
      end
      3: begin
        oh_m0 = 8'h00;
        oh_m1 = 8'hFF;
      end
      default: begin
        oh_m0 = byte'(rnd() % 8);
        oh_m1 = byte'(rnd());
      end
    endcase
    oof_from = -1;
    oof_to   = -1;
  endfunction

  // Random run lengths around every persistence count
  function automatic void push_runs(ref byte plan[$], input byte values[$], input int count,
                                    input int max_run);
    byte v;
    int  n;
    while (plan.size() < count) begin
      v = values[rnd()%values.size()];
      n = rand_range(1, max_run);
      for (int i = 0; i < n; i++) plan.push_back(v);
    end
  endfunction

  // ===========================================================================
  // Register checks against the model
  // ===========================================================================

  function automatic void check_registers();
    host_expect('h010, 32'(n_b1_viol));
    host_expect('h011, 32'(n_b1_eb));
    host_expect('h012, 32'(n_b2_viol));
    host_expect('h013, 32'(n_b2_eb));
    host_expect('h014, 32'(n_rei));
    host_expect('h015, 32'(n_rei_eb));
    host_expect('h016, 32'(n_j0_crc));
    for (int p = 0; p < STS_NUM; p++) host_expect('h1000 + p, 32'(slot_count[p]));
    host_expect('h001, {
                16'd0,
                j0_acc[0],
                fop_mode,
                fop_code,
                fop_incons,
                j0_valid,
                fop_state,
                tim_state,
                rdi_state,
                ais_state
                });
    host_expect('h002, {15'd0, fop_state, k2_acc, k1_acc});
    host_expect('h003, {19'd0, s1_valid, 4'(ql_decode(s1_acc, cg_gen.sdh)), s1_acc});
    for (int i = 0; i < 64; i++) host_expect('h1140 + i, {24'd0, j0_acc[i]});
    host_expect('h004, 32'(irq_model));
    host_expect('h000, cfg_reg);
  endfunction

  // Frames and register checks are built in one process only, so their
  // code is not copied into every caller.

  always @(negedge clk) begin
    if (check_req && items.size() == 0 && !host_busy) begin
      check_registers();
      check_req = 0;
    end else if (frames_req > 0 && items.size() < 4 * WPC * 90) begin
      plan_frame();
      if (oof_mode && frames_built % 2 == 1) begin
        oof_from = frame_words + longint'(rnd() % (9 * 90 * WPC));
        oof_to   = oof_from + 1 + longint'(rnd() % (9 * 90 * WPC / 4));
      end
      queue_frame();
      frames_req--;
    end
  end

  task automatic run_frames(int count);
    frames_req = count;
    wait (frames_req == 0);
    sync();
  endtask

  task automatic checkpoint();
    sync();
    check_req = 1;
    wait (!check_req);
    sync();
  endtask

  `include "tb_soh_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("frames=%d", frames)) frames = 8;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    sparse    = $test$plusargs("sparse");
    rnd_state = 32'h9E37_79B9 ^ (32'(seed) * 32'h0101_0101);
    if (rnd_state == 0) rnd_state = 1;
    budget           = longint'(frames + 20) * STS_NUM * 300 + 400000;
    cyc              = 0;
    alive            = 0;
    frame_no         = 0;
    frames_built     = 0;
    frame_words      = 0;
    mark_random      = 1;
    b2_err_rate      = 0;
    b1_err_rate      = 0;
    host_busy        = 0;
    reset_left       = 0;
    frames_req       = 0;
    check_req        = 0;
    oof_mode         = 0;
    reset_at         = -1;
    cfg_glob         = '0;
    cg_gen           = '0;
    tick             = '0;
    word_in          = '0;
    sts_in           = '0;
    sts_gen          = '0;
    sts_gen.in_frame = 1;
    sts_in.in_frame  = 1;
    win_req          = '0;
    oh_j0            = 0;
    oh_k1            = 0;
    oh_k2            = 0;
    oh_s1            = 0;
    model_reset();
    foreach (word_hist[i]) word_hist[i] = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    run_test();
    sync();
    if (event_queue.size() != 0 || dcc_queue.size() != 0 || ow_queue.size() != 0) begin
      fail("expected outputs still pending at the end");
    end
    $display("FIGURE soh_records %0d", n_records);
    $display("FIGURE soh_changes_ais_rdi_tim_fop_k_s1_j0 %0d %0d %0d %0d %0d %0d %0d", n_changes[0],
             n_changes[1], n_changes[2], n_changes[3], n_changes[4], n_changes[5], n_changes[6]);
    $display("FIGURE soh_b1_b2_rei_crc %0d %0d %0d %0d", n_b1_viol, n_b2_viol, n_rei, n_j0_crc);
    $display("FIGURE soh_b2_comparisons %0d", n_b2_cmp);
    $display("FIGURE soh_frames %0d", frame_no);
    $display("FIGURE soh_latency_cycles %0d", LATENCY);
    $display("TEST PASSED");
    $finish;
  end

endmodule
