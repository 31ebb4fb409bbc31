// =============================================================================
// tb_hpm_drive.svh : stream driver, monitor, host tasks and test programs
// =============================================================================

// ===========================================================================
// Structure
// ===========================================================================

function automatic fzo_conc_e conc_of(int sts3_num);
  case (sts3_num)
    1:       return CONC_3C;
    4:       return CONC_12C;
    16:      return CONC_48C;
    default: return CONC_192C;
  endcase
endfunction

// Group of n STS-3s headed by STS-3 group g, all in the head's lane
function automatic void make_group(int g, int n);
  int stride = STS_NUM / (3 * n);
  int p = STS_NUM + g;
  path_used[p] = 1;
  path_conc[p] = conc_of(n);
  for (int j = 0; j < n; j++) begin
    for (int k = 0; k < 3; k++) begin
      int s = g + j * stride + k * (STS_NUM / 3);
      path_used[s] = 0;
      slot_kind[s] = (j == 0 && k == 0) ? 1 : 2;
      slot_path[s] = p;
      slot_conc[s] = conc_of(n);
    end
  end
endfunction

function automatic void make_structure(string kind);
  for (int p = 0; p < PATH_NUM; p++) path_used[p] = 0;
  for (int s = 0; s < STS_NUM; s++) begin
    slot_kind[s] = 0;
    slot_path[s] = s;
    slot_conc[s] = CONC_1;
    path_used[s] = 1;
    path_conc[s] = CONC_1;
  end
  if (kind == "mix") begin
    make_group(0, STS_NUM / 12);
    make_group(1, 4);
    make_group(2, 1);
    make_group(3, 1);
    make_group(6, 1);
  end else if (kind == "mix12") begin
    make_group(1, 1);
    make_group(3, 1);
  end else if (kind == "all") begin
    make_group(0, STS_NUM / 3);
  end
endfunction

// ===========================================================================
// Transmit programs
// ===========================================================================

function automatic byte unsigned printable();
  return byte'(8'h20 + ($urandom % 95));
endfunction

function automatic void make_trace(int p, bit long_form);
  for (int i = 0; i < 64; i++) tx_trace[p][i] = 0;
  if (!long_form) begin
    tx_trace[p][0] = 8'h80;
    for (int i = 1; i < 16; i++) tx_trace[p][i] = printable();
    tx_trace[p][0] = 8'h80 | byte'(crc7_msg(tx_trace[p]));
  end else begin
    for (int i = 0; i < 62; i++) tx_trace[p][i] = printable();
    tx_trace[p][62] = 8'h0D;
    tx_trace[p][63] = 8'h0A;
  end
endfunction

function automatic byte unsigned pick_c2();
  case ($urandom % 8)
    0:       return 8'h00;
    1:       return 8'h01;
    2:       return 8'h02;
    3:       return 8'hFF;
    4:       return byte'(8'hE1 + ($urandom % 28));
    5:       return 8'h13;
    6:       return 8'h12;
    default: return byte'($urandom);
  endcase
endfunction

int           restruct_frame;
int           script_path = 0;
byte unsigned tx_buf          [PATH_NUM][64];
byte unsigned tx_x            [PATH_NUM][64];
byte unsigned tx_y            [PATH_NUM][64];
int           tx_msg          [PATH_NUM];
byte unsigned g1_byte         [PATH_NUM];

// Directed sequences for path script_path, by VC number
function automatic int script_c2(int vc);
  if (vc <= 10) return 8'h13;
  if (vc <= 14) return 8'h00;  // 4 frames: not accepted
  if (vc <= 20) return 8'h13;
  if (vc <= 25) return 8'h00;  // 5 frames: accepted at 25
  return 8'h13;  // accepted again at 30
endfunction

function automatic int script_rdi(int vc, int persist);
  int start2 = 20 + persist;
  if (vc >= 5 && vc < 5 + persist - 1) return 1;  // persist-1 frames
  if (vc >= start2 && vc < start2 + 3 * persist) return 1;
  return 0;
endfunction

function automatic void vc_program(int p);
  int len = cfg_m[p].j1_64 ? 64 : 16;
  vc_num[p]++;

  // B3 errors
  tx_b3_err[p] = 0;
  if (($urandom % 1000) < b3_rate) begin
    int           bits = 1 + ($urandom % 8);
    byte unsigned mask = 0;
    while (popcount(mask) < bits) mask[$urandom%8] = 1'b1;
    tx_b3_err[p] = mask;
  end

  // C2
  if (c2_mode == 1) begin
    if (p == script_path) tx_c2[p] = byte'(script_c2(vc_num[p]));
    else begin
      if (tx_c2_run[p] <= 0) begin
        tx_c2[p]     = pick_c2();
        tx_c2_run[p] = 1 + ($urandom % 9);
      end
      tx_c2_run[p]--;
    end
  end

  // G1
  if (g1_mode != 0) begin
    int           persist = sdh ? 5 : 10;
    byte unsigned rei = byte'($urandom % 16);
    byte unsigned code;
    if (p == script_path) code = byte'(script_rdi(vc_num[p], persist) ? 3'b100 : 3'b000);
    else begin
      if (tx_g1_run[p] <= 0) begin
        tx_g1[p]     = byte'($urandom % 8);
        tx_g1_run[p] = 1 + ($urandom % (2 * persist + 2));
      end
      tx_g1_run[p]--;
      code = tx_g1[p];
    end
    tx_g1[p]     = tx_g1[p];
    tx_g1_run[p] = tx_g1_run[p];
    g1_byte[p]   = byte'((rei << 4) | (code << 1) | ($urandom % 2));
  end

  // J1 changes: a new message or a one-frame byte error
  if (j1_mode == 1 && p != script_path && tx_tpos[p] == 0 && ($urandom % 8) == 0) begin
    make_trace(p, len == 64);
  end

  // message programs, chosen at the first byte of each message
  if (tx_tpos[p] == 0) begin
    if (test_name == "xyx") begin
      tx_trace[p] = (tx_msg[p] >= 4 && tx_msg[p] < 7) ? tx_y[p] : tx_x[p];
    end
    tx_buf[p] = tx_trace[p];
    if (test_name == "crc") begin
      if (p == script_path && tx_msg[p] >= 4) begin
        // a steady message with a wrong CRC must never be accepted
        tx_buf[p] = tx_y[p];
        tx_buf[p][0] ^= 8'h01;
      end else if (p != script_path && ($urandom % 3) == 0) begin
        int at = $urandom % 16;
        tx_buf[p][at] ^= byte'(1 << ($urandom % 7));
      end else if (p != script_path && ($urandom % 8) == 0) begin
        make_trace(p, 0);
        tx_buf[p] = tx_trace[p];
      end
    end
    tx_msg[p]++;
  end
endfunction


// ===========================================================================
// Word builder with the reference model in stream order
// ===========================================================================

bit j1_error_next[PATH_NUM];

localparam int COLLIDE_POS = 5;
int     collide_path  [LANE_NUM];
longint collide_access[LANE_NUM];
event   collide_ev    [LANE_NUM];
bit     collide_dirty [LANE_NUM];
int     crc_total = 0;
int     collide_new = 0;
longint swap_access   [LANE_NUM];
bit     swap_pending  [LANE_NUM];
event   swap_ev       [LANE_NUM];
int     swap_reads_old = 0;
int     swap_reads_new = 0;
int     collide_old = 0;
bit     path_cleared  [PATH_NUM];

function automatic void model_conc(int p, fzo_conc_e conc);
  if (m[p].conc != int'(conc)) begin
    byte unsigned acc_keep          [64];
    byte unsigned cand_keep         [64];
    bit           m64 = m[p].mode64;
    acc_keep  = m[p].acc;
    cand_keep = m[p].cand;
    model_clear_path(p);
    m[p].acc    = acc_keep;
    m[p].cand   = cand_keep;
    m[p].mode64 = m64;
    m[p].conc   = int'(conc);
  end
endfunction

function automatic void build_word(int row, int col, int w, longint unsigned stamp,
                                   output fzo_rx_word_t word);
  word          = '0;
  word.valid    = 1'b1;
  word.fs       = row == 0 && col == 0 && w == 0;
  word.row      = fzo_row_t'(row);
  word.col      = fzo_col_t'(col);
  word.word_idx = fzo_word_idx_t'(w);
  for (int l = 0; l < LANE_NUM; l++) begin
    int             s = 4 * w + l;
    int             p = slot_path[s];
    fzo_lane_mark_t mk = '0;
    byte unsigned   r = byte'($urandom);
    bit             normal = tx_state[p] == PTR_NORM;
    int             poh = -1;
    bit             rep;
    model_t         prior;
    int             g1_rei = 0;

    mk.conc        = slot_conc[s];
    mk.conc_member = slot_kind[s] == 2;
    mk.ptr_state   = (slot_kind[s] == 2 && normal) ? PTR_CONC : tx_state[p];
    mk.ho_srv_fail = tx_srv[p];
    mk.mf_valid    = tx_mf[p];
    mk.path        = fzo_path_t'(p);
    if (row == 3 && col < 3) begin
      mk.hptr     = 1'b1;
      mk.hptr_idx = 2'(col);
    end
    if (row == 3 && col == 2 && slot_kind[s] != 2) begin
      mk.ptr_inc = tx_inc[p];
      mk.ptr_dec = tx_dec[p];
    end
    if (col >= 3 && normal) begin
      mk.spe = 1'b1;
      if (slot_kind[s] != 2) begin
        int k = (row * 87 + col - 3 - 261 + SPE_LEN) % SPE_LEN;
        int d = (k - path_ptr[p] + SPE_LEN) % SPE_LEN;
        if (d % 87 == 0) begin
          poh        = d / 87;
          mk.hopoh   = 1'b1;
          mk.poh_row = 4'(poh);
          mk.hoj1    = poh == 0;
        end
      end
    end

    // transmitted overhead
    case (poh)
      0: begin
        int len = cfg_m[p].j1_64 ? 64 : 16;
        vc_program(p);
        r = tx_buf[p][tx_tpos[p]];
        if (j1_mode == 1 && ($urandom % 64) == 0) r = r ^ 8'h04;
        if (test_name == "collide" && p == collide_path[l] && tx_tpos[p] == COLLIDE_POS) begin
          collide_access[l] = longint'(stamp) + 3;
          ->collide_ev[l];
        end
        if (test_name == "xyx" && p == collide_path[l] && tx_tpos[p] == len - 1) begin
          swap_access[l] = longint'(stamp) + 3;
          swap_pending[l] = 1;
        end
        tx_tpos[p] = (tx_tpos[p] + 1) % len;
      end
      1:       r = bip_prev[p] ^ byte'(tx_b3_err[p]);
      2:       r = tx_c2[p];
      3:       r = (g1_mode != 0) ? g1_byte[p] : tx_g1[p];
      default: ;
    endcase
    word.data[DATA_W-1-8*l-:8] = r;
    word.mark[l]               = mk;

    // B3 sums of the bench
    if (mk.spe) begin
      if (mk.hoj1) begin
        bip_prev[p] = bip_cur[p];
        prev_ok[p]  = j1_seen[p] >= 1;
        j1_seen[p]++;
        bip_cur[p] = r;
      end else bip_cur[p] ^= r;
    end

    // path overhead and pointer reports through the model, a new structure
    // clears the record first
    rep = row == 3 && col == 3 && slot_kind[s] != 2;
    if (rep || poh >= 0 && poh <= 3) begin
      prior = m[p];
      model_conc(p, mk.conc);
    end
    case (poh)
      0:       model_j1(p, r, longint'(stamp) + 3);
      1: begin
        int bits = popcount(r ^ bip_prev[p]);
        m[p].b3_valid = prev_ok[p];
        m[p].b3_cnt   = bits;
      end
      2:       model_c2(p, r);
      3: begin
        int rei = r >> 4;
        if (rei > 8) rei = 0;
        model_g1(p, r);
        g1_rei = rei;
      end
      default: ;
    endcase
    // interrupt sources that change at this byte
    if (rep || poh >= 0 && poh <= 3) begin
      irq_exp[0] |= m[p].uneq != prior.uneq;
      irq_exp[1] |= m[p].plm != prior.plm;
      irq_exp[2] |= m[p].tim != prior.tim;
      irq_exp[3] |= m[p].vcais != prior.vcais;
      irq_exp[4] |= m[p].pdi != prior.pdi;
      irq_exp[5] |= m[p].rdi != prior.rdi;
      irq_exp[6] |= {m[p].rdis, m[p].rdic, m[p].rdip} != {prior.rdis, prior.rdic, prior.rdip};
      irq_exp[7] |= m[p].c2_acc != prior.c2_acc || m[p].c2_valid != prior.c2_valid;
    end
    if (rep || poh == 3) begin
      fzo_event_t ev = '0;
      ev.valid  = 1'b1;
      ev.layer  = LAYER_HP;
      ev.chan   = fzo_chan_t'(p);
      ev.prov   = '{
          erdi_en: cfg_m[p].erdi_en,
          plm_ais: fzo_ais_mode_e'(cfg_m[p].plm_ais),
          uneq_ais: fzo_ais_mode_e'(cfg_m[p].uneq_ais),
          tim_ais: fzo_ais_mode_e'(cfg_m[p].tim_ais),
          nim: cfg_m[p].nim
      };
      ev.defect = model_defects(p, mk.ptr_state, mk.ho_srv_fail);
      if (rep) begin
        ev.pj_inc = {1'b0, tx_inc[p]};
        ev.pj_dec = {1'b0, tx_dec[p]};
      end
      if (poh == 3) begin
        ev.bip_valid = m[p].b3_valid;
        ev.bip_err   = m[p].b3_valid ? fzo_cnt_t'(m[p].b3_cnt) : '0;
        ev.rei_valid = 1'b1;
        ev.rei       = fzo_cnt_t'(g1_rei);
        if (m[p].b3_valid) begin
          bip_records++;
          bip_errors += m[p].b3_cnt;
        end
        m[p].b3_valid = 0;
      end
      push_rec(l, ev, stamp);
    end
  end
endfunction

// ===========================================================================
// Monitor
// ===========================================================================

fzo_rx_word_t word_hist      [WORD_LATENCY+1];
int           def_seen       [         DEF_W];
int           pj_seen = 0;
int           need_mask = 0;
event         burst_ev;
bit           monitor_on = 0;

always @(negedge clk) begin
  if (monitor_on && rst_n) begin
    for (int l = 0; l < LANE_NUM; l++) begin
      if (events[l].valid) begin
        exp_rec_t e;
        if (exp_q[l].size() == 0) begin
          $fatal(1, "TEST FAILED: unexpected record lane %0d chan %0d at %0d", l, events[l].chan,
                 cyc);
        end
        e = exp_q[l].pop_front();
        if (events[l] !== e.ev || cyc != e.stamp) begin
          $display("expected chan %0d def %h bip %0d/%0d rei %0d/%0d pj %0d/%0d at %0d", e.ev.chan,
                   e.ev.defect, e.ev.bip_valid, e.ev.bip_err, e.ev.rei_valid, e.ev.rei,
                   e.ev.pj_inc, e.ev.pj_dec, e.stamp);
          $display("got      chan %0d def %h bip %0d/%0d rei %0d/%0d pj %0d/%0d at %0d",
                   events[l].chan, events[l].defect, events[l].bip_valid, events[l].bip_err,
                   events[l].rei_valid, events[l].rei, events[l].pj_inc, events[l].pj_dec, cyc);
          $fatal(1, "TEST FAILED: record mismatch on lane %0d", l);
        end
        rec_count++;
        for (int b = 0; b < DEF_W; b++) def_seen[b] += events[l].defect[b];
        pj_seen += events[l].pj_inc[0] + events[l].pj_dec[0];
      end else if (exp_q[l].size() != 0 && exp_q[l][0].stamp < cyc) begin
        $fatal(1, "TEST FAILED: missing record lane %0d chan %0d due %0d", l, exp_q[l][0].ev.chan,
               exp_q[l][0].stamp);
      end
    end
    if (word_out !== word_hist[WORD_LATENCY]) begin
      $fatal(1, "TEST FAILED: stream word changed at %0d", cyc);
    end
  end
  for (int i = WORD_LATENCY; i > 0; i--) word_hist[i] = word_hist[i-1];
end

// ===========================================================================
// Scrub coverage
// ===========================================================================

localparam int ENTRY_NUM = STS_NUM / 3;

bit scrub_seen [LANE_NUM][ENTRY_NUM];
int scrub_frames = 0;
bit scrub_check = 0;

always @(posedge clk) begin
  if (dut.g_lane[0].u_lane.scrub_fire_q1) scrub_seen[0][dut.g_lane[0].u_lane.rd_entry] = 1;
  if (dut.g_lane[1].u_lane.scrub_fire_q1) scrub_seen[1][dut.g_lane[1].u_lane.rd_entry] = 1;
  if (dut.g_lane[2].u_lane.scrub_fire_q1) scrub_seen[2][dut.g_lane[2].u_lane.rd_entry] = 1;
  if (dut.g_lane[3].u_lane.scrub_fire_q1) scrub_seen[3][dut.g_lane[3].u_lane.rd_entry] = 1;
end

// Every record is scrubbed at least once in every frame with idle cycles
task automatic scrub_frame_check();
  if (scrub_check) begin
    for (int l = 0; l < LANE_NUM; l++) begin
      for (int e = 0; e < ENTRY_NUM; e++) begin
        if (!scrub_seen[l][e]) $fatal(1, "TEST FAILED: lane %0d entry %0d not scrubbed in a frame", l, e);
      end
    end
    scrub_frames++;
  end
  foreach (scrub_seen[l, e]) scrub_seen[l][e] = 0;
  scrub_check = gaps && monitor_on;
endtask

// ===========================================================================
// Host window
// ===========================================================================

int ack_max = 0;
int ack_traffic_max = 0;
bit traffic_read = 0;
bit host_busy = 0;
longint unsigned ack_cycle;

function automatic int cfg_word(cfg_t c);
  return {
    10'd0, c.plm_ais, c.uneq_ais, c.tim_ais, c.exp_c2, 3'd0, c.lom_en, c.erdi_en, c.tim_en, c.j1_64,
    c.nim
  };
endfunction

task automatic win_access(bit write, int addr, int wdata, output int rdata, output bit err);
  int waited = 0;
  while (host_busy) @(negedge clk);
  host_busy     = 1;
  win_req.req   = 1'b1;
  win_req.write = write;
  win_req.addr  = WIN_AW'(addr);
  win_req.wdata = wdata;
  win_req.wstrb = 4'hF;
  do begin
    @(negedge clk);
    if (!init_busy) waited++;
    if (waited > ACK_BOUND) $fatal(1, "TEST FAILED: no ack for address %h", addr);
  end while (!win_rsp.ack);
  ack_cycle = cyc;
  rdata = win_rsp.rdata;
  err   = win_rsp.err;
  // the request stays up through the acknowledge cycle, as the host block does
  @(negedge clk);
  win_req = '0;
  if (waited > ack_max) ack_max = waited;
  if (traffic_read && waited > ack_traffic_max) ack_traffic_max = waited;
  host_busy = 0;
endtask

task automatic win_write(int addr, int wdata);
  int rd;
  bit err;
  win_access(1, addr, wdata, rd, err);
  if (err) $fatal(1, "TEST FAILED: write error at %h", addr);
endtask

task automatic win_read(int addr, output int rdata);
  bit err;
  win_access(0, addr, 0, rdata, err);
  if (err) $fatal(1, "TEST FAILED: read error at %h", addr);
endtask

task automatic write_cfg(int p, cfg_t c);
  win_write('h1000 + p, cfg_word(c));
  cfg_m[p] = c;
endtask

task automatic write_expected(int p);
  for (int w = 0; w < 16; w++) begin
    win_write('h2000 + 16 * p + w, {exp_m[p][4*w], exp_m[p][4*w+1], exp_m[p][4*w+2], exp_m[p][4*w+3]
              });
  end
endtask

// ===========================================================================
// Stream
// ===========================================================================

task automatic idle(int n);
  repeat (n) begin
    word_in      = '0;
    word_hist[0] = word_in;
    @(negedge clk);
  end
endtask

function automatic bit column_sent(int col);
  if (!sparse) return 1;
  return col < 7;
endfunction

task automatic core_reset();
  rst_n      = 1'b0;
  monitor_on = 0;
  for (int l = 0; l < LANE_NUM; l++) exp_q[l].delete();
  word_in = '0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
endtask

bit trace_all;
int trace_reset_reads = 0;
int accepted_before_reset = 0;

task automatic after_reset_checks();
  int rd;
  // first cycle after reset: configuration answers at once, status after the sweep
  win_read('h1000, rd);
  if (rd != 32'h0100) $fatal(1, "TEST FAILED: configuration after reset %h", rd);
  win_read('h1400, rd);
  if (rd != 0) $fatal(1, "TEST FAILED: status after reset %h", rd);
  if (init_busy) $fatal(1, "TEST FAILED: status read answered during the sweep");
  // every expected and accepted trace word reads 0 until it is written
  for (int p = 0; p < PATH_NUM; p++) begin
    if (!trace_all && !(p == 0 || p == 1 || p == PATH_NUM / 2 + 1 || p == PATH_NUM - 1)) continue;
    for (int w = 0; w < 16; w++) begin
      win_read('h2000 + 16 * p + w, rd);
      if (rd != 0) $fatal(1, "TEST FAILED: expected trace of path %0d word %0d after reset %h", p, w, rd);
      win_read('h3000 + 16 * p + w, rd);
      if (rd != 0) $fatal(1, "TEST FAILED: accepted trace of path %0d word %0d after reset %h", p, w, rd);
      trace_reset_reads += 2;
    end
  end
  // unmapped, out-of-range and read-only locations answer with err
  begin
    bit err;
    int bad_addr[5] = '{'h0003, 'h1000 + PATH_NUM, 'h3000 + 16 * PATH_NUM, 'h4000, 'h0800};
    foreach (bad_addr[i]) begin
      win_access(0, bad_addr[i], 0, rd, err);
      if (!err) $fatal(1, "TEST FAILED: no error for address %h", bad_addr[i]);
    end
    win_access(1, 'h1400, 32'h1234, rd, err);
    if (!err) $fatal(1, "TEST FAILED: status write accepted");
    win_access(1, 'h3000, 32'h1234, rd, err);
    if (!err) $fatal(1, "TEST FAILED: accepted trace write accepted");
  end
endtask

task automatic run_frame(int f);
  int reset_row = -1;
  int reset_col = 0;
  scrub_frame_check();
  if (f == reset_frame) begin
    reset_row = $urandom % 9;
    reset_col = $urandom % 90;
  end
  for (int row = 0; row < 9; row++) begin
    for (int col = 0; col < 90; col++) begin
      if (row == reset_row && col == reset_col) begin
        for (int p = 0; p < PATH_NUM; p++) accepted_before_reset += m[p].j1_valid;
        scrub_check = 0;
        core_reset();
        model_reset();
        after_reset_checks();
        while (init_busy) @(negedge clk);
        // the reset cleared the IRQ mask
        win_write('h0001, 'h1FF);
        setup_config();
        idle(8);
        monitor_on = 1;
      end
      if (!column_sent(col)) continue;
      for (int w = 0; w < WPC; w++) begin
        fzo_rx_word_t word;
        while (gaps && ($urandom % 100) < 19) begin
          word_in      = '0;
          word_hist[0] = word_in;
          @(negedge clk);
        end
        if (row == 3 && col == 2 && w == 0)->burst_ev;
        build_word(row, col, w, cyc, word);
        for (int l = 0; l < LANE_NUM; l++) begin
          if (swap_pending[l]) begin
            swap_pending[l] = 0;
            ->swap_ev[l];
          end
        end
        word_in      = word;
        word_hist[0] = word;
        @(negedge clk);
      end
    end
  end
endtask

// ===========================================================================
// Channel clears
// ===========================================================================

function automatic void model_clear(int p);
  model_t prior = m[p];
  model_clear_path(p);
  irq_exp[0] |= m[p].uneq != prior.uneq;
  irq_exp[1] |= m[p].plm != prior.plm;
  irq_exp[2] |= m[p].tim != prior.tim;
  irq_exp[3] |= m[p].vcais != prior.vcais;
  irq_exp[4] |= m[p].pdi != prior.pdi;
  irq_exp[5] |= m[p].rdi != prior.rdi;
  irq_exp[6] |= {m[p].rdis, m[p].rdic, m[p].rdip} != {prior.rdis, prior.rdic, prior.rdip};
  irq_exp[7] |= m[p].c2_acc != prior.c2_acc || m[p].c2_valid != prior.c2_valid;
  path_cleared[p] = 1;
endfunction

// One clear on each bus for one cycle, while the stream pauses
task automatic post_clear(fzo_clr_kind_e kind, int slot, int group);
  fzo_clr_t c = '0;
  c.valid = 1'b1;
  c.kind  = kind;
  c.slot  = fzo_slot_t'(slot);
  c.group = 3'(group);
  if (kind == CLR_STS3) hpi_clr = c;
  else lpi_clr = c;
  @(negedge clk);
  hpi_clr = '0;
  lpi_clr = '0;
  case (kind)
    CLR_STS3: begin
      for (int k = 0; k < 3; k++) model_clear(slot + k * (STS_NUM / 3));
      model_clear(STS_NUM + slot);
    end
    CLR_TUG3: model_clear(slot);
    default:  ;
  endcase
endtask

// ===========================================================================
// Test setup and checks
// ===========================================================================

bit erdi_all;
bit tim_all;
bit j1_64_all;

task automatic setup_config();
  for (int p = 0; p < PATH_NUM; p++) begin
    cfg_t c = cfg_m[p];
    if (!path_used[p]) continue;
    c.erdi_en = erdi_all;
    c.tim_en  = tim_all;
    c.j1_64   = j1_64_all;
    c.nim     = (test_name == "c2") ? ($urandom % 2) : 0;
    c.exp_c2  = (test_name == "c2") ? pick_c2() : 8'h01;
    c.tim_ais = 2'($urandom);
    c.uneq_ais = 2'($urandom);
    c.plm_ais = 2'($urandom);
    c.lom_en  = h3_mode == 1 && ($urandom % 2) == 1;
    if (c != cfg_m[p]) write_cfg(p, c);
    if (tim_all) begin
      for (int i = 0; i < 64; i++) exp_m[p][i] = tx_trace[p][i];
      if ((p % 3) == 1) begin
        flip_pos[p] = $urandom % (j1_64_all ? 64 : 16);
        exp_m[p][flip_pos[p]] ^= 8'h01;
      end
      write_expected(p);
    end
  end
endtask

int rewrite_vc[PATH_NUM];
int rewrite_pos[PATH_NUM];
int flip_pos[PATH_NUM];

task automatic frame_hook(int f);
  // groups dissolve into STS-1s, the pointer interpreter posts one clear per
  // STS-3 group that changes
  if (restruct_frame >= 0 && f == restruct_frame) begin
    fzo_conc_e old_conc[STS_NUM];
    idle(8);
    for (int s = 0; s < STS_NUM; s++) old_conc[s] = slot_conc[s];
    make_structure("sts1");
    for (int g = 0; g < STS_NUM / 3; g++) begin
      bit changed = 0;
      for (int k = 0; k < 3; k++) changed |= old_conc[g+k*(STS_NUM/3)] != slot_conc[g+k*(STS_NUM/3)];
      if (changed) post_clear(CLR_STS3, g, 0);
    end
    idle(8);
  end

  // random clears, tributary group clears must change nothing
  if (clr_rate > 0 && ($urandom % 1000) < clr_rate) begin
    idle(8);
    case ($urandom % 3)
      0:       post_clear(CLR_STS3, $urandom % (STS_NUM / 3), 0);
      1:       post_clear(CLR_TUG3, $urandom % STS_NUM, 0);
      default: post_clear(CLR_VTG, $urandom % STS_NUM, $urandom % 7);
    endcase
    idle(8);
  end

  // put back the expected word changed at the last collision
  for (int l = 0; l < LANE_NUM; l++) begin
    if (collide_dirty[l]) begin
      int p = collide_path[l];
      idle(8);
      for (int i = 4; i < 8; i++) exp_m[p][i] = tx_x[p][i];
      win_write('h2000 + 16 * p + 1, {exp_m[p][4], exp_m[p][5], exp_m[p][6], exp_m[p][7]});
      collide_dirty[l] = 0;
      idle(8);
    end
  end

  // rewrite every mismatching expected trace, TIM must clear at the next J1
  if (test_name == "tim" && f == frames * 2 / 3) begin
    idle(8);
    for (int p = 0; p < PATH_NUM; p++) begin
      if (!path_used[p] || (p % 3) != 1) continue;
      if (!m[p].tim) $fatal(1, "TEST FAILED: path %0d not in TIM before the rewrite", p);
      for (int i = 0; i < 64; i++) exp_m[p][i] = tx_trace[p][i];
      write_expected(p);
      rewrite_vc[p]  = vc_num[p];
      rewrite_pos[p] = tx_tpos[p];
    end
    idle(8);
  end

  // random configuration changes while the stream pauses
  if (cfg_rate > 0 && ($urandom % 1000) < cfg_rate) begin
    int   p;
    cfg_t c;
    idle(8);
    do p = $urandom % PATH_NUM; while (!path_used[p]);
    c = cfg_m[p];
    case ($urandom % 4)
      0:       c.nim = ~c.nim;
      1:       c.exp_c2 = pick_c2();
      2:       c.erdi_en = ~c.erdi_en;
      default: c.tim_en = ~c.tim_en;
    endcase
    if (test_name == "j1" && ($urandom % 4) == 0) begin
      // rewrite the expected trace to the received one, TIM clears at the next J1
      for (int i = 0; i < 64; i++) exp_m[p][i] = tx_trace[p][i];
      write_expected(p);
    end
    write_cfg(p, c);
    idle(8);
  end

  // pointer states for the H3 records
  if (h3_mode == 1) begin
    for (int p = 0; p < PATH_NUM; p++) begin
      int pick = $urandom % 20;
      tx_mf[p] = ($urandom % 4) != 0;
      tx_inc[p]   = 0;
      tx_dec[p]   = 0;
      tx_state[p] = PTR_NORM;
      tx_srv[p]   = 0;
      case (pick)
        0: begin
          tx_state[p] = PTR_AIS;
          tx_srv[p]   = 1;
        end
        1: begin
          tx_state[p] = PTR_LOP;
          tx_srv[p]   = 1;
        end
        2:       tx_state[p] = PTR_INIT;
        3:       tx_inc[p] = 1;
        4:       tx_dec[p] = 1;
        default: ;
      endcase
    end
  end
endtask

task automatic final_checks();
  int rd;
  idle(40);
  win_read('h0000, rd);
  if (reset_frame < 0 && rd != int'(irq_exp))
    $fatal(1, "TEST FAILED: IRQ changes %h, expected %h", rd, irq_exp);
  if (irq != |(rd[8:0] & 9'h1FF)) $fatal(1, "TEST FAILED: irq output %0d", irq);
  win_write('h0000, rd);
  win_read('h0000, rd);
  if (rd != 0) $fatal(1, "TEST FAILED: IRQ changes not cleared %h", rd);
  if (irq) $fatal(1, "TEST FAILED: irq output after the clear");
  for (int l = 0; l < LANE_NUM; l++) begin
    if (exp_q[l].size() != 0) $fatal(1, "TEST FAILED: %0d records missing", exp_q[l].size());
  end
  for (int p = 0; p < PATH_NUM; p++) begin
    logic [31:0] want;
    // a cleared record outside the structure is held at its initial state
    if (!path_used[p] && path_cleared[p]) begin
      win_read('h1400 + p, rd);
      if (rd != 0) $fatal(1, "TEST FAILED: cleared path %0d outside the structure reads %h", p, rd);
      win_read('h1800 + p, rd);
      if (rd != 0) $fatal(1, "TEST FAILED: cleared path %0d counts %0d CRC errors", p, rd);
      cleared_checked++;
    end
    if (!path_used[p]) continue;
    want = '0;
    want[7:0] = m[p].c2_acc;
    want[8] = m[p].c2_valid;
    want[9] = m[p].j1_valid;
    want[12:10] = 3'(m[p].g1_acc);
    want[15:13] = 3'(m[p].conc);
    want[26:16] = {
      m[p].rdip, m[p].rdic, m[p].rdis, m[p].rdi, m[p].pdi, m[p].vcais, m[p].tim, m[p].plm, m[p].uneq
    };
    win_read('h1000 + p, rd);
    if (rd != cfg_word(cfg_m[p]))
      $fatal(1, "TEST FAILED: configuration of path %0d reads %h", p, rd);
    win_read('h1800 + p, rd);
    if (rd != m[p].crc_errors % 65536)
      $fatal(1, "TEST FAILED: CRC errors of path %0d read %0d, expected %0d", p, rd, m[p].crc_errors);
    crc_total += m[p].crc_errors;
    if (p % 5 == 0) begin
      for (int w = 0; w < 16; w++) begin
        win_read('h2000 + 16 * p + w, rd);
        if (rd != {exp_m[p][4*w], exp_m[p][4*w+1], exp_m[p][4*w+2], exp_m[p][4*w+3]})
          $fatal(1, "TEST FAILED: expected trace of path %0d word %0d reads %h", p, w, rd);
      end
    end
    win_read('h1400 + p, rd);
    if (rd != want) $fatal(1, "TEST FAILED: status of path %0d %h, expected %h", p, rd, want);
    // a 16-byte trace holds words 0 to 3, and words 4 to 15 of buffers that
    // never held a 64-byte message read 0, as does a trace never accepted
    if (m[p].j1_valid) begin
      for (int w = 0; w < (cfg_m[p].j1_64 ? 16 : 4); w++) begin
        win_read('h3000 + 16 * p + w, rd);
        if (rd != {m[p].acc[4*w], m[p].acc[4*w+1], m[p].acc[4*w+2], m[p].acc[4*w+3]})
          $fatal(1, "TEST FAILED: accepted trace of path %0d word %0d", p, w);
      end
      if (!j1_64_all) begin
        for (int w = 4; w < 16; w++) begin
          win_read('h3000 + 16 * p + w, rd);
          if (rd != 0) $fatal(1, "TEST FAILED: accepted trace of path %0d word %0d reads %h", p, w, rd);
        end
      end
    end else if (!path_cleared[p] && restruct_frame < 0 && clr_rate == 0) begin
      for (int w = 0; w < 16; w++) begin
        win_read('h3000 + 16 * p + w, rd);
        if (rd != 0)
          $fatal(1, "TEST FAILED: trace of path %0d never accepted, word %0d reads %h", p, w, rd);
      end
    end
  end
endtask

int cleared_checked = 0;

// Acceptance message numbers from the trace programs alone: with the first
// whole message numbered 1, X is accepted at 3, Y after three messages and X
// again after three more, never earlier.
task automatic xyx_checks();
  int want[$] = j1_64_all ? '{3, 6, 9} : '{3, 7, 10};
  int checked = 0;
  for (int p = 0; p < PATH_NUM; p++) begin
    if (!path_used[p]) continue;
    if (j1_accepts[p].size() < 3 || j1_accepts[p][0:2] != want)
      $fatal(1, "TEST FAILED: path %0d accepted at messages %p, expected %p", p, j1_accepts[p], want);
    checked++;
  end
  $display("FIGURE hpm_xyx_paths %0d", checked);
endtask

// A message with a wrong CRC is never accepted and is counted every time
task automatic crc_checks();
  int sp = script_path;
  if (j1_accepts[sp].size() != 1 || j1_accepts[sp][0] != 3)
    $fatal(1, "TEST FAILED: path %0d accepted at messages %p", sp, j1_accepts[sp]);
  if (m[sp].crc_errors < j1_msg_num[sp] - 4)
    $fatal(1, "TEST FAILED: path %0d counted %0d CRC errors in %0d messages", sp, m[sp].crc_errors,
           j1_msg_num[sp]);
  $display("FIGURE hpm_crc_errors %0d", crc_total);
endtask

// TIM clears at the end of the first message whose bytes all met the new
// expected trace from the mismatching position on
task automatic tim_checks();
  int len = j1_64_all ? 64 : 16;
  for (int p = 0; p < PATH_NUM; p++) begin
    int want;
    if (!path_used[p] || (p % 3) != 1) continue;
    want = rewrite_vc[p] + len - rewrite_pos[p];
    if (flip_pos[p] < rewrite_pos[p]) want += len;
    if (tim_clear_vc[p] != want)
      $fatal(
          1,
          "TEST FAILED: TIM of path %0d cleared at VC %0d, expected %0d (rewrite after VC %0d)",
          p,
          tim_clear_vc[p],
          want,
          rewrite_vc[p]
      );
  end
endtask

// Directed persistence figures, computed from the standard's counts
task automatic script_checks();
  int persist = sdh ? 5 : 10;
  int sp = script_path;
  if (c2_mode == 1) begin
    if (c2_accept_vc[sp] != 30)
      $fatal(1, "TEST FAILED: C2 re-accepted at VC %0d", c2_accept_vc[sp]);
  end
  if (g1_mode != 0 && !erdi_all) begin
    int start2 = 20 + persist;
    if (rdi_declare_vc[sp] != start2 + persist - 1)
      $fatal(
          1,
          "TEST FAILED: RDI declared at VC %0d, expected %0d",
          rdi_declare_vc[sp],
          start2 + persist - 1
      );
    if (frames > start2 + 4 * persist && rdi_clear_vc[sp] != start2 + 4 * persist - 1)
      $fatal(
          1,
          "TEST FAILED: RDI cleared at VC %0d, expected %0d",
          rdi_clear_vc[sp],
          start2 + 4 * persist - 1
      );
  end
endtask

// ===========================================================================
// Timed host accesses
// ===========================================================================

// Expected-trace writes that meet the J1 byte of the same path
task automatic collide_writer(int lane);
  forever begin
    int           p;
    int           d;
    byte unsigned w[4];
    @(collide_ev[lane]);
    p = collide_path[lane];
    d = int'($urandom % 9) - 5;
    while (longint'(cyc) < collide_access[lane] + d) @(negedge clk);
    for (int i = 0; i < 4; i++) w[i] = tx_x[p][4+i];
    w[COLLIDE_POS-4] ^= 8'h20;
    win_write('h2000 + 16 * p + 1, {w[0], w[1], w[2], w[3]});
    for (int i = 0; i < 4; i++) exp_m[p][4+i] = w[i];
    model_exp_written(p, 1, longint'(ack_cycle));
    if (collide_access[lane] >= longint'(ack_cycle)) collide_new++;
    else collide_old++;
    collide_dirty[lane] = 1;
  end
endtask

// Accepted trace reads around the last byte of a message. The read takes the
// select bit two cycles before its acknowledge, and the swap lands one cycle
// after the trace access.
task automatic swap_reader(int lane);
  forever begin
    int          p;
    int          d;
    int          rd;
    bit   [31:0] old_word;
    bit   [31:0] new_word;
    bit          known;
    @(swap_ev[lane]);
    p        = collide_path[lane];
    old_word = end_old_word0[p];
    new_word = {m[p].acc[0], m[p].acc[1], m[p].acc[2], m[p].acc[3]};
    known    = end_old_valid[p];
    d        = int'($urandom % 5) - 3;
    while (longint'(cyc) < swap_access[lane] + d) @(negedge clk);
    win_read('h3000 + 16 * p, rd);
    if (longint'(ack_cycle) >= swap_access[lane] + 4) begin
      if (m[p].j1_valid && rd != new_word)
        $fatal(1, "TEST FAILED: path %0d read %h after the swap", p, rd);
      if (m[p].j1_valid && new_word != old_word) swap_reads_new++;
    end else if (known) begin
      if (rd != old_word) $fatal(1, "TEST FAILED: path %0d read %h before the swap", p, rd);
      if (new_word != old_word) swap_reads_old++;
    end
  end
endtask

// ===========================================================================
// Main
// ===========================================================================

initial begin
  if (!$value$plusargs("test=%s", test_name)) test_name = "b3";
  if (!$value$plusargs("frames=%d", frames)) frames = 4;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("sdh=%d", sdh)) sdh = 0;
  if (!$value$plusargs("sparse=%d", sparse)) sparse = 0;
  if (!$value$plusargs("gaps=%d", gaps)) gaps = 1;
  if (!$value$plusargs("b3_rate=%d", b3_rate)) b3_rate = 0;
  if (!$value$plusargs("c2_mode=%d", c2_mode)) c2_mode = 0;
  if (!$value$plusargs("g1_mode=%d", g1_mode)) g1_mode = 0;
  if (!$value$plusargs("j1_mode=%d", j1_mode)) j1_mode = 0;
  if (!$value$plusargs("h3_mode=%d", h3_mode)) h3_mode = 0;
  if (!$value$plusargs("cfg_rate=%d", cfg_rate)) cfg_rate = 0;
  if (!$value$plusargs("host_reads=%d", host_reads)) host_reads = 0;
  if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = -1;
  if (!$value$plusargs("restruct_frame=%d", restruct_frame)) restruct_frame = -1;
  if (!$value$plusargs("clr_rate=%d", clr_rate)) clr_rate = 0;
  if (!$value$plusargs("erdi=%d", erdi_all)) erdi_all = 0;
  if (!$value$plusargs("tim=%d", tim_all)) tim_all = 0;
  if (!$value$plusargs("j1_64=%d", j1_64_all)) j1_64_all = 0;
  if (!$value$plusargs("need=%h", need_mask)) need_mask = 0;
  if (!$value$plusargs("trace_all=%d", trace_all)) trace_all = 0;
  begin
    string s;
    if (!$value$plusargs("struct=%s", s)) s = "sts1";
    make_structure(s);
  end
  void'($urandom(seed));
  budget = longint'(frames + 4) * (sparse ? 2000 * STS_NUM / 48 : 14000 * STS_NUM / 48) + 200000;

  cfg_glob = '0;
  cfg_glob.sdh = sdh;
  tick = '0;
  win_req = '0;
  word_in = '0;
  hpi_clr = '0;
  lpi_clr = '0;
  model_reset();
  for (int p = 0; p < PATH_NUM; p++) begin
    path_ptr[p] = sparse ? (p % 4) : ($urandom % SPE_LEN);
    // J1, B3, C2 or G1 at payload position 0, merged with the pointer report
    if (!sparse && (p % 8) < 4) path_ptr[p] = (p % 8 == 0) ? 0 : SPE_LEN - 87 * (p % 8);
    if (test_name == "burst") path_ptr[p] = 1;
    tx_state[p]       = PTR_NORM;
    tx_srv[p]         = 0;
    tx_inc[p]         = 0;
    tx_dec[p]         = 0;
    tx_c2[p]          = 8'h13;
    tx_g1[p]          = 8'h00;
    g1_byte[p]        = 8'h00;
    tx_tpos[p]        = 0;
    vc_num[p]         = 0;
    rdi_declare_vc[p] = -1;
    rdi_clear_vc[p]   = -1;
    c2_accept_vc[p]   = -1;
    j1_accept_vc[p]   = -1;
    tim_clear_vc[p]   = -1;
    tx_mf[p]          = 0;
    tx_msg[p]         = 0;
    j1_msg_num[p]     = 0;
    make_trace(p, j1_64_all);
    tx_y[p] = tx_trace[p];
    make_trace(p, j1_64_all);
    tx_x[p]   = tx_trace[p];
    tx_buf[p] = tx_trace[p];
  end
  for (int l = 0; l < LANE_NUM; l++) begin
    collide_path[l]  = l;
    collide_dirty[l] = 0;
  end
  if (test_name == "c2") begin
    // unequipped senders carry an all-zeros trace
    for (int p = 0; p < PATH_NUM; p++) begin
      if (p % 4 == 2) for (int i = 0; i < 64; i++) tx_trace[p][i] = 0;
    end
  end
  script_path = (test_name == "c2" || test_name == "g1" || test_name == "crc") ? 0 : -1;
  if (script_path == 0 && !path_used[0]) script_path = STS_NUM;

  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  after_reset_checks();
  while (init_busy) @(negedge clk);
  win_write('h0001, 'h1FF);
  setup_config();
  idle(4);
  monitor_on = 1;

  fork
    begin
      for (int f = 0; f < frames; f++) begin
        frame_hook(f);
        run_frame(f);
      end
    end
    begin
      // expected-trace writes that meet the J1 byte of the same path
      if (test_name == "collide") begin
        fork
          collide_writer(0);
          collide_writer(1);
          collide_writer(2);
          collide_writer(3);
        join_none
      end
    end
    begin
      // accepted trace reads timed around the last byte of a message
      if (test_name == "xyx") begin
        fork
          swap_reader(0);
          swap_reader(1);
          swap_reader(2);
          swap_reader(3);
        join_none
      end
    end
    begin
      // reads during traffic for the acknowledge bound
      if (host_reads > 0) begin
        for (int i = 0; i < frames; i++) begin
          @(burst_ev);
          traffic_read = 1;
          // back-to-back reads through the H3 and J1 bursts of every lane
          for (longint unsigned stop = cyc + 3 * WPC; cyc < stop;) begin
            int           rd;
            automatic int p = $urandom % PATH_NUM;
            case ($urandom % 3)
              0:       win_read('h1400 + p, rd);
              1:       win_read('h3000 + 16 * p + ($urandom % 16), rd);
              default: win_read('h2000 + 16 * p + ($urandom % 16), rd);
            endcase
          end
        end
        traffic_read = 0;
      end
    end
  join

  final_checks();
  if (test_name == "xyx") begin
    xyx_checks();
    $display("FIGURE hpm_swap_reads_old %0d", swap_reads_old);
    $display("FIGURE hpm_swap_reads_new %0d", swap_reads_new);
    if (swap_reads_old == 0 || swap_reads_new == 0) $fatal(1, "TEST FAILED: swap reads one-sided");
  end
  if (test_name == "crc") crc_checks();
  if (test_name == "collide") begin
    $display("FIGURE hpm_collide_new %0d", collide_new);
    $display("FIGURE hpm_collide_old %0d", collide_old);
    if (collide_new == 0 || collide_old == 0) $fatal(1, "TEST FAILED: collisions one-sided");
  end
  if (restruct_frame >= 0 && cleared_checked == 0) $fatal(1, "TEST FAILED: no cleared path checked");
  $display("FIGURE hpm_cleared_paths_checked %0d", cleared_checked);
  $display("FIGURE hpm_scrubbed_frames %0d", scrub_frames);
  if (gaps && frames > 2 && scrub_frames == 0) $fatal(1, "TEST FAILED: scrub never checked");
  if (script_path >= 0 && reset_frame < 0 && test_name != "crc") script_checks();
  if (test_name == "tim") tim_checks();
  for (int b = 0; b < DEF_W; b++) begin
    if (def_seen[b] != 0) $display("FIGURE hpm_defect_bit%0d_records %0d", b, def_seen[b]);
    if (need_mask[b] && def_seen[b] == 0) $fatal(1, "TEST FAILED: defect bit %0d never seen", b);
  end
  $display("FIGURE hpm_trace_reads_after_reset %0d", trace_reset_reads);
  $display("FIGURE hpm_traces_accepted_before_reset %0d", accepted_before_reset);
  if (trace_all && reset_frame >= 0 && accepted_before_reset == 0)
    $fatal(1, "TEST FAILED: no trace accepted before the reset");
  $display("FIGURE hpm_pj_records %0d", pj_seen);
  $display("FIGURE hpm_records %0d", rec_count);
  $display("FIGURE hpm_b3_blocks %0d", bip_records);
  $display("FIGURE hpm_b3_errors %0d", bip_errors);
  $display("FIGURE hpm_record_latency_cycles %0d", REC_LATENCY);
  $display("FIGURE hpm_ack_max_cycles %0d", ack_max);
  $display("FIGURE hpm_ack_traffic_max_cycles %0d", ack_traffic_max);
  if (rec_count == 0) $fatal(1, "TEST FAILED: no records checked");
  $display("TEST PASSED");
  $finish;
end
