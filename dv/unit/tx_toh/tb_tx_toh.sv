// =============================================================================
// tb_tx_toh.sv : transport overhead stage testbench with receive loopback
// =============================================================================

module tb_tx_toh #(
    parameter int unsigned STS_NUM = 48,
    parameter bit          DCC_EN  = 1'b1
);

  import fzo_pkg::*;

  localparam int unsigned WPC = STS_NUM / LANE_NUM;
  localparam int unsigned M1_SLOT = 2 * STS_NUM / 3 + 2;
  localparam int unsigned M0_SLOT = 2 * STS_NUM / 3 + 1;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned SEQ_LEN = 127;
  localparam int unsigned TX_WIN = 0;
  localparam int unsigned RX_WIN = 1;

  // TX-TOH register offsets
  localparam int unsigned T_CFG = 'h000;
  localparam int unsigned T_APS = 'h001;
  localparam int unsigned T_S1 = 'h002;
  localparam int unsigned T_STATUS = 'h003;
  localparam int unsigned T_J0 = 'h1000;

  // Receive section monitor register offsets
  localparam int unsigned R_CFG = 'h000;
  localparam int unsigned R_STATUS = 'h001;
  localparam int unsigned R_APS = 'h002;
  localparam int unsigned R_SYNC = 'h003;
  localparam int unsigned R_J0_ACC = 'h1140;

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n;
  fzo_cfg_glob_t              cfg_glob;
  fzo_tick_t                  tick;

  logic                       es_tx_req;
  logic                       es_tx_fs_req;
  fzo_tx_word_t               word_in;
  fzo_data_t                  line_data;
  logic                       line_valid;
  logic          [REIL_W-1:0] rei_in;
  logic                       rdi_in;
  logic                       take;
  logic          [REIL_W-1:0] rei_max;
  fzo_aps_t                   tx_aps;
  logic                       dcc_req;
  logic          [       3:0] dcc_index;
  fzo_byte_t                  dcc_data;
  logic                       ow_req;
  logic          [       1:0] ow_index;
  fzo_byte_t                  ow_data;
  fzo_win_req_t               tx_win_req;
  fzo_win_rsp_t               tx_win_rsp;
  logic                       tx_init_busy;
  logic                       tx_irq;

  always #1 clk = ~clk;

  fzo_tx_toh #(
      .STS_NUM(STS_NUM),
      .DCC_EN (DCC_EN)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_glob_i            (cfg_glob),
      .tick_i                (tick),
      .es_tx_req_i           (es_tx_req),
      .es_tx_fs_req_i        (es_tx_fs_req),
      .hpoh_toh_word_i       (word_in),
      .line_tx_data_o        (line_data),
      .line_tx_valid_o       (line_valid),
      .dcpm_tx_line_rei_i    (rei_in),
      .dcpm_tx_line_rdi_i    (rdi_in),
      .tx_dcpm_line_take_o   (take),
      .tx_dcpm_line_rei_max_o(rei_max),
      .tx_soh_aps_o          (tx_aps),
      .dcc_add_req_o         (dcc_req),
      .dcc_add_index_o       (dcc_index),
      .dcc_add_data_i        (dcc_data),
      .ow_add_req_o          (ow_req),
      .ow_add_index_o        (ow_index),
      .ow_add_data_i         (ow_data),
      .win_req_i             (tx_win_req),
      .win_rsp_o             (tx_win_rsp),
      .init_busy_o           (tx_init_busy),
      .irq_o                 (tx_irq)
  );

  fzo_rx_word_t frm_word;
  fzo_frm_sts_t frm_sts;
  fzo_win_req_t frm_win_req;
  fzo_win_rsp_t frm_win_rsp;
  logic         frm_init_busy;
  logic         frm_irq;
  fzo_rx_word_t soh_word;
  fzo_event_t   soh_event;
  fzo_aps_t     soh_aps;
  fzo_oh_byte_t soh_dcc;
  fzo_oh_byte_t soh_ow;
  fzo_win_req_t rx_win_req;
  fzo_win_rsp_t rx_win_rsp;
  logic         soh_init_busy;
  logic         soh_irq;

  fzo_rx_frm #(
      .STS_NUM(STS_NUM)
  ) u_frm (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_glob_i     (cfg_glob),
      .tick_i         (tick),
      .line_rx_data_i (line_data),
      .line_rx_valid_i(line_valid),
      .line_rx_los_i  (1'b0),
      .frm_soh_word_o (frm_word),
      .frm_soh_sts_o  (frm_sts),
      .win_req_i      (frm_win_req),
      .win_rsp_o      (frm_win_rsp),
      .init_busy_o    (frm_init_busy),
      .irq_o          (frm_irq)
  );

  fzo_rx_soh #(
      .STS_NUM(STS_NUM)
  ) u_soh (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_glob_i      (cfg_glob),
      .tick_i          (tick),
      .frm_soh_word_i  (frm_word),
      .frm_soh_sts_i   (frm_sts),
      .tx_soh_aps_i    (tx_aps),
      .soh_hpi_word_o  (soh_word),
      .soh_dcpm_event_o(soh_event),
      .soh_aps_o       (soh_aps),
      .soh_dcc_drop_o  (soh_dcc),
      .soh_ow_drop_o   (soh_ow),
      .win_req_i       (rx_win_req),
      .win_rsp_o       (rx_win_rsp),
      .init_busy_o     (soh_init_busy),
      .irq_o           (soh_irq)
  );

  assign frm_win_req = '0;
  assign tick        = '0;

  // ===========================================================================
  // Run state and failure report
  // ===========================================================================

  int unsigned        cyc;
  int unsigned        cur;
  int unsigned        frame_no;
  int unsigned        errors;
  int unsigned        seed;
  int unsigned        lead;
  string              test_name;
  logic        [31:0] rnd_state;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: %s (cycle %0d, frame %0d)", msg, cyc, frame_no);
    $fatal(1, "TEST FAILED: %s", msg);
  endfunction

  function automatic logic [31:0] rnd();
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 17);
    rnd_state = rnd_state ^ (rnd_state << 5);
    return rnd_state;
  endfunction

  // ===========================================================================
  // Reference model from the specification
  // ===========================================================================

  // Configuration as written by the testbench
  typedef struct {
    bit        scr_off;
    bit        ais;
    bit        rdi;
    bit        m0m1;
    int        j0_mode;
    fzo_byte_t z0;
    fzo_byte_t k1;
    fzo_byte_t k2;
    fzo_byte_t s1;
  } cfg_model_t;

  cfg_model_t m_cfg;
  fzo_byte_t  m_trace     [     64];
  int         m_j0_index;
  bit         m_ais_frame;
  int         m_rdi_count;
  bit         m_rdi_sent;
  fzo_byte_t  m_k1_sent;
  fzo_byte_t  m_k2;
  int         m_rei;
  fzo_byte_t  m_b1;
  fzo_byte_t  m_b1_acc;
  fzo_byte_t  m_b2_run    [STS_MAX];
  fzo_byte_t  m_b2_fin    [STS_MAX];
  int         m_seq_pos;
  bit         m_seq       [SEQ_LEN];
  fzo_byte_t  m_dcc       [     12];
  fzo_byte_t  m_ow        [      3];
  bit         m_dcc_on;
  bit         m_pos_known;
  int         m_raw_mode;

  // Results of the model, due at the cycle given
  typedef struct {
    int unsigned due;
    fzo_data_t   data;
  } out_item_t;

  out_item_t   exp_out         [$];
  int unsigned exp_take_cyc;
  int unsigned exp_aps_cyc;
  fzo_byte_t   exp_aps_k1;
  fzo_byte_t   exp_aps_k2;
  int          rei_sent_total;
  int          rei_sent_frames;

  // x^7 + x^6 + 1 sequence from the all-ones state, as one period of bits
  function automatic void build_sequence();
    bit        [6:0] s;
    fzo_byte_t       first;
    s = 7'h7F;
    for (int i = 0; i < SEQ_LEN; i++) begin
      m_seq[i] = s[6];
      s        = {s[5:0], s[6] ^ s[5]};
    end
    for (int i = 0; i < 8; i++) first[7-i] = m_seq[i];
    if (first != 8'hFE) fail($sformatf("scrambler sequence starts with %02h", first));
  endfunction

  // CRC-7 by polynomial long division of M(x) * x^7 by x^7 + x^3 + 1
  function automatic logic [6:0] crc7_model(fzo_byte_t msg[16]);
    bit poly[  8] = '{1, 0, 0, 0, 1, 0, 0, 1};
    bit bits[135];
    for (int i = 0; i < 16; i++) begin
      for (int k = 0; k < 8; k++) bits[8*i+k] = msg[i][7-k];
    end
    for (int i = 128; i < 135; i++) bits[i] = 0;
    for (int i = 0; i < 128; i++) begin
      if (bits[i]) begin
        for (int k = 0; k < 8; k++) bits[i+k] ^= poly[k];
      end
    end
    crc7_model = '0;
    for (int k = 0; k < 7; k++) crc7_model[6-k] = bits[128+k];
  endfunction

  function automatic fzo_byte_t model_j0_byte(int index);
    fzo_byte_t msg[16];
    case (m_cfg.j0_mode)
      1: begin
        msg[0] = 8'h80;
        for (int i = 1; i < 16; i++) msg[i] = {1'b0, m_trace[i][6:0]};
        if (index == 0) return {1'b1, crc7_model(msg)};
        return msg[index];
      end
      2:       return m_trace[index];
      default: return m_trace[0];
    endcase
  endfunction

  function automatic int j0_len();
    return (m_cfg.j0_mode == 1) ? 16 : (m_cfg.j0_mode == 2) ? 64 : 1;
  endfunction

  function automatic void model_reset();
    m_cfg = '{default: 0};
    foreach (m_trace[i]) m_trace[i] = '0;
    m_j0_index  = 0;
    m_ais_frame = 0;
    m_rdi_count = 0;
    m_rdi_sent  = 0;
    m_k1_sent   = '0;
    m_k2        = '0;
    m_rei       = 0;
    m_b1        = '0;
    m_b1_acc    = '0;
    foreach (m_b2_run[i]) m_b2_run[i] = '0;
    foreach (m_b2_fin[i]) m_b2_fin[i] = '0;
    m_seq_pos = 0;
    foreach (m_dcc[i]) m_dcc[i] = 8'hFF;
    foreach (m_ow[i]) m_ow[i] = 8'hFF;
    m_pos_known = 1'b0;
    m_raw_mode  = 0;
    exp_out.delete();
  endfunction

  function automatic int rei_limit();
    return (m_cfg.m0m1 && STS_NUM == 192) ? 1536 : 255;
  endfunction

  // One input word through the model. rei and rdi are the values driven in
  // the same cycle.
  function automatic void model_word(int row, int col, int word, fzo_data_t data, int rei, bit rdi);
    fzo_data_t out;
    bit        scrambled;
    for (int l = 0; l < 4; l++) begin
      int        slot;
      fzo_byte_t b;
      fzo_byte_t o;
      bit        first;
      slot  = 4 * word + l;
      first = (slot == 0);
      b     = data[31-8*l-:8];
      o     = 8'h00;
      if (col >= 3 || row == 3) begin
        o = b;
      end else begin
        case (row)
          0:
          o = (col == 0) ?
              8'hF6 : (col == 1) ? 8'h28 : first ? model_j0_byte(m_j0_index) : m_cfg.z0;
          1: begin
            if (first) o = (col == 0) ? m_b1 : (m_dcc_on ? m_ow[col-1] : 8'hFF);
          end
          2: if (first) o = m_dcc_on ? m_dcc[col] : 8'hFF;
          4: begin
            if (col == 0) o = m_b2_fin[slot];
            else if (first) o = (col == 1) ? m_cfg.k1 : m_k2;
          end
          5, 6, 7: if (first) o = m_dcc_on ? m_dcc[3+3*(row-5)+col] : 8'hFF;
          8: begin
            if (col == 0 && first) o = m_cfg.s1;
            if (col == 1 && slot == M1_SLOT) o = rei[7:0];
            if (col == 1 && slot == M0_SLOT && m_cfg.m0m1 && STS_NUM == 192) o = 8'(rei >> 8);
            if (col == 2 && first) o = m_dcc_on ? m_ow[2] : 8'hFF;
          end
          default: o = b;
        endcase
      end
      if (m_ais_frame && !(row <= 2 && col < 3)) o = 8'hFF;
      out[31-8*l-:8] = o;
    end

    // B2 of every slot of the word
    for (int l = 0; l < 4; l++) begin
      int slot;
      slot = 4 * word + l;
      if (row == 0 && col == 0) begin
        m_b2_fin[slot] = m_b2_run[slot];
        m_b2_run[slot] = '0;
      end else if (!(row <= 2 && col < 3)) begin
        m_b2_run[slot] ^= out[31-8*l-:8];
      end
    end

    // Scrambling by position in the sequence
    if (row == 0 && col == 3 && word == 0) m_seq_pos = 0;
    scrambled = !(row == 0 && col < 3) && !m_cfg.scr_off;
    for (int k = 0; k < 32; k++) begin
      if (scrambled) out[31-k] ^= m_seq[(m_seq_pos+k)%SEQ_LEN];
    end
    m_seq_pos = (m_seq_pos + 32) % SEQ_LEN;

    // B1 over the line word
    if (row == 0 && col == 0 && word == 0) begin
      m_b1     = m_b1_acc;
      m_b1_acc = '0;
    end
    m_b1_acc ^= out[31:24] ^ out[23:16] ^ out[15:8] ^ out[7:0];

    exp_out.push_back('{due: cur + LATENCY, data: out});
  endfunction

  // Frame decisions taken when the word is on the input, ahead of the bytes
  function automatic void model_decide(int row, int col, int word, int rei_in_now, bit rdi_in_now,
                                       output int rei);
    rei = m_rei;
    if (row == 0 && col == 0 && word == 0) m_ais_frame = m_cfg.ais;
    if (row == 4 && col == 2 && word == 0) begin
      bit req;
      bit send;
      int min_frames;
      min_frames  = cfg_glob.sdh ? 1 : 20;
      req         = rdi_in_now || m_cfg.rdi;
      send        = req || (m_rdi_count != 0 && m_rdi_count < min_frames);
      m_rdi_count = send ? ((m_rdi_count == 20) ? 20 : m_rdi_count + 1) : 0;
      m_rdi_sent  = send;
      m_k2        = {m_cfg.k2[7:3], send ? 3'b110 : m_cfg.k2[2:0]};
      m_k1_sent   = m_ais_frame ? 8'hFF : m_cfg.k1;
      exp_aps_cyc = cur + 2;
      exp_aps_k1  = m_k1_sent;
      exp_aps_k2  = m_ais_frame ? 8'hFF : m_k2;
    end
    if (row == 8 && col == 1 && word == M1_SLOT / 4) begin
      m_rei        = (rei_in_now > rei_limit()) ? rei_limit() : rei_in_now;
      rei          = m_rei;
      exp_take_cyc = cur;
      if (!m_ais_frame) begin
        rei_sent_total += m_rei;
        rei_sent_frames++;
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus: request timing, stream, add sources, correlator
  // ===========================================================================

  typedef struct {
    int row;
    int col;
    int word;
  } pos_t;

  bit          hold;
  bit          stream_on;
  int unsigned valid_acc;
  pos_t        req_pos;
  pos_t        word_at       [int unsigned];
  fzo_byte_t   dcc_at        [int unsigned];
  fzo_byte_t   ow_at         [int unsigned];
  fzo_byte_t   dcc_sent      [int unsigned];
  int unsigned exp_dcc_cyc;
  int          exp_dcc_index;
  int unsigned exp_ow_cyc;
  int          exp_ow_index;
  int          rei_pending;
  int          rei_rate;
  int          rdi_level;
  int          rx_rei_total;
  int          rx_rei_frames;

  function automatic void pos_next(ref pos_t p);
    p.word++;
    if (p.word == WPC) begin
      p.word = 0;
      p.col++;
      if (p.col == COL_NUM) begin
        p.col = 0;
        p.row = (p.row == ROW_NUM - 1) ? 0 : p.row + 1;
      end
    end
  endfunction

  function automatic void expect_add_request(pos_t p);
    if (p.row == 0 && p.col == 0 && p.word == 0) m_pos_known = 1'b1;
    if (!m_dcc_on || !m_pos_known || p.word != 0 || p.col >= 3) return;
    case (p.row)
      1:
      if (p.col > 0) begin
        exp_ow_cyc   = cur;
        exp_ow_index = p.col - 1;
      end
      2: begin
        exp_dcc_cyc   = cur;
        exp_dcc_index = p.col;
      end
      5, 6, 7: begin
        exp_dcc_cyc   = cur;
        exp_dcc_index = 3 + 3 * (p.row - 5) + p.col;
      end
      8:
      if (p.col == 2) begin
        exp_ow_cyc   = cur;
        exp_ow_index = 2;
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // Cycle numbers: values sampled at an edge belong to cycle cyc, the one
  // that just ended, and values driven at it hold for cycle cyc + 1.
  always @(posedge clk) begin
    int unsigned now;
    int unsigned last;
    now  = cyc + 1;
    last = cyc;
    cur  = now;
    if (!rst_n) begin
      es_tx_req    <= 1'b0;
      es_tx_fs_req <= 1'b0;
      word_in      <= '0;
    end else begin
      // checks of the cycle that ended
      if (take !== (exp_take_cyc == last)) fail($sformatf("take %0b", take));
      if (tx_aps.valid !== (exp_aps_cyc == last)) fail("APS pulse timing");
      if (tx_aps.valid && (tx_aps.k1 !== exp_aps_k1 || tx_aps.k2 !== exp_aps_k2 || tx_aps.fop))
        fail($sformatf(
             "APS %02h %02h, expected %02h %02h", tx_aps.k1, tx_aps.k2, exp_aps_k1, exp_aps_k2));
      if (dcc_req !== (exp_dcc_cyc == last)) fail("DCC request timing");
      if (dcc_req && dcc_index !== 4'(exp_dcc_index)) fail("DCC request index");
      if (ow_req !== (exp_ow_cyc == last)) fail("order-wire request timing");
      if (ow_req && ow_index !== 2'(exp_ow_index)) fail("order-wire request index");
      if (line_valid) begin
        if (exp_out.size() == 0) fail("unexpected line word");
        else begin
          out_item_t item;
          item = exp_out.pop_front();
          if (item.due != last)
            fail($sformatf("line word at %0d, expected at %0d", last, item.due));
          if (line_data !== item.data)
            fail($sformatf("line word %08h, expected %08h", line_data, item.data));
        end
      end else if (exp_out.size() != 0 && exp_out[0].due <= last) begin
        fail("line word missing");
      end
      if (tx_init_busy || tx_irq) fail("init_busy or irq set");

      // add sources answer ADD_LAT cycles after the request
      if (dcc_req) begin
        fzo_byte_t value;
        value                = 8'(rnd());
        dcc_at[last+ADD_LAT] = value;
        m_dcc[dcc_index]     = value;
      end
      if (ow_req) begin
        fzo_byte_t value;
        value               = 8'(rnd());
        ow_at[last+ADD_LAT] = value;
        m_ow[ow_index]      = value;
      end
      dcc_data <= dcc_at.exists(now) ? dcc_at[now] : 8'(rnd());
      ow_data  <= ow_at.exists(now) ? ow_at[now] : 8'(rnd());
      if (dcc_at.exists(now)) dcc_at.delete(now);
      if (ow_at.exists(now)) ow_at.delete(now);

      // correlator: take clears the pending count sampled with it
      if (take) rei_pending = 0;
      if (rei_rate != 0 && (rnd() % 1000) < rei_rate) rei_pending += 1 + rnd() % 8;
      if (rei_pending > 2000) rei_pending = 2000;

      // request timing at 81 words in 100 cycles
      valid_acc += 81;
      if (valid_acc >= 100 && stream_on && !hold) begin
        valid_acc -= 100;
        es_tx_req    <= 1'b1;
        es_tx_fs_req <= (req_pos.row == 0 && req_pos.col == 0 && req_pos.word == 0);
        word_at[now+lead] = req_pos;
        expect_add_request(req_pos);
        pos_next(req_pos);
      end else begin
        if (valid_acc >= 100) valid_acc -= 100;
        es_tx_req    <= 1'b0;
        es_tx_fs_req <= 1'b0;
      end

      // stream word and correlator levels of this cycle
      begin
        int           rei_now;
        bit           rdi_now;
        fzo_tx_word_t w;
        rei_now = rei_pending;
        rdi_now = (rdi_level != 0);
        rei_in <= REIL_W'(rei_now);
        rdi_in <= rdi_now;
        w = '0;
        for (int i = 0; i < $bits(fzo_tx_word_t) / 32 + 1; i++) begin
          w = {w, rnd()};
        end
        if (word_at.exists(now)) begin
          pos_t p;
          int   rei_sent;
          p = word_at[now];
          word_at.delete(now);
          w.valid    = 1'b1;
          w.fs       = (p.row == 0 && p.col == 0 && p.word == 0);
          w.row      = ROW_W'(p.row);
          w.col      = COL_W'(p.col);
          w.word_idx = WORD_W'(p.word);
          if (p.row == 0 && p.col == 0 && p.word == 0) frame_no++;
          model_decide(p.row, p.col, p.word, rei_now, rdi_now, rei_sent);
          if (p.row == 4 && p.col == 2 && p.word == 0 && rdi_level > 0) rdi_level--;
          model_word(p.row, p.col, p.word, w.data, rei_sent, rdi_now);
          if (p.row == 0 && p.col == 2 && p.word == 0) m_j0_index = (m_j0_index + 1) % j0_len();
        end else begin
          w.valid = 1'b0;
        end
        word_in <= w;
      end
    end
  end

  // ===========================================================================
  // Loopback checks on the receive side
  // ===========================================================================

  bit          rx_check;
  bit          rx_b2_check;
  int unsigned rx_good_frames;
  int unsigned rx_records;

  always @(posedge clk) begin
    if (rst_n && soh_event.valid) begin
      if (soh_event.layer == LAYER_RS) begin
        rx_records++;
        if (soh_event.defect[DEF_RS_OOF] || soh_event.defect[DEF_RS_LOF]) rx_good_frames = 0;
        else rx_good_frames++;
        if (rx_check) begin
          if (soh_event.defect[DEF_RS_OOF] || soh_event.defect[DEF_RS_LOF] ||
              soh_event.defect[DEF_RS_LOS])
            fail("receive loopback out of frame");
          if (!soh_event.bip_valid) fail("receive loopback made no B1 comparison");
          if (soh_event.bip_err != 0)
            fail($sformatf("receive loopback B1 violations %0d", soh_event.bip_err));
        end
      end else if (soh_event.layer == LAYER_MS) begin
        if (rx_check && rx_b2_check) begin
          if (!soh_event.bip_valid) fail("receive loopback made no B2 comparison");
          if (soh_event.bip_err != 0)
            fail($sformatf("receive loopback B2 violations %0d", soh_event.bip_err));
        end
        if (soh_event.rei_valid) begin
          rx_rei_total += int'(soh_event.rei);
          rx_rei_frames++;
        end
      end
    end
  end

  // ===========================================================================
  // Host access
  // ===========================================================================

  task automatic host_op(int unsigned unit, bit write, int unsigned addr, fzo_data_t wdata,
                         output fzo_data_t rdata, output bit err);
    fzo_win_req_t req;
    req = '{req: 1'b1, write: write, addr: WIN_AW'(addr), wdata: wdata, wstrb: 4'hF};
    if (unit == TX_WIN) tx_win_req <= req;
    else rx_win_req <= req;
    forever begin
      @(posedge clk);
      if (unit == TX_WIN && tx_win_rsp.ack) begin
        rdata = tx_win_rsp.rdata;
        err   = tx_win_rsp.err;
        break;
      end
      if (unit == RX_WIN && rx_win_rsp.ack) begin
        rdata = rx_win_rsp.rdata;
        err   = rx_win_rsp.err;
        break;
      end
    end
    tx_win_req <= '0;
    rx_win_req <= '0;
    @(posedge clk);
  endtask

  task automatic write_reg(int unsigned unit, int unsigned addr, fzo_data_t value);
    fzo_data_t rdata;
    bit        err;
    host_op(unit, 1'b1, addr, value, rdata, err);
    if (err) fail($sformatf("write of %0h answered with an error", addr));
  endtask

  task automatic read_reg(int unsigned unit, int unsigned addr, output fzo_data_t value);
    bit err;
    host_op(unit, 1'b0, addr, '0, value, err);
    if (err) fail($sformatf("read of %0h answered with an error", addr));
  endtask

  task automatic expect_reg(int unsigned unit, int unsigned addr, fzo_data_t mask,
                            fzo_data_t value);
    fzo_data_t rdata;
    read_reg(unit, addr, rdata);
    if ((rdata & mask) !== (value & mask))
      fail($sformatf("register %0h of unit %0d reads %08h, expected %08h", addr, unit, rdata, value
           ));
  endtask

  // Stops the request timing and waits until every word has left both
  // directions, so a configuration change meets no word in flight.
  task automatic pause();
    hold = 1'b1;
    repeat (lead + 40) @(posedge clk);
  endtask

  task automatic resume();
    hold = 1'b0;
  endtask

  function automatic fzo_data_t cfg_word();
    return {
      16'd0, m_cfg.z0, 2'd0, 2'(m_cfg.j0_mode), m_cfg.m0m1, m_cfg.rdi, m_cfg.ais, m_cfg.scr_off
    };
  endfunction

  task automatic apply_cfg(cfg_model_t value);
    pause();
    m_cfg = value;
    if (m_cfg.j0_mode == 3) m_cfg.j0_mode = 0;
    write_reg(
        TX_WIN, T_CFG, {
        16'd0, value.z0, 2'd0, 2'(value.j0_mode), value.m0m1, value.rdi, value.ais, value.scr_off});
    write_reg(TX_WIN, T_APS, {16'd0, value.k2, value.k1});
    write_reg(TX_WIN, T_S1, {24'd0, value.s1});
    if (value.j0_mode != m_raw_mode) m_j0_index = 0;
    m_raw_mode = value.j0_mode;
    resume();
  endtask

  task automatic write_trace(fzo_byte_t trace[64]);
    pause();
    for (int i = 0; i < 64; i++) begin
      write_reg(TX_WIN, T_J0 + i, {24'd0, trace[i]});
      m_trace[i] = trace[i];
    end
    resume();
  endtask

  task automatic run_frames(int n);
    int unsigned target;
    target = frame_no + n;
    while (frame_no < target) @(posedge clk);
  endtask

  task automatic wait_rx_lock();
    int unsigned limit;
    limit = frame_no + 10;
    while (rx_good_frames < 3) begin
      @(posedge clk);
      if (frame_no > limit) fail("receive loopback never found the frame");
    end
    rx_check = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  function automatic cfg_model_t random_cfg();
    cfg_model_t c;
    c         = '{default: 0};
    c.z0      = 8'(rnd());
    c.k1      = 8'(rnd());
    c.k2      = {5'(rnd()), 3'b000};
    c.s1      = 8'(rnd());
    c.j0_mode = 0;
    return c;
  endfunction

  task automatic random_trace(int mode);
    fzo_byte_t t[64];
    for (int i = 0; i < 64; i++) t[i] = 8'h20 + 8'(rnd() % 90);
    if (mode == 2) begin
      t[62] = 8'h0D;
      t[63] = 8'h0A;
    end
    write_trace(t);
  endtask

  task automatic start_stream();
    stream_on = 1'b1;
    wait_rx_lock();
  endtask

  task automatic test_basic(int frames);
    cfg_model_t c;
    c = random_cfg();
    apply_cfg(c);
    random_trace(0);
    start_stream();
    run_frames(frames);
    expect_reg(TX_WIN, T_CFG, 32'hFFFF_FFFF, cfg_word());
    expect_reg(RX_WIN, R_SYNC, 32'h0000_10FF, {19'd0, 1'b1, 4'd0, c.s1});
    expect_reg(RX_WIN, R_APS, 32'h0000_FFFF, {16'd0, c.k2, c.k1});
    expect_reg(RX_WIN, R_STATUS, 32'h0000_FF03, {16'd0, m_trace[0], 8'd0});
  endtask

  task automatic test_j0(int mode, int messages);
    cfg_model_t c;
    c         = random_cfg();
    c.j0_mode = mode;
    apply_cfg(c);
    write_reg(RX_WIN, R_CFG, 32'(mode));
    random_trace(mode);
    start_stream();
    run_frames(messages * j0_len() + 2);
    pause();
    expect_reg(TX_WIN, T_STATUS, 32'h0000_00FC, {24'd0, 6'(m_j0_index), 2'd0});
    resume();
    // The receiver holds the message it accepted, byte 0 first
    for (int i = 0; i < j0_len(); i++) begin
      expect_reg(RX_WIN, R_J0_ACC + i, 32'hFF, {24'd0, model_j0_byte(i)});
    end
    expect_reg(RX_WIN, R_STATUS, 32'h10, 32'h10);
    // A trace change mid-message is accepted as the new message
    random_trace(mode);
    run_frames(4 * j0_len() + 2);
    for (int i = 0; i < j0_len(); i++) begin
      expect_reg(RX_WIN, R_J0_ACC + i, 32'hFF, {24'd0, model_j0_byte(i)});
    end
  endtask

  task automatic test_rei(bit m0m1, int frames);
    cfg_model_t c;
    c      = random_cfg();
    c.m0m1 = m0m1;
    apply_cfg(c);
    write_reg(RX_WIN, R_CFG, m0m1 ? 32'h4 : 32'h0);
    start_stream();
    run_frames(2);
    if (rei_max !== REIL_W'((m0m1 && STS_NUM == 192) ? 1536 : 255)) fail("rei_max");
    pause();
    rx_rei_total    = 0;
    rx_rei_frames   = 0;
    rei_sent_total  = 0;
    rei_sent_frames = 0;
    resume();
    // every frame, bursts above the field maximum, then quiet
    for (int k = 0; k < frames; k++) begin
      rei_rate = (k % 3 == 0) ? 0 : (k % 3 == 1) ? 30 : 400;
      run_frames(1);
    end
    rei_rate    = 0;
    rei_pending = 0;
    run_frames(3);
    pause();
    if (rx_rei_total != rei_sent_total)
      fail($sformatf("far end counted REI-L %0d, sent %0d", rx_rei_total, rei_sent_total));
    if (rx_rei_frames != rei_sent_frames)
      fail($sformatf("far end decoded %0d M1 bytes, sent %0d", rx_rei_frames, rei_sent_frames));
    if (rei_sent_total == 0) fail("no REI-L sent");
    resume();
    expect_reg(TX_WIN, T_STATUS, 32'h07FF_0000, 32'h0);
  endtask

  task automatic test_rdi(int frames);
    cfg_model_t c;
    c = random_cfg();
    apply_cfg(c);
    start_stream();
    // single frames, short runs and a long run, from the correlator
    for (int k = 0; k < frames; k++) begin
      if (k % 25 == 0) rdi_level = 1;
      if (k % 25 == 10) rdi_level = 2 + rnd() % 3;
      if (k % 50 == 30) rdi_level = 12;
      run_frames(1);
    end
    // forced RDI-L for ten frames, then released
    c.rdi = 1;
    apply_cfg(c);
    run_frames(10);
    expect_reg(RX_WIN, R_STATUS, 32'h2, 32'h2);
    expect_reg(TX_WIN, T_STATUS, 32'h2, 32'h2);
    c.rdi = 0;
    apply_cfg(c);
    run_frames(cfg_glob.sdh ? 8 : 27);
    expect_reg(RX_WIN, R_STATUS, 32'h2, 32'h0);
    expect_reg(TX_WIN, T_STATUS, 32'h2, 32'h0);
  endtask

  task automatic test_ais();
    cfg_model_t c;
    c = random_cfg();
    apply_cfg(c);
    start_stream();
    run_frames(2);
    c.ais = 1;
    apply_cfg(c);
    rx_b2_check = 1'b0;
    run_frames(8);
    expect_reg(RX_WIN, R_STATUS, 32'h1, 32'h1);
    expect_reg(TX_WIN, T_STATUS, 32'h1, 32'h1);
    rx_b2_check = 1'b1;
    run_frames(2);
    c.ais = 0;
    apply_cfg(c);
    run_frames(8);
    expect_reg(RX_WIN, R_STATUS, 32'h1, 32'h0);
    expect_reg(TX_WIN, T_STATUS, 32'h1, 32'h0);
  endtask

  task automatic test_dcc(int frames);
    cfg_model_t c;
    c = random_cfg();
    apply_cfg(c);
    start_stream();
    for (int k = 0; k < frames; k++) begin
      if (k % 4 == 2) begin
        pause();
        cfg_glob.dcc_en = !cfg_glob.dcc_en;
        m_dcc_on        = DCC_EN && cfg_glob.dcc_en;
        resume();
      end
      run_frames(1);
    end
  endtask

  task automatic test_scr_off();
    cfg_model_t c;
    c = random_cfg();
    apply_cfg(c);
    start_stream();
    run_frames(2);
    // The far end still descrambles its B1 and B2 bytes, so only the model
    // checks the frames sent unscrambled
    rx_check  = 1'b0;
    c.scr_off = 1;
    apply_cfg(c);
    run_frames(4);
    c.scr_off = 0;
    apply_cfg(c);
    run_frames(2);
    rx_check = 1'b1;
    run_frames(3);
  endtask

  task automatic test_reset();
    cfg_model_t c;
    fzo_data_t  value;
    c = random_cfg();
    apply_cfg(c);
    start_stream();
    run_frames(1);
    // core reset in the middle of a frame, traffic continues
    rx_check = 1'b0;
    repeat (3000 + rnd() % 3000) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (line_valid || take || tx_aps.valid || dcc_req || ow_req || tx_win_rsp.ack)
        fail("output active in reset");
    end
    model_reset();
    m_dcc_on     = DCC_EN && cfg_glob.dcc_en;
    exp_take_cyc = '1;
    exp_aps_cyc  = '1;
    exp_dcc_cyc  = '1;
    exp_ow_cyc   = '1;
    word_at.delete();
    dcc_at.delete();
    ow_at.delete();
    rst_n <= 1'b1;
    // an access in the first cycle after reset, then the registers read zero
    read_reg(TX_WIN, T_CFG, value);
    if (value != 0) fail("TOH_CFG not cleared by reset");
    expect_reg(TX_WIN, T_APS, 32'hFFFF_FFFF, 32'h0);
    expect_reg(TX_WIN, T_J0 + 5, 32'hFFFF_FFFF, 32'h0);
    rx_good_frames = 0;
    apply_cfg(c);
    wait_rx_lock();
    run_frames(3);
  endtask

  task automatic test_host();
    fzo_data_t   value;
    bit          err;
    int unsigned unmapped[] = '{'h004, 'h0FF, 'h0800, 'h1040, 'h2000, 'h7FFF};
    foreach (unmapped[i]) begin
      host_op(TX_WIN, 1'b0, unmapped[i], '0, value, err);
      if (!err || value != 0) fail($sformatf("offset %0h is not refused", unmapped[i]));
      host_op(TX_WIN, 1'b1, unmapped[i], 32'hFFFF_FFFF, value, err);
      if (!err) fail($sformatf("write to %0h is not refused", unmapped[i]));
    end
    write_reg(TX_WIN, T_CFG, 32'hFFFF_FFFF);
    expect_reg(TX_WIN, T_CFG, 32'hFFFF_FFFF, 32'h0000_FF3F);
    write_reg(TX_WIN, T_CFG, 32'h0);
    write_reg(TX_WIN, T_APS, 32'hFFFF_FFFF);
    expect_reg(TX_WIN, T_APS, 32'hFFFF_FFFF, 32'h0000_FFFF);
    write_reg(TX_WIN, T_S1, 32'hFFFF_FFFF);
    expect_reg(TX_WIN, T_S1, 32'hFFFF_FFFF, 32'h0000_00FF);
    write_reg(TX_WIN, T_STATUS, 32'hFFFF_FFFF);
    expect_reg(TX_WIN, T_STATUS, 32'hFFFF_FFFF, 32'h0);
    for (int i = 0; i < 64; i++) write_reg(TX_WIN, T_J0 + i, 32'hFFFF_FF00 | 32'(i * 3));
    for (int i = 0; i < 64; i++) expect_reg(TX_WIN, T_J0 + i, 32'hFFFF_FFFF, 32'(i * 3) & 32'hFF);
    write_reg(TX_WIN, T_APS, 32'h0);
    write_reg(TX_WIN, T_S1, 32'h0);
    for (int i = 0; i < 64; i++) m_trace[i] = 8'(i * 3);
    test_basic(10);
  endtask

  task automatic test_aps_chan();
    cfg_model_t c;
    c    = random_cfg();
    // bidirectional, request channel 5, bridged channel 6 returned by the loop
    c.k1 = 8'h15;
    c.k2 = 8'h65;
    apply_cfg(c);
    start_stream();
    run_frames(390);
    expect_reg(RX_WIN, R_STATUS, 32'h1_0008, 32'h0);
    run_frames(20);
    expect_reg(RX_WIN, R_STATUS, 32'h1_0008, 32'h1_0008);
    // the bridged channel follows the request, and the condition clears
    c.k2 = 8'h55;
    apply_cfg(c);
    run_frames(5);
    expect_reg(RX_WIN, R_STATUS, 32'h1_0008, 32'h0);
    // unidirectional mode code stops the check
    c.k2 = 8'h64;
    apply_cfg(c);
    run_frames(410);
    expect_reg(RX_WIN, R_STATUS, 32'h1_0000, 32'h0);
  endtask

  task automatic test_random(int frames);
    for (int k = 0; k < frames; k++) begin
      cfg_model_t c;
      c         = random_cfg();
      c.k2      = 8'(rnd()) & 8'hF8;
      c.m0m1    = rnd() % 2;
      c.j0_mode = rnd() % 4;
      c.rdi     = (rnd() % 4 == 0);
      apply_cfg(c);
      write_reg(RX_WIN, R_CFG, {29'd0, c.m0m1, 2'd0});
      if (rnd() % 3 == 0) random_trace(c.j0_mode);
      rei_rate  = rnd() % 200;
      rdi_level = (rnd() % 3 == 0) ? 1 + rnd() % 3 : 0;
      if (k == 0) start_stream();
      run_frames(2);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("lead=%d", lead)) lead = 20;
    rnd_state    = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
    cfg_glob     = '{sdh: $test$plusargs("sdh"), sec_ext: 1'b0, lo_en: 1'b1, dcc_en: 1'b1};
    rst_n        = 1'b0;
    tx_win_req   = '0;
    rx_win_req   = '0;
    rei_in       = '0;
    rdi_in       = 1'b0;
    dcc_data     = '0;
    ow_data      = '0;
    rx_b2_check  = 1'b1;
    exp_take_cyc = '1;
    exp_aps_cyc  = '1;
    exp_dcc_cyc  = '1;
    exp_ow_cyc   = '1;
    build_sequence();
    model_reset();
    m_dcc_on = DCC_EN && cfg_glob.dcc_en;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "basic":    test_basic(10);
      "j0_1":     test_j0(0, 4);
      "j0_16":    test_j0(1, 4);
      "j0_64":    test_j0(2, 4);
      "rei":      test_rei(1'b0, STS_NUM == 192 ? 6 : 24);
      "rei_m0m1": test_rei(1'b1, STS_NUM == 192 ? 6 : 24);
      "rdi":      test_rdi(100);
      "ais":      test_ais();
      "dcc":      test_dcc(12);
      "scr_off":  test_scr_off();
      "reset":    test_reset();
      "host":     test_host();
      "aps_chan": test_aps_chan();
      "random":   test_random(STS_NUM == 192 ? 3 : 12);
      default:    fail({"unknown test ", test_name});
    endcase

    pause();
    if (exp_out.size() != 0) fail("line words still expected at the end");
    if (errors == 0) begin
      $display("frames %0d, receive records %0d", frame_no, rx_records);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
