// =============================================================================
// tb_lpm.sv : low-order path monitor testbench
// =============================================================================

module tb_lpm
  import fzo_pkg::*;
  import fzo_tb_pkg::*;
#(
    parameter int unsigned STS_NUM = 48
);

  `include "lpm_model.svh"

  localparam int unsigned W = STS_NUM / 4;
  localparam int unsigned STREAM_LAT = 4;
  localparam int unsigned RECORD_LAT = 6;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_clr_t                     hpi_clr;
  fzo_clr_t                     lpi_clr;
  fzo_rx_word_t                 word_in;
  fzo_rx_word_t                 word_out;
  fzo_event_t    [LANE_NUM-1:0] event_out;
  fzo_trib_t     [LANE_NUM-1:0] ais_trib;
  logic          [LANE_NUM-1:0] ais_answer;
  logic          [ STS_MAX-1:0] tu3_ais;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  logic                         init_busy;
  logic                         irq;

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

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Options and state
  // ===========================================================================

  string       test_name;
  bit          sdh;
  int unsigned frames;
  int unsigned valid_pct;
  int unsigned seed;
  longint      cycle;
  int unsigned errors;
  int unsigned frame_now;

  lpm_model    model;
  fzo_tb_path  path       [STS_NUM];
  bit          ho_srv     [STS_NUM];
  fzo_ptr_state_e trib_state[int unsigned];
  bit          trib_srv   [int unsigned];
  bit          trib_ais   [int unsigned];

  // TU-3 slots, their pointer state and their first-report log
  bit          tu3_slot   [int unsigned];
  fzo_ptr_state_e tu3_state[int unsigned];
  bit          tu3_inc    [int unsigned];
  bit          tu3_dec    [int unsigned];
  bit          ho_init    [int unsigned];
  int unsigned tu3_reports;
  bit   [15:0] tu3_defects;
  int unsigned first_rep  [int unsigned];

  byte_t       spe_data   [STS_NUM][SPE_POS];
  fzo_lane_mark_t spe_mark[STS_NUM][SPE_POS];

  // expected words and records, keyed by the negedge they are due
  fzo_rx_word_t expect_word[longint];
  lpm_report_t  expect_rec [LANE_NUM][longint];
  fzo_trib_t    lookup     [4][LANE_NUM];

  int unsigned records_checked;
  int unsigned words_checked;
  int unsigned status_checked;
  int unsigned bip_counted;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d frame %0d: %s", cycle, frame_now, msg);
  endfunction

  // ===========================================================================
  // Host window
  // ===========================================================================

  semaphore win_lock = new(1);

  task automatic win_access(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit err);
    int unsigned waited = 0;
    win_lock.get();
    @(negedge clk);
    win_req.req   = 1;
    win_req.write = write;
    win_req.addr  = WIN_AW'(addr);
    win_req.wdata = wdata;
    win_req.wstrb = 4'hF;
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp.ack && waited < 20000);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    if (!win_rsp.ack) fail($sformatf("window access %05h not answered", addr));
    @(negedge clk);
    win_req.req = 0;
    win_lock.put();
  endtask

  task automatic cfg_write(int unsigned t);
    bit [31:0] rdata;
    bit        err;
    int unsigned a = 32 * (t / 28) + t % 28;
    lpm_cfg    c = model.cfg_of(t);
    win_access(1, 'h2000 + a, c.word(), rdata, err);
    for (int w = 0; w < 4; w++)
      win_access(1, 'h10000 + 4 * a + w,
                 {c.exp_trace[4*w], c.exp_trace[4*w+1], c.exp_trace[4*w+2], c.exp_trace[4*w+3]},
                 rdata, err);
  endtask

  // The model applies a byte when it enters the unit and the design up to
  // RECORD_LAT cycles later, so a read is compared with the model as it stood
  // a few cycles before the request and as it stands at the answer.
  task automatic check_status(int unsigned t);
    bit [31:0] rdata;
    bit        err;
    bit [31:0] before_read = model.rec_of(t).status();
    int unsigned a = 32 * (t / 28) + t % 28;
    repeat (RECORD_LAT + 2) @(negedge clk);
    win_access(0, 'h4000 + a, 0, rdata, err);
    status_checked++;
    if (err) fail($sformatf("status of tributary %0d answered with err", t));
    else if (rdata != before_read && rdata != model.rec_of(t).status())
      fail($sformatf("status of tributary %0d reads %08h, model %08h", t, rdata,
                     model.rec_of(t).status()));
  endtask

  task automatic check_crc_count(int unsigned t);
    bit [31:0] rdata;
    bit        err;
    int unsigned a = 32 * (t / 28) + t % 28;
    int unsigned before_read = model.rec_of(t).crc_errors;
    repeat (RECORD_LAT + 2) @(negedge clk);
    win_access(0, 'h6000 + a, 0, rdata, err);
    if (rdata != 32'(before_read) && rdata != 32'(model.rec_of(t).crc_errors))
      fail($sformatf("J2 CRC count of tributary %0d reads %0d, model %0d", t, rdata,
                     model.rec_of(t).crc_errors));
  endtask

  // ===========================================================================
  // Source
  // ===========================================================================

  function automatic void provision(int unsigned p, int unsigned types[VT_GROUPS], int unsigned ptr_base);
    path[p] = new(p, 1, STS_NUM, 0);
    path[p].set_vt(types, ptr_base);
    foreach (path[p].trib[k]) path[p].trib[k].label = 3'b010;
  endfunction

  function automatic fzo_tb_trib trib(int unsigned t);
    return path[t/28].trib[t%28];
  endfunction

  // TU-3 bytes as the low-order pointer interpreter marks them: H1 to H3 in
  // column 1, positions from column 2 with position 0 at row 2, and the
  // VC-3 J1 at position 0 so its POH runs down column 2.
  function automatic void build_tu3(int unsigned p);
    for (int unsigned r = 0; r < ROWS; r++)
    for (int unsigned c = 0; c < SPE_COLS; c++) begin
      int unsigned    b = r * SPE_COLS + c;
      fzo_lane_mark_t m = '0;
      byte_t          value = byte_t'($urandom);
      m.spe         = 1;
      m.ptr_state   = (ho_init.exists(p) && ho_init[p]) ? PTR_INIT : PTR_NORM;
      m.conc        = CONC_3C;
      m.path        = fzo_path_t'(p);
      m.ho_srv_fail = ho_srv[p];
      if (c == 0) begin
        m.hopoh   = 1;
        m.poh_row = 4'(r);
      end else if (c >= 2 || r <= 2) begin
        m.trib         = fzo_trib_t'(28 * p);
        m.lo_type      = TRIB_TU3;
        m.lo_ptr_state = tu3_state.exists(p) ? tu3_state[p] : PTR_NORM;
        m.lo_srv_fail  = ho_srv[p] || m.lo_ptr_state != PTR_NORM;
        if (c == 1) begin
          value = (r == 0) ? 8'h68 : (r == 1) ? 8'h00 : 8'h00;
          if (r == 2) begin
            m.vbyte     = 1;
            m.vbyte_idx = 2'd2;
            m.lo_inc    = tu3_inc.exists(p) && tu3_inc[p];
            m.lo_dec    = tu3_dec.exists(p) && tu3_dec[p];
          end
        end else begin
          m.vt_spe = 1;
          if (c == 2) begin
            m.lopoh    = 1;
            m.poh_row  = 4'((r + 7) % ROWS);
            m.lo_start = (r == 2);
          end
        end
      end else begin
        value = 8'h00;
      end
      spe_data[p][b] = value;
      spe_mark[p][b] = m;
    end
  endfunction

  // One SPE per slot and frame. Pointer 522 puts SPE row r in frame row r.
  function automatic void build_spe(int unsigned p, int unsigned phase);
    if (tu3_slot.exists(p)) begin
      build_tu3(p);
      return;
    end
    for (int unsigned r = 0; r < ROWS; r++)
    for (int unsigned c = 0; c < SPE_COLS; c++) begin
      int unsigned    b = r * SPE_COLS + c;
      fzo_lane_mark_t m = '0;
      byte_t          value = byte_t'($urandom);
      m.spe         = 1;
      m.ptr_state   = PTR_NORM;
      m.conc        = CONC_1;
      m.path        = fzo_path_t'(p);
      m.ho_srv_fail = ho_srv[p];
      if (c == 0) begin
        m.hopoh   = 1;
        m.poh_row = 4'(r);
        if (r == 5) value = {6'h3F, 2'((phase + 1) % 4)};
      end else if (path[p] != null && path[p].col_trib[c] >= 0) begin
        int unsigned key = path[p].col_trib[c];
        int unsigned v = path[p].col_v[c];
        fzo_tb_trib  t = path[p].trib[key];
        int unsigned index = t.index;
        value          = t.next_byte(phase, r, v);
        m.mf_phase     = 2'(phase);
        m.mf_valid     = 1;
        m.trib         = fzo_trib_t'(index);
        m.lo_type      = (t.kind == 2) ? TRIB_VT6 : (t.kind == 1) ? TRIB_VT2 : TRIB_VT15;
        m.vbyte        = (r == 0 && v == 0);
        m.vbyte_idx    = m.vbyte ? 2'(phase) : 2'd0;
        m.vt_spe       = t.last_spe;
        m.lo_start     = t.last_start;
        m.lo_ptr_state = trib_state.exists(index) ? trib_state[index] : PTR_NORM;
        m.lo_inc       = m.vbyte && phase == 2 && t.just_cur == JUST_INC;
        m.lo_dec       = m.vbyte && phase == 2 && t.just_cur == JUST_DEC;
        m.lo_srv_fail  = ho_srv[p] || (trib_srv.exists(index) && trib_srv[index]) ||
                         m.lo_ptr_state != PTR_NORM;
      end else if (path[p] != null) begin
        value = 8'h00;
      end
      spe_data[p][b] = value;
      spe_mark[p][b] = m;
    end
  endfunction

  // ===========================================================================
  // Stream driver and checks
  // ===========================================================================

  task automatic send_word(fzo_rx_word_t word);
    @(negedge clk);
    word_in = word;
    if (!word.valid) return;
    begin
      fzo_rx_word_t out_word = word;
      for (int l = 0; l < LANE_NUM; l++) begin
        fzo_lane_mark_t m = word.mark[l];
        lpm_report_t    report;
        if (m.lo_ptr_state == PTR_INIT) continue;
        if ((trib_ais.exists(m.trib) && trib_ais[m.trib]) || tu3_ais[4*word.word_idx+l])
          out_word.data[31-8*l-:8] = 8'hFF;
        if (model.byte_in(m, word.data[31-8*l-:8], m.ptr_state == PTR_INIT, report)) begin
          expect_rec[l][cycle+RECORD_LAT] = report;
          if (!first_rep.exists(report.chan))
            first_rep[report.chan] = 2 * report.bip_valid + int'(report.rei != 0);
          if (report.lo_type == TRIB_TU3) begin
            tu3_reports++;
            tu3_defects |= report.defect;
          end
        end
      end
      expect_word[cycle+STREAM_LAT] = out_word;
    end
  endtask

  task automatic idle_word();
    fzo_rx_word_t word = '0;
    @(negedge clk);
    word_in = word;
  endtask

  // Output checks at every negedge, after the inputs of the cycle are driven
  always @(posedge clk) if (rst_n) cycle++;

  always @(negedge clk) begin
    if (rst_n) begin

      // AIS lookup answered BACK_LAT cycles after the lookup
      for (int l = 0; l < LANE_NUM; l++) begin
        automatic fzo_trib_t t = lookup[(cycle-BACK_LAT)%4][l];
        ais_answer[l] = trib_ais.exists(t) && trib_ais[t];
      end
      for (int l = 0; l < LANE_NUM; l++) lookup[cycle%4][l] = ais_trib[l];

      // stream
      if (expect_word.exists(cycle)) begin
        automatic fzo_rx_word_t e = expect_word[cycle];
        words_checked++;
        if (word_out !== e)
          fail($sformatf("output word row %0d col %0d idx %0d: data %08h valid %0d, expected %08h",
                         e.row, e.col, e.word_idx, word_out.data, word_out.valid, e.data));
        expect_word.delete(cycle);
      end

      // event records
      for (int l = 0; l < LANE_NUM; l++) begin
        automatic fzo_event_t ev = event_out[l];
        if (expect_rec[l].exists(cycle)) begin
          automatic lpm_report_t r = expect_rec[l][cycle];
          records_checked++;
          bip_counted += r.bip_err;
          if (ev.valid !== 1'b1 || ev.scrub !== 1'b0)
            fail($sformatf("lane %0d: no record for tributary %0d", l, r.chan));
          else if (ev.layer != LAYER_LP || ev.chan != fzo_chan_t'(r.chan) ||
                   ev.lo_type != fzo_trib_type_e'(r.lo_type) ||
                   ev.defect != r.defect || ev.bip_valid != r.bip_valid ||
                   ev.bip_err != fzo_cnt_t'(r.bip_err) || ev.rei_valid != r.bip_valid ||
                   ev.rei != fzo_cnt_t'(r.rei) || ev.pj_inc != {1'b0, r.pj_inc} ||
                   ev.pj_dec != {1'b0, r.pj_dec} || ev.prov != fzo_prov_t'(r.prov))
            fail($sformatf(
                 "lane %0d tributary %0d: record chan %0d type %0d defect %04h bip %0d/%0d rei %0d inc %0d dec %0d prov %02h, model type %0d defect %04h bip %0d/%0d rei %0d inc %0d dec %0d prov %02h",
                 l, r.chan, ev.chan, ev.lo_type, ev.defect, ev.bip_valid, ev.bip_err, ev.rei,
                 ev.pj_inc, ev.pj_dec, ev.prov, r.lo_type, r.defect, r.bip_valid, r.bip_err, r.rei,
                 r.pj_inc, r.pj_dec, r.prov));
          expect_rec[l].delete(cycle);
        end else if (ev.valid === 1'b1 && ev.scrub === 1'b0) begin
          fail($sformatf("lane %0d: record of tributary %0d with none expected", l, ev.chan));
        end else if (ev.valid === 1'b1 && ev.layer != LAYER_LP) begin
          fail($sformatf("lane %0d: scrub record of layer %0d", l, ev.layer));
        end else if (ev.valid === 1'b1 && model.rec.exists(ev.chan) && model.rec[ev.chan].live &&
                     ev.lo_type != fzo_trib_type_e'(model.rec[ev.chan].lo_type)) begin
          fail($sformatf("lane %0d: scrub record of tributary %0d with type %0d, model %0d", l,
                         ev.chan, ev.lo_type, model.rec[ev.chan].lo_type));
        end
      end
    end
  end

  // One frame of words with idle cycles at the chosen valid rate
  task automatic send_frame(int unsigned f);
    int unsigned phase = f % 4;
    frame_now = f;
    frame_hook(f);
    for (int unsigned p = 0; p < STS_NUM; p++) build_spe(p, phase);
    for (int unsigned row = 0; row < ROWS; row++)
    for (int unsigned col = 0; col < COLS; col++)
    for (int unsigned w = 0; w < W; w++) begin
      fzo_rx_word_t word = '0;
      while ($urandom_range(99, 0) >= valid_pct) idle_word();
      word.valid    = 1;
      word.fs       = (row == 0 && col == 0 && w == 0);
      word.row      = fzo_row_t'(row);
      word.col      = fzo_col_t'(col);
      word.word_idx = fzo_word_idx_t'(w);
      for (int l = 0; l < LANE_NUM; l++) begin
        int unsigned p = 4 * w + l;
        if (col < TOH_COLS) begin
          word.data[31-8*l-:8] = (row == 0) ? ((col == 0) ? A1_BYTE : A2_BYTE) : 8'h00;
          word.mark[l].soh     = (row < 3);
          word.mark[l].loh     = (row >= 3);
          word.mark[l].ptr_state = PTR_NORM;
        end else begin
          int unsigned b = row * SPE_COLS + col - TOH_COLS;
          word.data[31-8*l-:8] = spe_data[p][b];
          word.mark[l]         = spe_mark[p][b];
        end
      end
      send_word(word);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int unsigned watch[$];
  int unsigned crc_watch[$];
  int unsigned jump_tribs[$] = '{0, 2, 113};
  int unsigned struct_tribs[$] = '{4, 5, 8};

  function automatic void set_j2(int unsigned t, string text);
    byte_t trace[16];
    make_trace16(text, trace);
    trib(t).j2_trace.delete();
    foreach (trace[i]) trib(t).j2_trace.push_back(trace[i]);
    trib(t).j2_index = 0;
  endfunction

  // Structure and configuration before the first frame
  task automatic setup();
    int unsigned vt15[VT_GROUPS] = '{default: 0};
    int unsigned vt2[VT_GROUPS] = '{default: 1};
    int unsigned mixed[VT_GROUPS] = '{0, 1, 2, 0, 1, 3, 2};
    case (test_name)
      "full_lane": for (int unsigned p = 0; p < STS_NUM; p++) provision(p, vt15, 20);
      default: begin
        for (int unsigned p = 0; p < 4; p++) provision(p, vt15, 10 + 7 * p);
        provision(4, mixed, 30);
        provision(5, vt2, 12);
      end
    endcase
    foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k]) model.cfg_of(path[p].trib[k].index).exp_label = 3'b010;

    case (test_name)
      "label": begin
        trib(0).label   = 3'b000;
        trib(1).label   = 3'b011;
        trib(2).label   = 3'b111;
        trib(3).label   = 3'b001;
        trib(113).label = 3'b111;
        trib(112).label = 3'b000;
        model.cfg_of(112).nim = 1;
        model.cfg_of(113).nim = 1;
        model.cfg_of(3).exp_label = 3'b100;
        model.cfg_of(5).plm_ais = 2'd2;
        model.cfg_of(5).tim_ais = 2'd1;
        watch = '{0, 1, 2, 3, 4, 5, 112, 113, 116, 120};
      end
      "j2": begin
        set_j2(0, "trace zero");
        set_j2(1, "trace one");
        set_j2(2, "trace two");
        set_j2(113, "trace vt2");
        for (int i = 0; i < 16; i++) begin
          model.cfg_of(0).exp_trace[i] = trib(0).j2_trace[i];
          model.cfg_of(113).exp_trace[i] = trib(113).j2_trace[i];
        end
        model.cfg_of(0).tim_en   = 1;
        model.cfg_of(1).tim_en   = 1;
        model.cfg_of(113).tim_en = 1;
        // a CRC error in every message of tributary 2
        trib(2).j2_trace[5] ^= 8'h01;
        watch     = '{0, 1, 2, 113};
        crc_watch = '{1, 2};
      end
      "erdi": begin
        for (int unsigned t = 0; t < 4; t++) model.cfg_of(t).erdi_en = 1;
        watch = '{0, 1, 2, 3, 4};
      end
      "ext": begin
        bit [31:0] frame_bits = {11'b0111_1111_110, 1'b0, 8'h09, 1'b0, 11'b0};
        for (int unsigned t = 0; t < 3; t++) begin
          trib(t).label = 3'b101;
          model.cfg_of(t).exp_label = 3'b101;
          for (int i = 31; i >= 0; i--) trib(t).k4_bit1.push_back(byte_t'(frame_bits[i]));
        end
        model.cfg_of(0).exp_ext = 8'h09;
        model.cfg_of(1).exp_ext = 8'h0A;
        watch = '{0, 1, 2};
      end
      "jump": watch = '{0, 1, 2, 113, 114};
      "first": watch = '{4, 5, 6, 23, 27};
      "tu3": begin
        tu3_slot[6] = 1;
        tu3_slot[7] = 1;
        watch = '{0, 5, 168, 196};
      end
      "struct": watch = '{4, 5, 6, 8, 9};
      default: watch = '{0, 1, 5, 29, 112, 113, 120, 140};
    endcase
    foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k]) cfg_write(path[p].trib[k].index);
  endtask

  // Per-frame plan of each test
  task automatic frame_hook(int unsigned f);
    case (test_name)
      "basic", "full_lane": begin
        foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k]) begin
          fzo_tb_trib t = path[p].trib[k];
          t.bip_flip     = ($urandom_range(99, 0) < 20);
          t.bip_flip_low = ($urandom_range(99, 0) < 10);
          t.rei          = ($urandom_range(99, 0) < 10);
        end
      end
      "label": begin
        if (f == 8) trib(6).rdi = 1;
        if (f == 60) trib(6).rdi = 0;
        if (f == 8) trib(7).rfi = 1;
        if (f == 60) trib(7).rfi = 0;
        if (f == 8) trib(116).rfi = 1;
        if (f == 40) trib(0).label = 3'b010;
      end
      "erdi": begin
        if (f == 4) trib(0).k4 = 8'b0000_1010;
        if (f == 4) trib(1).k4 = 8'b0000_1100;
        if (f == 4) trib(2).k4 = 8'b0000_0100;
        if (f == 4) trib(3).rdi = 1;
        if (f == 60) trib(0).k4 = 8'b0000_0000;
        // one or both BIP-2 bits wrong, with and without ERDI
        foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k]) begin
          path[p].trib[k].bip_flip     = ($urandom_range(99, 0) < 30);
          path[p].trib[k].bip_flip_low = ($urandom_range(99, 0) < 30);
        end
      end
      "ptr": begin
        if (f == 16) trib(0).just_next = JUST_INC;
        if (f == 16) trib(113).just_next = JUST_DEC;
        if (f == 32) trib(1).ndf_next = 50;
        if (f == 20) trib_state[5] = PTR_AIS;
        if (f == 36) trib_state.delete(5);
        if (f == 20) trib_state[6] = PTR_LOP;
        if (f == 24) trib_srv[7] = 1;
        if (f == 40) trib_srv.delete(7);
        if (f == 28) ho_srv[4] = 1;
        if (f == 44) ho_srv[4] = 0;
        if (f % 4 == 0) foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k])
          path[p].trib[k].bip_flip = ($urandom_range(99, 0) < 30);
      end
      "jump": begin
        // a new pointer and a new label in the same multiframe
        if (f == 16) foreach (jump_tribs[i]) begin
          fzo_tb_trib t = trib(jump_tribs[i]);
          t.ndf_next = (t.ptr + 50) % t.range;
          t.label    = 3'b011;
          model.rec_of(jump_tribs[i]).v5_unchecked = 0;
        end
        foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k])
          path[p].trib[k].bip_flip = ($urandom_range(99, 0) < 30);
      end
      "struct": begin
        // group 1 of slot 0 turns from VT1.5 into VT2 at a multiframe start,
        // and the other groups of the slot restart at new pointers
        if (f == 20) begin
          int unsigned types[VT_GROUPS] = '{0, 1, 0, 0, 0, 0, 0};
          path[0].set_vt(types, 40);
          foreach (path[0].trib[k]) path[0].trib[k].label = 3'b010;
          foreach (struct_tribs[i]) trib(struct_tribs[i]).label = 3'b011;
        end
        foreach (path[p]) if (path[p] != null) foreach (path[p].trib[k])
          path[p].trib[k].bip_flip = ($urandom_range(99, 0) < 30);
      end
      "first": begin
        // every V5 of slot 0 carries REI, and group 1 turns into VT2 with
        // its V5 between V1 and V2
        if (f == 20) begin
          int unsigned types[VT_GROUPS] = '{0, 1, 0, 0, 0, 0, 0};
          path[0].set_vt(types, 100);
        end
        foreach (path[0].trib[k]) path[0].trib[k].rei = 1;
      end
      "tu3": begin
        // pointer states of the TU-3 in slot 6, server fail, INIT and
        // TU-3 AIS in slot 7
        if (f == 12 || f == 20) repeat (8) idle_word();
        tu3_state[6] = (f >= 8 && f < 16) ? PTR_AIS : (f >= 16 && f < 24) ? PTR_LOP : PTR_NORM;
        tu3_inc[6]   = (f == 30);
        tu3_dec[6]   = (f == 34);
        ho_init[7]   = (f == 4 || f == 5);
        ho_srv[7]    = (f >= 10 && f < 14);
        tu3_state[7] = (f >= 26 && f < 30) ? PTR_AIS : PTR_NORM;
        tu3_ais[7]   = (f >= 12 && f < 20);
      end
      "ais": begin
        // let the lookups of the last frame drain before the table changes
        if (f == 6 || f == 14) repeat (8) idle_word();
        if (f == 6) trib_ais[1] = 1;
        if (f == 6) trib_ais[120] = 1;
        if (f == 14) trib_ais.delete(1);
      end
      default: ;
    endcase
  endtask

  function automatic void model_clear(int unsigned t);
    if (model.rec.exists(t)) model.rec[t].clear();
    first_rep.delete(t);
  endfunction

  // A VT group clear, and with both set an STS-3 group clear in the same cycle
  task automatic clear_group(int unsigned p, int unsigned g, bit sts3_too = 0,
                             int unsigned sts3 = 0);
    @(negedge clk);
    lpi_clr.valid = 1;
    lpi_clr.kind  = CLR_VTG;
    lpi_clr.slot  = fzo_slot_t'(p);
    lpi_clr.group = 3'(g);
    for (int unsigned m = 0; m < 4; m++) model_clear(28 * p + 4 * g + m);
    if (sts3_too) begin
      hpi_clr.valid = 1;
      hpi_clr.kind  = CLR_STS3;
      hpi_clr.slot  = fzo_slot_t'(sts3);
      for (int unsigned r = 0; r < 3; r++)
        for (int unsigned k = 0; k < 28; k++) model_clear(28 * (sts3 + r * STS_NUM / 3) + k);
    end
    @(negedge clk);
    lpi_clr = '0;
    hpi_clr = '0;
  endtask

  // The model must have reached the states each test is written for
  function automatic void plan_reached();
    bit ok = 1;
    case (test_name)
      "label": ok = model.rec_of(1).plm && model.rec_of(112).uneq &&
                    (sdh ? model.rec_of(113).vcais : model.rec_of(113).plm);
      "j2": ok = model.rec_of(0).j2_ok && !model.rec_of(0).tim && model.rec_of(1).tim &&
                 model.rec_of(2).crc_errors > 0 && model.rec_of(113).j2_ok;
      "ext": ok = model.rec_of(0).ext_ok && !model.rec_of(0).plm && model.rec_of(1).plm;
      "erdi": ok = model.rec_of(1).rdic_bit() && model.rec_of(2).rdip_bit();
      "jump": foreach (jump_tribs[i]) begin
        lpm_rec r = model.rec_of(jump_tribs[i]);
        if (!(r.label_ok && r.label == 3'b011 && r.plm && r.v5_unchecked == 1)) ok = 0;
      end
      "first": begin
        // the first report after the reset (23 and 27) and after the change
        // (4 to 6) carries the REI of a V5 that came before the second V byte
        foreach (watch[i]) if (!first_rep.exists(watch[i]) || first_rep[watch[i]] != 3) ok = 0;
        if (model.rec_of(4).size != 2 || model.rec_of(23).size != 1) ok = 0;
      end
      "tu3": begin
        if (tu3_reports != 2 * frames) ok = 0;
        if (!(tu3_defects[DEF_LP_AIS] && tu3_defects[DEF_LP_LOP] && tu3_defects[DEF_LP_SRV] &&
              tu3_defects[DEF_LP_INIT]))
          ok = 0;
      end
      "clear_both": ok = model.rec_of(0).label_ok && model.rec_of(1).label_ok
                         && !model.rec_of(112).label_ok;
      "struct": foreach (struct_tribs[i]) begin
        lpm_rec r = model.rec_of(struct_tribs[i]);
        if (!(r.label_ok && r.label == 3'b011 && r.plm && r.size == (i < 2 ? 2 : 1))) ok = 0;
      end
      default: ;
    endcase
    if (!ok) fail("the model did not reach the states the test is written for");
  endfunction

  // Host traffic: status reads of the watched tributaries, or of random ones
  // in a full lane
  task automatic host_loop();
    forever begin
      if (test_name == "full_lane") check_status(28 * $urandom_range(STS_NUM - 1, 0) + $urandom_range(27, 0));
      else foreach (watch[i]) check_status(watch[i]);
      repeat (50) @(negedge clk);
    end
  endtask

  initial begin
    test_name = "basic";
    frames    = 40;
    valid_pct = 81;
    seed      = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("valid=%d", valid_pct));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sdh=%d", sdh));
    void'($urandom(seed));
    model     = new();
    model.sdh = sdh;
    cfg_glob  = '0;
    cfg_glob.sdh = sdh;
    hpi_clr   = '0;
    lpi_clr   = '0;
    word_in   = '0;
    win_req   = '0;
    tu3_ais   = '0;
    ais_answer = '0;
    rst_n     = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    while (init_busy) @(negedge clk);
    setup();

    fork
      host_loop();
    join_none
    for (int unsigned f = 0; f < frames; f++) begin
      send_frame(f);
      if (test_name == "clear" && f == 20) clear_group(0, 1);
      // group 4 has slots 4, 20 and 36, all in the lane of slot 0
      if (test_name == "clear_both" && f == 20) clear_group(0, 1, 1, 4);
      if ((test_name == "struct" || test_name == "first") && f == 19) clear_group(0, 1);
      foreach (crc_watch[i]) if (f % 16 == 15) check_crc_count(crc_watch[i]);
    end
    repeat (20) idle_word();
    disable fork;

    $display("FIGURE lpm_%s_records_checked %0d", test_name, records_checked);
    $display("FIGURE lpm_%s_words_checked %0d", test_name, words_checked);
    $display("FIGURE lpm_%s_status_reads %0d", test_name, status_checked);
    $display("FIGURE lpm_%s_bip_counted %0d", test_name, bip_counted);
    $display("FIGURE lpm_%s_tu3_records %0d", test_name, tu3_reports);
    foreach (watch[i]) $display("model tributary %0d status %08h", watch[i], model.rec_of(watch[i]).status());
    if (records_checked == 0 || status_checked == 0) fail("nothing was checked");
    plan_reached();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    automatic longint limit = 40_000_000;
    void'($value$plusargs("cycles=%d", limit));
    #(2 * limit);
    $display("TEST FAILED: cycle limit");
    $finish;
  end

endmodule
