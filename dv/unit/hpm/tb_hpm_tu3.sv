// =============================================================================
// tb_hpm_tu3.sv : bring-up bench of a VC-3 carried in a TU-3
// =============================================================================

module tb_hpm_tu3;

  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int WORD_NUM = STS_NUM / 4;
  localparam int GROUP_NUM = STS_NUM / 3;

  // One AU-4 in STS-3 group 2 with a TU-3 in one TUG-3, TUG-2s in another
  // and the third unstructured. Every other slot is an STS-1 with no payload
  // content.
  localparam int SLOT_AU4 = 2;
  localparam int PATH_AU4 = STS_NUM + SLOT_AU4;

  // Low-order interpreter and path monitor in series
  localparam int LATENCY = 6 + 5;

  localparam int TU3_SIZE = 765;
  localparam int AIS_FROM = 14;
  localparam int AIS_TO = 18;
  localparam int WARM = 6;
  localparam int PLM_FROM = 10;
  localparam int ERR_FROM = 8;
  localparam int ERR_TO = 26;

  localparam fzo_byte_t C2_AU4 = 8'h02;
  localparam fzo_byte_t C2_VC3 = 8'h02;
  localparam fzo_byte_t C2_VC3_EXP = 8'h04;

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_rx_word_t                 word_in;
  fzo_rx_word_t                 word_mid;
  fzo_rx_word_t                 word_out;
  fzo_clr_t                     lpi_clr;
  fzo_win_req_t                 lpi_req;
  fzo_win_rsp_t                 lpi_rsp;
  fzo_win_req_t                 hpm_req;
  fzo_win_rsp_t                 hpm_rsp;
  fzo_event_t    [LANE_NUM-1:0] events;
  logic                         lpi_busy;
  logic                         hpm_busy;
  logic                         lpi_irq;
  logic                         hpm_irq;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fzo_rx_lpi #(
      .STS_NUM(STS_NUM)
  ) u_lpi (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_glob_i    (cfg_glob),
      .tick_i        ('0),
      .hpi_lpi_word_i(word_in),
      .lpi_hpm_word_o(word_mid),
      .lpi_all_clr_o (lpi_clr),
      .win_req_i     (lpi_req),
      .win_rsp_o     (lpi_rsp),
      .init_busy_o   (lpi_busy),
      .irq_o         (lpi_irq)
  );

  fzo_rx_hpm #(
      .STS_NUM(STS_NUM)
  ) u_hpm (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_glob_i      (cfg_glob),
      .tick_i          ('0),
      .hpi_all_clr_i   ('0),
      .lpi_all_clr_i   (lpi_clr),
      .lpi_hpm_word_i  (word_mid),
      .hpm_lpm_word_o  (word_out),
      .hpm_dcpm_event_o(events),
      .win_req_i       (hpm_req),
      .win_rsp_o       (hpm_rsp),
      .init_busy_o     (hpm_busy),
      .irq_o           (hpm_irq)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  // ===========================================================================
  // Source
  // ===========================================================================

  fzo_byte_t vc4_sum   [2];
  fzo_byte_t vc3_sum   [2];
  int        vc3_last;
  int        slot_tu3;
  int        slot_tug2;
  int        slot_none;
  int        tu3_off;
  int        au4_off;
  bit        h3_moved;

  // B3 error bits inserted in VC-3 number v, counted from the first frame
  function automatic fzo_byte_t b3_mask(int v);
    if (v < ERR_FROM || v > ERR_TO) return 8'h00;
    unique case (v % 3)
      0:       return 8'h00;
      1:       return 8'h01;
      default: return 8'h29;
    endcase
  endfunction

  function automatic int popcount(fzo_byte_t value);
    int n = 0;
    for (int i = 0; i < 8; i++) n += int'(value[i]);
    return n;
  endfunction

  function automatic bit [15:0] tu3_pointer(int n);
    if (n >= AIS_FROM && n <= AIS_TO) return 16'hFFFF;
    if (n == AIS_TO + 1) return {4'b1001, 2'b10, 10'(tu3_off)};
    return {4'b0110, 2'b10, 10'(tu3_off)};
  endfunction

  // Expected content of every record, filled as the source sends
  typedef struct {
    longint cycle;
    int     frame;
    int     bip;
  } expect_t;

  expect_t ptr_q     [$];
  expect_t g1_q      [$];
  longint  cycle;
  int      cur_frame;

  // VC-3 byte i of VC-3 number v
  function automatic fzo_byte_t vc3_byte(int v, int i, int n);
    fzo_byte_t data;
    data = 8'(rnd());
    unique case (i)
      0:       data = 8'h00;
      85:      data = vc3_sum[(v+1)%2] ^ b3_mask(v);
      170:     data = C2_VC3;
      255:     data = 8'h00;
      default: ;
    endcase
    if (i == 255) begin
      int bip;
      bip = popcount(b3_mask(v));
      g1_q.push_back('{cycle: cycle, frame: n, bip: bip});
    end
    return data;
  endfunction

  // One TU-3 byte of SPE n, row r and column c (c >= 1). A TU-3 H3 on the
  // head's position 0 is reported at TU-3 position 0 instead.
  function automatic fzo_byte_t tu3_byte(int n, int r, int c, bit pos0);
    bit        [15:0] ptr;
    int               frame;
    int               at;
    int               count;
    int               v;
    int               i;
    fzo_byte_t        data;
    ptr = tu3_pointer(n);
    if (c == 1) begin
      if (r == 0) return ptr[15:8];
      if (r == 1) return ptr[7:0];
      if (r == 2 && pos0) h3_moved = 1;
      else if (r == 2) ptr_q.push_back('{cycle: cycle, frame: n, bip: 0});
      return 8'h00;
    end
    if (r == 2 && c == 2 && h3_moved) begin
      ptr_q.push_back('{cycle: cycle, frame: n, bip: 0});
      h3_moved = 0;
    end
    frame = (r >= 2) ? n : n - 1;
    at    = 85 * ((r + 7) % 9) + c - 2;
    count = frame * TU3_SIZE + at - tu3_off;
    if (count < 0) return 8'(rnd());
    v = count / TU3_SIZE;
    i = count % TU3_SIZE;
    if (v != vc3_last) begin
      vc3_sum[v%2] = 8'h00;
      vc3_last     = v;
    end
    data = vc3_byte(v, i, n);
    vc3_sum[v%2] ^= data;
    return data;
  endfunction

  // One byte of frame f at row and column, with its high-order marks
  task automatic make_byte(input int f, input int row, input int col, input int p,
                           output fzo_byte_t data, output fzo_lane_mark_t mark);
    int rank;
    int n;
    int r;
    int c;
    int at;
    mark             = '0;
    data             = 8'(rnd());
    rank             = (p % GROUP_NUM == SLOT_AU4) ? p / GROUP_NUM : -1;
    mark.conc        = (rank >= 0) ? CONC_3C : CONC_1;
    mark.conc_member = rank > 0;
    mark.ptr_state   = (rank > 0) ? PTR_CONC : PTR_NORM;
    mark.path        = (rank >= 0) ? PATH_W'(PATH_AU4) : PATH_W'(p);
    if (col < 3) begin
      if (row == 3) begin
        mark.hptr     = 1;
        mark.hptr_idx = 2'(col);
      end
      return;
    end
    // Every slot carries its SPE at the AU-4 offset
    at = (row >= 3) ? f * 783 + 87 * (row - 3) : (f - 1) * 783 + 87 * (row + 6);
    at = at + col - 3 - au4_off;
    if (at < 0) return;
    n        = at / 783;
    r        = (at % 783) / 87;
    c        = at % 87;
    mark.spe = 1;
    if (c == 0 && rank <= 0) begin
      mark.hopoh   = 1;
      mark.poh_row = 4'(r);
      mark.hoj1    = r == 0;
    end
    if (rank < 0 || n < 0) return;

    // AU-4 path overhead and TUG-3 content
    if (c == 0 && rank == 0) begin
      unique case (r)
        0:       data = 8'h00;
        1:       data = vc4_sum[(n+1)%2];
        2:       data = C2_AU4;
        3:       data = 8'h00;
        5:       data = 8'((n + 1) % 4);
        default: ;
      endcase
    end else if (p == slot_tu3 && c >= 1) begin
      data = tu3_byte(n, r, c, p == SLOT_AU4 && row == 3 && col == 3);
    end
    if (r == 0 && c == 0 && rank == 0) vc4_sum[n%2] = 8'h00;
    vc4_sum[n%2] ^= data;
  endtask

  // ===========================================================================
  // Host windows
  // ===========================================================================

  task automatic win_access(input bit hpm, input bit write, input int addr, input int wdata,
                            output int rdata, output bit err);
    fzo_win_req_t req;
    req       = '0;
    req.req   = 1'b1;
    req.write = write;
    req.addr  = WIN_AW'(addr);
    req.wdata = wdata;
    req.wstrb = 4'hF;
    @(negedge clk);
    if (hpm) hpm_req = req;
    else lpi_req = req;
    do begin
      @(posedge clk);
    end while (!(hpm ? hpm_rsp.ack : lpi_rsp.ack));
    rdata = hpm ? hpm_rsp.rdata : lpi_rsp.rdata;
    err   = hpm ? hpm_rsp.err : lpi_rsp.err;
    @(negedge clk);
    hpm_req = '0;
    lpi_req = '0;
  endtask

  // ===========================================================================
  // Record check
  // ===========================================================================

  int errors;
  int ptr_reports;
  int g1_reports;
  int au4_reports;
  int bip_sum;
  int bip_expected;
  int ais_reports;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR %s", text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int l = 0; l < LANE_NUM; l++) begin
      fzo_event_t ev;
      ev = events[l];
      if (!ev.valid || !rst_n) continue;
      if (ev.chan == CHAN_W'(slot_tug2) || ev.chan == CHAN_W'(slot_none)) begin
        fail($sformatf("record %0d sent, its TUG-3 carries no TU-3", ev.chan));
      end
      if (ev.chan == CHAN_W'(slot_tu3)) begin
        expect_t want;
        bit      ais;
        bit      srv;
        if (ev.rei_valid) begin
          // Before the TU-3 pointer is accepted the POH marks follow offset 0,
          // so G1 records at other bytes are expected there and skipped.
          while (g1_q.size() > 0 && g1_q[0].cycle + LATENCY < cycle) begin
            want = g1_q.pop_front();
            if (want.frame >= WARM) fail($sformatf("frame %0d G1 record missing", want.frame));
          end
          if (g1_q.size() == 0 || g1_q[0].cycle + LATENCY != cycle) begin
            if (cur_frame >= WARM) fail("G1 record at a byte that is no G1");
            continue;
          end
          want = g1_q.pop_front();
          g1_reports++;
          // VC-3s begun at a J1 while the TU-3 was in AIS (frames AIS_FROM + 2
          // to AIS_TO) give no B3 result in the frame after
          if (want.frame >= AIS_FROM + 3 && want.frame <= AIS_TO + 1) begin
            if (ev.bip_valid)
              fail($sformatf("frame %0d VC-3 B3 valid after a VC begun in AIS", want.frame));
          end else if (want.frame >= WARM) begin
            if (!ev.bip_valid || int'(ev.bip_err) != want.bip)
              fail($sformatf(
                   "frame %0d VC-3 B3 %0d valid %0d, want %0d",
                   want.frame,
                   ev.bip_err,
                   ev.bip_valid,
                   want.bip
                   ));
            bip_sum += int'(ev.bip_err);
            bip_expected += want.bip;
          end
        end else begin
          if (ptr_q.size() == 0) begin
            fail("pointer report with no TU-3 H3 sent");
            continue;
          end
          want = ptr_q.pop_front();
          ptr_reports++;
          if (cycle - want.cycle != LATENCY)
            fail($sformatf("pointer report %0d cycles after the TU-3 H3", cycle - want.cycle));
          if (ev.pj_inc != 0 || ev.pj_dec != 0) fail("justification reported");
        end
        if (want.frame >= WARM) begin
          ais = want.frame >= AIS_FROM + 2 && want.frame <= AIS_TO;
          srv = ais || (!cfg_glob.sdh && want.frame >= AIS_FROM && want.frame <= AIS_TO);
          if (ev.defect[DEF_HP_AIS] != ais || ev.defect[DEF_HP_SRV] != srv || ev.defect[DEF_HP_LOP])
            fail($sformatf(
                 "frame %0d pointer bits AIS %0d SRV %0d LOP %0d, want AIS %0d SRV %0d",
                 want.frame,
                 ev.defect[DEF_HP_AIS],
                 ev.defect[DEF_HP_SRV],
                 ev.defect[DEF_HP_LOP],
                 ais,
                 srv
                 ));
          ais_reports += int'(ais && !ev.rei_valid);
        end
        if (want.frame >= PLM_FROM && !ev.defect[DEF_HP_PLM])
          fail($sformatf("frame %0d no PLM", want.frame));
        if (want.frame < 4 && ev.defect[DEF_HP_PLM])
          fail($sformatf("frame %0d PLM before five labels", want.frame));
        if (want.frame >= WARM && (ev.defect[DEF_HP_UNEQ] || ev.defect[DEF_HP_RDI]))
          fail($sformatf("frame %0d UNEQ or RDI", want.frame));
      end
      if (ev.chan == CHAN_W'(PATH_AU4)) begin
        au4_reports++;
        if (ev.rei_valid && cur_frame > WARM) begin
          if (!ev.bip_valid || ev.bip_err != 0) fail($sformatf("AU-4 B3 %0d", ev.bip_err));
          if (ev.defect[DEF_HP_PLM] || ev.defect[DEF_HP_AIS]) fail("AU-4 defect");
        end
      end
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int        frames;
    int        valid_pct;
    int        tug3;
    int        rdata;
    bit        err;
    fzo_byte_t data;

    if (!$value$plusargs("frames=%d", frames)) frames = 32;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 81;
    if (!$value$plusargs("tug3=%d", tug3)) tug3 = 1;
    if (!$value$plusargs("tu3_off=%d", tu3_off)) tu3_off = 300;
    if (!$value$plusargs("au4_off=%d", au4_off)) au4_off = 0;
    slot_tu3     = SLOT_AU4 + tug3 * GROUP_NUM;
    slot_tug2    = SLOT_AU4 + ((tug3 == 0) ? 1 : 0) * GROUP_NUM;
    slot_none    = SLOT_AU4 + ((tug3 == 2) ? 1 : 2) * GROUP_NUM;
    h3_moved     = 0;
    rnd_state    = 7;
    errors       = 0;
    ptr_reports  = 0;
    g1_reports   = 0;
    au4_reports  = 0;
    bip_sum      = 0;
    bip_expected = 0;
    ais_reports  = 0;
    cycle        = 0;
    cur_frame    = 0;
    vc3_last     = -1;
    vc4_sum      = '{default: 0};
    vc3_sum      = '{default: 0};
    cfg_glob     = '0;
    cfg_glob.sdh = $test$plusargs("sdh");
    word_in      = '0;
    lpi_req      = '0;
    hpm_req      = '0;
    rst_n        = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Structure and path provisioning
    win_access(0, 1, 'h100 + slot_tug2, 3, rdata, err);
    win_access(0, 1, 'h100 + slot_tu3, 2, rdata, err);
    win_access(1, 1, 'h1000 + slot_tu3, int'(C2_VC3_EXP) << 8, rdata, err);
    if (err) fail("path configuration write");
    win_access(1, 1, 'h1000 + PATH_AU4, int'(C2_AU4) << 8, rdata, err);
    wait (!lpi_busy && !hpm_busy);

    for (int f = 0; f < frames; f++) begin
      cur_frame = f;
      for (int row = 0; row < 9; row++) begin
        for (int col = 0; col < 90; col++) begin
          for (int w = 0; w < WORD_NUM; w++) begin
            fzo_rx_word_t word;
            while (int'(rnd() % 100) >= valid_pct) begin
              @(negedge clk);
              word_in = '0;
            end
            @(negedge clk);
            word          = '0;
            word.valid    = 1'b1;
            word.fs       = row == 0 && col == 0 && w == 0;
            word.row      = fzo_row_t'(row);
            word.col      = fzo_col_t'(col);
            word.word_idx = fzo_word_idx_t'(w);
            for (int b = 0; b < 4; b++) begin
              fzo_lane_mark_t mark;
              make_byte(f, row, col, 4 * w + b, data, mark);
              word.data[31-8*b-:8] = data;
              word.mark[b]         = mark;
            end
            word_in = word;
          end
        end
      end
    end
    @(negedge clk);
    word_in = '0;
    repeat (4 * LATENCY) @(negedge clk);

    // Path status of the TU-3 record
    win_access(1, 0, 'h1400 + slot_tu3, 0, rdata, err);
    $display("record %0d status %h", slot_tu3, rdata);
    if (err || rdata[7:0] != C2_VC3 || !rdata[8] || !rdata[17] || rdata[16])
      fail($sformatf("record %0d status %h", slot_tu3, rdata));
    win_access(1, 0, 'h1400 + slot_tug2, 0, rdata, err);
    if (err || rdata != 0) fail($sformatf("record %0d status %h", slot_tug2, rdata));

    $display("record %0d: %0d pointer reports (%0d in AIS), %0d G1 records, B3 %0d of %0d",
             slot_tu3, ptr_reports, ais_reports, g1_reports, bip_sum, bip_expected);
    $display("record %0d: %0d records", PATH_AU4, au4_reports);
    if (ptr_reports < frames - 2 || g1_reports < frames - WARM - 1 || ptr_q.size() > 1
        || g1_q.size() > 1)
      fail("records missing");
    if (ais_reports != AIS_TO - AIS_FROM - 1) fail("AIS reports");
    if (bip_expected == 0 || bip_sum != bip_expected) fail("B3 total");
    if (au4_reports < 2 * frames - 2) fail("AU-4 records missing");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
