// =============================================================================
// tb_tx_hpoh.sv : transmit path overhead stage unit testbench
// =============================================================================

module tb_tx_hpoh #(
    parameter int unsigned STS_NUM = 48
);

  import fzo_pkg::*;

  localparam int unsigned WPC = STS_NUM / 4;
  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned STS3_NUM = STS_NUM / 3;
  localparam int unsigned SPE_LEN = 783;
  localparam int unsigned SPE_COLS = 87;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned WORDS_PER_FRAME = ROW_NUM * COL_NUM * WPC;
  localparam int unsigned ACK_BOUND = 2 * STS_NUM / 3 + 2;
  localparam fzo_conc_e CONC_ALL = (STS_NUM == 48) ? CONC_48C : CONC_192C;
  localparam int unsigned SUB_BASE = 32'h18000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_tick_t                    tick;
  fzo_clr_t                     hpi_clr;
  fzo_clr_t                     lpi_clr;
  fzo_tx_word_t                 word_in;
  fzo_tx_word_t                 word_out;
  fzo_back_req_t [LANE_NUM-1:0] req;
  fzo_back_rsp_t [LANE_NUM-1:0] rsp;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  logic                         init_busy;
  logic                         irq;

  always #1 clk = ~clk;

  fzo_tx_hpoh #(
      .STS_NUM(STS_NUM)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_glob_i        (cfg_glob),
      .tick_i            (tick),
      .hpi_clr_i         (hpi_clr),
      .lpi_clr_i         (lpi_clr),
      .hptr_hpoh_word_i  (word_in),
      .hpoh_toh_word_o   (word_out),
      .tx_dcpm_path_req_o(req),
      .dcpm_tx_path_rsp_i(rsp),
      .win_req_i         (win_req),
      .win_rsp_o         (win_rsp),
      .init_busy_o       (init_busy),
      .irq_o             (irq)
  );

  longint unsigned cyc = 0;
  longint unsigned budget;
  int              errors = 0;
  int              max_wait = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > budget) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cyc);
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cyc, text);
  endfunction

  // ===========================================================================
  // Knobs
  // ===========================================================================

  string test_name;
  int frames;
  int seed;
  bit sdh;
  bit gaps;
  string structure;
  int term_rate;  // per mille of terminated paths
  int j1_mode;  // 0 16-byte, 1 64-byte, 2 random per path
  int erdi_mode;  // 0 RDI coding, 1 ERDI coding, 2 random per path
  int alarm_rate;  // per mille of path frames sent as AIS-P or unequipped
  int move_rate;  // per mille of path frames with a pointer move
  int rei_rate;  // per mille of path frames with new REI
  int rei_raw;  // answers above the G1 maximum
  int rdi_mode;  // 0 none, 1 random runs, 2 one frame at rdi_frame
  int rdi_frame;
  int clr_rate;  // per mille of frames with a channel clear
  int lo_clr_rate;  // per mille of frames with a low-order interpreter clear
  int reset_frame;  // frame with a core reset in mid traffic, -1 none
  int rewrite_rate;  // per mille of J1 bytes followed by a host change of the path
  int equal_ptr;  // every path at this pointer, none moving, 0 for random
  int tu3_groups;  // AU-4s of the mix structure whose three TUG-3s carry TU-3s
  int lo_move_rate;  // per mille of TU-3 pointer frames with a justification
  int lo_alarm_rate;  // per mille of TU-3 pointer frames sent as TU-3 AIS
  int lo_uneq_rate;  // per mille of the others sent unequipped
  int ais_dec_min;  // least TU-3 POH bytes under AIS in a decrement frame

  // ===========================================================================
  // Line structure and source programs
  // ===========================================================================

  int slot_path[STS_NUM];
  fzo_conc_e slot_conc[STS_NUM];
  bit slot_head[STS_NUM];
  bit path_used[PATH_NUM];
  int ptr[PATH_NUM];
  bit inc[PATH_NUM];
  bit dec[PATH_NUM];
  int alarm[PATH_NUM];  // 0 none, 1 AIS-P, 2 unequipped

  // TU-3s, by the VC-3 record of their slot
  bit slot_tu3[STS_NUM];
  int lo_off[PATH_NUM];
  bit lo_inc_now[PATH_NUM];
  bit lo_dec_now[PATH_NUM];
  // 0 none, 1 TU-3 AIS, 2 AIS on a failed source, 3 failed source only,
  // 4 unequipped, 5 unequipped on a failed source with the own pointer
  int lo_alarm[PATH_NUM];

  // correlator schedule, per frame and path
  int sched_rei[][PATH_NUM];
  int sched_rdi[][PATH_NUM];
  int sched_erdi[][PATH_NUM];

  // ===========================================================================
  // Reference model
  // ===========================================================================

  bit cfg_term[PATH_NUM];
  bit cfg_j1_64[PATH_NUM];
  bit cfg_erdi[PATH_NUM];
  byte unsigned cfg_c2[PATH_NUM];
  byte unsigned trace[PATH_NUM][64];

  byte unsigned bip_cur[PATH_NUM];
  byte unsigned bip_prev[PATH_NUM];
  int j1_pos[PATH_NUM];
  byte unsigned j1_msg[PATH_NUM][16];
  int allowed_bad[PATH_NUM];
  bit change_pending;
  int change_path;
  int changes;
  int hold_code[PATH_NUM];
  int hold_count[PATH_NUM];
  int pend_m[PATH_NUM];
  int rdi_m[PATH_NUM];
  int erdi_m[PATH_NUM];

  // live correlator answering the requests
  int pend_live[PATH_NUM];
  int rdi_live[PATH_NUM];
  int erdi_live[PATH_NUM];
  int rei_added[PATH_NUM];
  int rei_lost[PATH_NUM];
  int rei_sent[PATH_NUM];
  int rdi_frames[PATH_NUM];

  int crc_good;
  int crc_bad[PATH_NUM];
  int msgs_16;
  int msgs_64;
  int g1_count;
  int takes;
  int b3_count;
  int alarm_bytes;
  int tu3_poh;
  int tu3_ais_dec;
  int tu3_uneq_poh;
  int tu3_own_b3;

  fzo_tx_word_t exp_q[$];

  // CRC-7, x^7 + x^3 + 1, bit by bit from the most significant bit
  function automatic byte unsigned crc7(byte unsigned msg[16]);
    bit [6:0] reg7 = '0;
    for (int b = 0; b < 16; b++) begin
      for (int i = 7; i >= 0; i--) begin
        bit in_bit = msg[b][i];
        bit top = reg7[6];
        reg7 = {reg7[5:0], 1'b0};
        if (top ^ in_bit) reg7 = reg7 ^ 7'b0001001;
      end
    end
    return byte'(reg7);
  endfunction

  function automatic bit is_defect(int code);
    return code[2] == 1'b1 || code == 3'b010;
  endfunction

  function automatic void model_clear(int p);
    j1_pos[p]     = 0;
    hold_code[p]  = 0;
    hold_count[p] = 0;
  endfunction

  // CRC-7 of the 16-byte message that the trace holds now
  function automatic byte unsigned crc_trace(int p);
    byte unsigned msg[16];
    msg[0] = 8'h80;
    for (int b = 1; b < 16; b++) msg[b] = trace[p][b] & 8'h7F;
    return crc7(msg);
  endfunction

  // J1 byte of a terminated path
  function automatic byte unsigned model_j1(int p);
    byte unsigned value;
    int           pos = cfg_j1_64[p] ? j1_pos[p] : j1_pos[p] % 16;
    if (cfg_j1_64[p]) value = trace[p][pos];
    else if (pos == 0) value = 8'h80 | crc_trace(p);
    else value = {1'b0, trace[p][pos][6:0]};
    // a host change of this path follows its J1, far from its other POH bytes
    if (rewrite_rate > 0 && !change_pending && $urandom_range(0, 999) < rewrite_rate) begin
      change_pending = 1'b1;
      change_path    = p;
    end
    if (cfg_j1_64[p]) begin
      if (pos == 63) msgs_64++;
      j1_pos[p] = (pos + 1) % 64;
      return value;
    end
    j1_msg[p][pos] = value;
    if (pos == 15) begin
      byte unsigned zeroed[16];
      zeroed    = j1_msg[p];
      zeroed[0] = 8'h80;
      // receive check of the message just completed
      if ((j1_msg[p][0] & 8'h7F) == crc7(zeroed)) crc_good++;
      else crc_bad[p]++;
      msgs_16++;
    end
    j1_pos[p] = (pos + 1) % 16;
    return value;
  endfunction

  function automatic byte unsigned model_g1(int p);
    int rei = pend_m[p] > 8 ? 8 : pend_m[p];
    int code = cfg_erdi[p] ? erdi_m[p] : (rdi_m[p] ? 4 : 0);
    int sent;
    pend_m[p] = 0;
    if (is_defect(code)) begin
      sent = code;
      if (hold_code[p] == 0) hold_count[p] = sdh ? 0 : 19;
      else if (hold_count[p] > 0) hold_count[p]--;
      hold_code[p] = code;
    end else if (hold_count[p] > 0) begin
      sent = hold_code[p];
      hold_count[p]--;
    end else begin
      sent         = code;
      hold_code[p] = 0;
    end
    if (sent[2]) rdi_frames[p]++;
    rei_sent[p] += rei;
    g1_count++;
    return byte'({rei[3:0], sent[2:0], 1'b0});
  endfunction

  // One input byte to the byte sent
  function automatic byte unsigned model_byte(int lane, fzo_lane_mark_t m, fzo_tx_mark_t t,
                                              byte unsigned x);
    bit           toh = (m.soh || m.loh || m.hptr) && !m.spe;
    int           p = int'(m.path);
    bit           proc = m.hopoh && p < PATH_NUM && p % 4 == lane;
    bit           tu3 = m.conc == CONC_3C && p < STS_NUM;
    bit           lo_proc;
    byte unsigned y = x;
    // a TU-3 byte sent as AIS or from a failed source keeps its value,
    // unless the TU-3 is sent unequipped
    lo_proc = m.lopoh && tu3 && !t.lo_ais && (!m.lo_srv_fail || t.lo_uneq) && !toh && p % 4 == lane;
    if (toh) begin
      y = x;
    end else if (t.ho_ais) begin
      y = 8'hFF;
      alarm_bytes++;
    end else if (t.ho_uneq) begin
      y = 8'h00;
      alarm_bytes++;
      if (proc && m.poh_row == 1) begin
        y = bip_prev[p];
        b3_count++;
      end
    end else if (lo_proc && t.lo_uneq) begin
      // unequipped VC-3: B3 over the bytes sent, every other POH byte 0
      y = 8'h00;
      tu3_uneq_poh++;
      if (m.poh_row == 1) begin
        y = bip_prev[p];
        b3_count++;
        if (m.lo_srv_fail) tu3_own_b3++;
      end
    end else if ((proc || lo_proc) && cfg_term[p]) begin
      if (lo_proc && m.poh_row <= 3) tu3_poh++;
      case (m.poh_row)
        0:       y = model_j1(p);
        1: begin
          y = bip_prev[p];
          b3_count++;
        end
        2:       y = cfg_c2[p];
        3:       y = model_g1(p);
        default: y = x;
      endcase
    end
    return y;
  endfunction

  // B3 over the bytes sent, per path in byte order. A TU-3 byte counts in
  // its VC-3 and in the AU-4 of its slot.
  function automatic void model_bip(fzo_lane_mark_t m, byte unsigned y, int s);
    int p = int'(m.path);
    bit tu3 = m.conc == CONC_3C && p < STS_NUM;
    if (tu3 && m.vt_spe) begin
      if (m.lopoh && m.poh_row == 0) begin
        bip_prev[p] = bip_cur[p];
        bip_cur[p]  = y;
      end else begin
        bip_cur[p] ^= y;
      end
    end
    if (tu3) p = STS_NUM + s % STS3_NUM;
    if (!m.spe || p >= PATH_NUM) return;
    if (m.hoj1) begin
      bip_prev[p] = bip_cur[p];
      bip_cur[p]  = y;
    end else begin
      bip_cur[p] ^= y;
    end
  endfunction

  function automatic void model_frame(int f);
    for (int p = 0; p < PATH_NUM; p++) begin
      pend_m[p] = pend_m[p] + sched_rei[f][p];
      rdi_m[p]  = sched_rdi[f][p];
      erdi_m[p] = sched_erdi[f][p];
    end
  endfunction

  function automatic void live_frame(int f);
    int limit = rei_raw ? 15 : 8;
    for (int p = 0; p < PATH_NUM; p++) begin
      int sum = pend_live[p] + sched_rei[f][p];
      rei_added[p] += sched_rei[f][p];
      if (!rei_raw && sum > limit) begin
        rei_lost[p] += sum - limit;
      end
      pend_live[p] = sum > limit ? limit : sum;
      rdi_live[p]  = sched_rdi[f][p];
      erdi_live[p] = sched_erdi[f][p];
    end
  endfunction

  // ===========================================================================
  // Structure and schedules
  // ===========================================================================

  task automatic build_structure();
    for (int s = 0; s < STS_NUM; s++) begin
      slot_path[s] = s;
      slot_conc[s] = CONC_1;
      slot_head[s] = 1'b1;
    end
    if (structure == "mix") begin
      // STS-3 groups 0 to 3 become STS-3c, the rest stay STS-1
      for (int g = 0; g < 4; g++) begin
        for (int m = 0; m < 3; m++) begin
          int s = g + m * STS3_NUM;
          slot_path[s] = STS_NUM + g;
          slot_conc[s] = CONC_3C;
          slot_head[s] = m == 0;
        end
      end
    end else if (structure == "all") begin
      for (int s = 0; s < STS_NUM; s++) begin
        slot_path[s] = STS_NUM;
        slot_conc[s] = CONC_ALL;
        slot_head[s] = s == 0;
      end
    end
    for (int p = 0; p < PATH_NUM; p++) path_used[p] = 1'b0;
    for (int s = 0; s < STS_NUM; s++) path_used[slot_path[s]] = 1'b1;
    for (int s = 0; s < STS_NUM; s++) begin
      slot_tu3[s] = structure == "mix" && s % STS3_NUM < tu3_groups && s < 3 * STS3_NUM;
      if (slot_tu3[s]) path_used[s] = 1'b1;
    end
  endtask

  task automatic build_schedule();
    int total = frames + 2;
    int run_left           [PATH_NUM];
    int run_rdi            [PATH_NUM];
    int run_erdi           [PATH_NUM];
    sched_rei  = new[total];
    sched_rdi  = new[total];
    sched_erdi = new[total];
    for (int p = 0; p < PATH_NUM; p++) begin
      run_left[p] = 0;
      run_rdi[p]  = 0;
      run_erdi[p] = 0;
    end
    for (int f = 0; f < total; f++) begin
      for (int p = 0; p < PATH_NUM; p++) begin
        sched_rei[f][p] = 0;
        if ($urandom_range(0, 999) < rei_rate)
          sched_rei[f][p] = $urandom_range(1, rei_raw ? 12 : 3);
        if (rdi_mode == 1) begin
          if (run_left[p] == 0) begin
            int pick = $urandom_range(0, 5);
            run_left[p] = $urandom_range(1, 25);
            run_rdi[p] = pick >= 3;
            run_erdi[p] = pick == 0 ? 3'b001 : pick == 1 ? 3'b000 : pick == 2 ? 3'b010 :
                          pick == 3 ? 3'b101 : pick == 4 ? 3'b110 : 3'b100;
          end
          run_left[p]--;
          sched_rdi[f][p]  = run_rdi[p];
          sched_erdi[f][p] = run_erdi[p];
        end else if (rdi_mode == 2) begin
          sched_rdi[f][p]  = f == rdi_frame;
          sched_erdi[f][p] = f == rdi_frame ? 3'b101 : 3'b001;
        end else begin
          sched_rdi[f][p]  = 0;
          sched_erdi[f][p] = 0;
        end
      end
    end
  endtask

  // A new pointer frame starts at the H1 of every slot
  function automatic void new_pointer_frame(int f);
    for (int p = 0; p < PATH_NUM; p++) begin
      inc[p]   = 1'b0;
      dec[p]   = 1'b0;
      alarm[p] = 0;
      if (f > 0 && $urandom_range(0, 999) < move_rate) begin
        if ($urandom_range(0, 1) == 1 && ptr[p] < 760) begin
          inc[p] = 1'b1;
          ptr[p]++;
        end else if (ptr[p] > 20) begin
          dec[p] = 1'b1;
          ptr[p]--;
        end
      end
      if ($urandom_range(0, 999) < alarm_rate) alarm[p] = $urandom_range(1, 2);
    end
  endfunction

  // ===========================================================================
  // Word source
  // ===========================================================================

  int frame_in;
  int row_in;
  int col_in;
  int word_idx_in;
  int frame_out;
  bit running;
  bit done;

  // TU-3 pointer frame from its H3 to the H2 of the next frame
  function automatic void new_tu3_frame(int p);
    lo_inc_now[p] = 1'b0;
    lo_dec_now[p] = 1'b0;
    if ($urandom_range(0, 999) < lo_move_rate) begin
      if ($urandom_range(0, 1) == 1) begin
        lo_inc_now[p] = 1'b1;
        lo_off[p]     = (lo_off[p] + 1) % 765;
      end else begin
        lo_dec_now[p] = 1'b1;
        lo_off[p]     = (lo_off[p] + 764) % 765;
      end
    end
    lo_alarm[p] = $urandom_range(0, 999) < lo_alarm_rate ? $urandom_range(1, 3) : 0;
    // The own pointer is offset 0 with no justification
    if (lo_uneq_rate > 0 && lo_alarm[p] == 0 && $urandom_range(0, 999) < lo_uneq_rate) begin
      lo_alarm[p] = $urandom_range(4, 5);
      if (lo_alarm[p] == 5) begin
        lo_inc_now[p] = 1'b0;
        lo_dec_now[p] = 1'b0;
      end
    end
  endfunction

  // Low-order marks of the VC-4 byte i of a TU-3 slot, as the low-order
  // interpreter sets them: column 1 holds H1 to H3 and fixed stuff, columns 2
  // to 86 the 765 positions numbered from the byte after H3
  function automatic void tu3_mark(ref fzo_lane_mark_t m, input int s, input int i);
    int vr = i / SPE_COLS;
    int j = i % SPE_COLS;
    int pos = -1;
    if (!slot_tu3[s] || j == 0) return;
    m.path         = fzo_path_t'(s);
    m.lo_ptr_state = PTR_NORM;
    if (j == 1) begin
      if (vr < 3) begin
        if (vr == 2) new_tu3_frame(s);
        m.vbyte     = 1'b1;
        m.vbyte_idx = 2'(vr);
      end
      if (vr == 2) begin
        m.lo_inc = lo_inc_now[s];
        m.lo_dec = lo_dec_now[s];
        if (lo_dec_now[s]) pos = 764;
      end
    end else begin
      pos = 85 * ((vr + 7) % 9) + j - 2;
      if (lo_inc_now[s] && pos == 0) pos = -1;
    end
    if (pos >= 0) begin
      int k = (pos - (lo_alarm[s] == 5 ? 0 : lo_off[s]) + 765) % 765;
      m.vt_spe = 1'b1;
      if (k % 85 == 0) begin
        m.lopoh    = 1'b1;
        m.poh_row  = 4'(k / 85);
        m.lo_start = k == 0;
      end
    end
    m.lo_srv_fail = lo_alarm[s] == 2 || lo_alarm[s] == 3 || lo_alarm[s] == 5;
  endfunction

  function automatic fzo_lane_mark_t make_mark(int s, int row, int col);
    fzo_lane_mark_t m = '0;
    int             p = slot_path[s];
    int             head_path = p;
    m.path        = fzo_path_t'(p);
    m.conc        = slot_conc[s];
    m.conc_member = !slot_head[s];
    m.ptr_state   = PTR_NORM;
    if (col < 3) begin
      if (row < 3) m.soh = 1'b1;
      else if (row > 3) m.loh = 1'b1;
      else begin
        m.hptr     = 1'b1;
        m.hptr_idx = 2'(col);
        if (col == 2 && dec[head_path]) begin
          int i = (SPE_LEN - 1 - ptr[head_path]) % SPE_LEN;
          m.spe     = 1'b1;
          m.h3_data = 1'b1;
          if (slot_head[s] && i % SPE_COLS == 0) begin
            m.hopoh   = 1'b1;
            m.poh_row = 4'(i / SPE_COLS);
          end
          tu3_mark(m, s, i);
        end
      end
      return m;
    end
    begin
      int pos = row >= 3 ? (row - 3) * SPE_COLS + col - 3 : (row + 6) * SPE_COLS + col - 3;
      int i;
      if (inc[head_path] && pos == 0) begin
        m.pj_stuff = 1'b1;
        return m;
      end
      i     = (pos - ptr[head_path] + SPE_LEN) % SPE_LEN;
      m.spe = 1'b1;
      if (slot_head[s]) begin
        m.hoj1 = i == 0;
        if (i % SPE_COLS == 0) begin
          m.hopoh   = 1'b1;
          m.poh_row = 4'(i / SPE_COLS);
        end
      end
      tu3_mark(m, s, i);
    end
    return m;
  endfunction

  function automatic void make_word(output fzo_tx_word_t w, output fzo_tx_word_t e);
    w          = '0;
    w.valid    = 1'b1;
    w.fs       = row_in == 0 && col_in == 0 && word_idx_in == 0;
    w.row      = fzo_row_t'(row_in);
    w.col      = fzo_col_t'(col_in);
    w.word_idx = fzo_word_idx_t'(word_idx_in);
    w.data     = $urandom();
    if (w.fs) model_frame(frame_in);
    if (row_in == 3 && col_in == 0 && word_idx_in == 0) new_pointer_frame(frame_in);
    for (int l = 0; l < LANE_NUM; l++) begin
      int s = 4 * word_idx_in + l;
      int p = slot_path[s];
      w.mark[l]       = make_mark(s, row_in, col_in);
      w.tx[l].ho_ais  = alarm[p] == 1;
      w.tx[l].ho_uneq = alarm[p] == 2;
      // TU-3 AIS is all ones from H3 on and carries the lo_ais mark. A live
      // H3 is often all ones too, as stuff or as data.
      if (slot_tu3[s] && int'(w.mark[l].path) == s) begin
        if (lo_alarm[s] == 1 || lo_alarm[s] == 2) begin
          w.data[31-8*l-:8] = 8'hFF;
          w.tx[l].lo_ais    = 1'b1;
          if (w.mark[l].lopoh && lo_dec_now[s]) tu3_ais_dec++;
        end else if (lo_alarm[s] == 4 || lo_alarm[s] == 5) begin
          // Unequipped VC-3 bytes are 0. The own pointer is 0110 10 00 in H1
          // and 0 in H2 and H3.
          w.tx[l].lo_uneq = 1'b1;
          if (w.mark[l].vt_spe || lo_alarm[s] == 5) w.data[31-8*l-:8] = 8'h00;
          if (lo_alarm[s] == 5 && w.mark[l].vbyte && w.mark[l].vbyte_idx == 0)
            w.data[31-8*l-:8] = 8'h68;
        end else if (w.mark[l].vbyte && w.mark[l].vbyte_idx == 2) begin
          if ($urandom_range(0, 3) == 0) w.data[31-8*l-:8] = 8'hFF;
        end
      end
    end
    e = w;
    for (int l = 0; l < LANE_NUM; l++) begin
      byte unsigned y = model_byte(l, w.mark[l], w.tx[l], w.data[31-8*l-:8]);
      e.data[31-8*l-:8] = y;
      model_bip(w.mark[l], y, 4 * word_idx_in + l);
    end
  endfunction

  function automatic void advance();
    word_idx_in++;
    if (word_idx_in == WPC) begin
      word_idx_in = 0;
      col_in++;
      if (col_in == COL_NUM) begin
        col_in = 0;
        row_in++;
        if (row_in == ROW_NUM) begin
          row_in = 0;
          frame_in++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Stream, checks and correlator
  // ===========================================================================

  fzo_back_req_t [LANE_NUM-1:0] req_d1;
  int                           out_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_d1  <= '0;
      word_in <= '0;
      hpi_clr <= '0;
      lpi_clr <= '0;
    end else begin
      // output against the model
      if (word_out.valid) begin
        if (exp_q.size() == 0) begin
          fail("output word with nothing expected");
        end else begin
          fzo_tx_word_t e;
          e = exp_q.pop_front();
          if (word_out !== e) begin
            for (int l = 0; l < LANE_NUM; l++) begin
              if (word_out.data[31-8*l-:8] !== e.data[31-8*l-:8]) begin
                fail($sformatf(
                     "row %0d col %0d word %0d lane %0d path %0d poh %0d/%0d: got %02x expected %02x",
                     e.row,
                     e.col,
                     e.word_idx,
                     l,
                     e.mark[l].path,
                     e.mark[l].hopoh,
                     e.mark[l].poh_row,
                     word_out.data[31-8*l-:8],
                     e.data[31-8*l-:8]
                     ));
              end
            end
            if (word_out.mark !== e.mark || word_out.tx !== e.tx || word_out.row !== e.row ||
                word_out.col !== e.col || word_out.fs !== e.fs)
              fail("marks or position changed");
          end
          out_words++;
          if (word_out.fs) begin
            live_frame(frame_out);
            frame_out++;
          end
        end
      end

      // answers BACK_LAT cycles after the request
      for (int l = 0; l < LANE_NUM; l++) begin
        fzo_back_rsp_t r;
        int            p;
        r = '0;
        if (req_d1[l].valid) begin
          p = int'(req_d1[l].chan);
          if (p >= PATH_NUM || !cfg_term[p]) fail($sformatf("request for path %0d", p));
          else begin
            r.rei  = 4'(pend_live[p]);
            r.rdi  = rdi_live[p] != 0;
            r.erdi = 3'(erdi_live[p]);
            if (req_d1[l].take) begin
              pend_live[p] = 0;
              takes++;
            end
          end
        end
        rsp[l] <= r;
      end
      req_d1 <= req;

      // next input word
      if (running && !done) begin
        if (gaps && $urandom_range(0, 99) < 19) begin
          fzo_tx_word_t idle;
          idle      = '0;
          idle.data = $urandom();
          word_in <= idle;
        end else begin
          fzo_tx_word_t w;
          fzo_tx_word_t e;
          fzo_clr_t     c;
          int           g;
          c = '0;
          if (clr_rate > 0 && $urandom_range(0, WORDS_PER_FRAME * 1000 / clr_rate) == 0) begin
            g       = $urandom_range(0, STS3_NUM - 1);
            c.valid = 1'b1;
            c.kind  = $urandom_range(0, 3) == 0 ? CLR_VTG : CLR_STS3;
            c.slot  = fzo_slot_t'(g);
            if (c.kind == CLR_STS3) begin
              model_clear(g);
              model_clear(g + STS3_NUM);
              model_clear(g + 2 * STS3_NUM);
              model_clear(STS_NUM + g);
            end
          end
          hpi_clr <= c;

          // low-order clears, mostly on TU-3 slots, some past the last slot
          c = '0;
          if (lo_clr_rate > 0 && $urandom_range(0, WORDS_PER_FRAME * 1000 / lo_clr_rate) == 0) begin
            int s = $urandom_range(0, STS_NUM + 3);
            for (int k = 0; k < 4 && s < STS_NUM && !slot_tu3[s]; k++)
            s = $urandom_range(0, STS_NUM - 1);
            c.valid = 1'b1;
            c.kind  = $urandom_range(0, 3) == 0 ? CLR_VTG : CLR_TUG3;
            c.slot  = fzo_slot_t'(s);
            c.group = 3'($urandom_range(0, 6));
            if (c.kind == CLR_TUG3 && s < STS_NUM) model_clear(s);
          end
          lpi_clr <= c;
          make_word(w, e);
          exp_q.push_back(e);
          word_in <= w;
          advance();
          if (frame_in == frames) done = 1'b1;
        end
      end else begin
        word_in <= '0;
        hpi_clr <= '0;
        lpi_clr <= '0;
      end
    end
  end

  // ===========================================================================
  // Host window
  // ===========================================================================

  task automatic win_access(input bit write, input int addr, input int wdata, output int rdata,
                            output bit err);
    int waited = 0;
    win_req.req   <= 1'b1;
    win_req.write <= write;
    win_req.addr  <= WIN_AW'(SUB_BASE + addr);
    win_req.wdata <= wdata;
    win_req.wstrb <= 4'hF;
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp.ack);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    win_req.req <= 1'b0;
    @(posedge clk);
    if (waited > ACK_BOUND) fail($sformatf("acknowledge after %0d cycles", waited));
    if (waited > max_wait) max_wait = waited;
  endtask

  task automatic win_write(int addr, int wdata, bit exp_err = 0);
    int rdata;
    bit err;
    win_access(1'b1, addr, wdata, rdata, err);
    if (err !== exp_err) fail($sformatf("write 0x%0x: err %0d", addr, err));
  endtask

  task automatic win_read(int addr, output int rdata, input bit exp_err = 0);
    bit err;
    win_access(1'b0, addr, 0, rdata, err);
    if (err !== exp_err) fail($sformatf("read 0x%0x: err %0d", addr, err));
  endtask

  task automatic program_paths();
    int rdata;
    for (int p = 0; p < PATH_NUM; p++) begin
      cfg_term[p]  = path_used[p] && $urandom_range(0, 999) < term_rate;
      cfg_j1_64[p] = j1_mode == 2 ? 1'($urandom_range(0, 1)) : 1'(j1_mode);
      cfg_erdi[p]  = erdi_mode == 2 ? 1'($urandom_range(0, 1)) : 1'(erdi_mode);
      cfg_c2[p]    = $urandom_range(0, 255);
      win_write('h400 + p, {16'h0, cfg_c2[p], 5'h0, cfg_erdi[p], cfg_j1_64[p], cfg_term[p]});
      for (int i = 0; i < 64; i++) trace[p][i] = $urandom_range(32, 126);
      trace[p][62] = 8'h0D;
      trace[p][63] = 8'h0A;
    end
    // traces of the paths in use, read back
    for (int p = 0; p < PATH_NUM; p++) begin
      if (!path_used[p]) continue;
      for (int w = 0; w < 16; w++) begin
        win_write('h1000 + 16 * p + w, {
                  trace[p][4*w], trace[p][4*w+1], trace[p][4*w+2], trace[p][4*w+3]});
      end
    end
    for (int p = 0; p < PATH_NUM; p += 5) begin
      win_read('h400 + p, rdata);
      if (rdata !== {16'h0, cfg_c2[p], 5'h0, cfg_erdi[p], cfg_j1_64[p], cfg_term[p]})
        fail($sformatf("configuration of path %0d reads %08x", p, rdata));
      if (path_used[p]) begin
        win_read('h1000 + 16 * p + 15, rdata);
        if (rdata !== {trace[p][60], trace[p][61], trace[p][62], trace[p][63]})
          fail($sformatf("trace of path %0d reads %08x", p, rdata));
      end
    end
  endtask

  task automatic check_window_errors();
    int rdata;
    win_read('h0, rdata);
    if (rdata !== 0) fail("status busy after the sweep");
    win_write('h0, 1, 1);
    win_read('h400 + PATH_NUM, rdata, 1);
    win_write('h400 + PATH_NUM, 1, 1);
    win_read('h0200, rdata, 1);
    win_read('h7000, rdata, 1);
    if (PATH_NUM < 256) win_read('h1000 + 16 * PATH_NUM, rdata, 1);
    // untouched configuration reads its reset value
    for (int p = 0; p < PATH_NUM; p++) begin
      if (!path_used[p]) begin
        win_read('h400 + p, rdata);
        if (rdata !== 32'h100) fail($sformatf("reset configuration of path %0d: %08x", p, rdata));
        break;
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  function automatic void model_reset();
    frame_in       = 0;
    row_in         = 0;
    col_in         = 0;
    word_idx_in    = 0;
    frame_out      = 0;
    done           = 1'b0;
    change_pending = 1'b0;
    changes        = 0;
    crc_good       = 0;
    msgs_16        = 0;
    msgs_64        = 0;
    g1_count       = 0;
    takes          = 0;
    b3_count       = 0;
    alarm_bytes    = 0;
    tu3_poh        = 0;
    tu3_ais_dec    = 0;
    tu3_uneq_poh   = 0;
    tu3_own_b3     = 0;
    for (int p = 0; p < PATH_NUM; p++) begin
      cfg_term[p]    = 1'b0;
      cfg_j1_64[p]   = 1'b0;
      cfg_erdi[p]    = 1'b0;
      cfg_c2[p]      = 8'h01;
      bip_cur[p]     = 0;
      bip_prev[p]    = 0;
      pend_m[p]      = 0;
      rdi_m[p]       = 0;
      erdi_m[p]      = 0;
      pend_live[p]   = 0;
      rdi_live[p]    = 0;
      erdi_live[p]   = 0;
      rei_added[p]   = 0;
      rei_lost[p]    = 0;
      rei_sent[p]    = 0;
      rdi_frames[p]  = 0;
      crc_bad[p]     = 0;
      allowed_bad[p] = 0;
      model_clear(p);
    end
  endfunction

  task automatic start_after_reset();
    int rdata;
    bit seen_busy = 0;
    // status answers from the first cycle after reset, during the sweep
    win_read('h0, rdata);
    if (rdata[0] !== 1'b1) fail("status does not show the sweep");
    while (init_busy) begin
      seen_busy = 1;
      @(posedge clk);
    end
    if (!seen_busy) fail("no sweep after reset");
    check_window_errors();
    program_paths();
    running = 1'b1;
  endtask

  // Host changes of one path under traffic, applied to the model at the
  // acknowledge. The path's next overhead byte is at least a row away.
  task automatic host_changes();
    forever begin
      @(posedge clk);
      if (change_pending && running && !done) begin
        int        p;
        int        action;
        int        w;
        bit [31:0] word;
        int        readback;
        p      = change_path;
        action = $urandom_range(0, 3);
        case (action)
          0: begin
            w = $urandom_range(0, 15);
            word = {
              8'($urandom_range(32, 126)),
              8'($urandom_range(32, 126)),
              8'($urandom_range(32, 126)),
              8'($urandom_range(32, 126))
            };
            win_write('h1000 + 16 * p + w, word);
            for (int b = 0; b < 4; b++) trace[p][4*w+b] = word[31-8*b-:8];
            win_read('h1000 + 16 * p + w, readback);
            if (readback !== word)
              fail($sformatf("trace word of path %0d reads %08x", p, readback));
          end
          1: begin
            win_write('h400 + p, {16'h0, cfg_c2[p], 5'h0, cfg_erdi[p], !cfg_j1_64[p], cfg_term[p]});
            cfg_j1_64[p] = !cfg_j1_64[p];
          end
          2: begin
            word = {
              16'h0,
              8'($urandom_range(0, 255)),
              5'h0,
              1'($urandom_range(0, 1)),
              cfg_j1_64[p],
              cfg_term[p]
            };
            win_write('h400 + p, word);
            cfg_c2[p]   = word[15:8];
            cfg_erdi[p] = word[2];
          end
          default: begin
            win_write('h400 + p, {16'h0, cfg_c2[p], 5'h0, cfg_erdi[p], cfg_j1_64[p], !cfg_term[p]});
            cfg_term[p] = !cfg_term[p];
          end
        endcase
        // a trace or format change cuts into the message being sent
        if (action <= 1) allowed_bad[p]++;
        changes++;
        change_pending = 1'b0;
      end
    end
  endtask

  task automatic finish_test();
    if (exp_q.size() != 0) fail($sformatf("%0d words never left", exp_q.size()));

    // directed checks
    for (int p = 0; p < PATH_NUM; p++) begin
      if (!cfg_term[p]) continue;
      if (rei_sent[p] + pend_live[p] + rei_lost[p] != rei_added[p] && !rei_raw)
        fail($sformatf(
             "path %0d REI: %0d sent, %0d pending, %0d lost of %0d",
             p,
             rei_sent[p],
             pend_live[p],
             rei_lost[p],
             rei_added[p]
             ));
      if (rdi_mode == 2 && alarm_rate == 0 && rdi_frames[p] != (sdh ? 1 : 20))
        fail($sformatf("path %0d sent RDI in %0d frames", p, rdi_frames[p]));
      if (crc_bad[p] > allowed_bad[p])
        fail($sformatf("path %0d sent %0d messages with a bad CRC-7", p, crc_bad[p]));
    end
    if (out_words == 0) fail("no output");
    if (tu3_groups > 0 && tu3_poh == 0) fail("no TU-3 path overhead generated");
    if (tu3_ais_dec < ais_dec_min)
      fail($sformatf("%0d TU-3 POH bytes under AIS in a decrement frame", tu3_ais_dec));
    if (lo_uneq_rate > 0 && (tu3_uneq_poh == 0 || tu3_own_b3 == 0))
      fail($sformatf(
           "%0d unequipped TU-3 POH bytes, %0d B3 under the own pointer", tu3_uneq_poh, tu3_own_b3
           ));
    if (takes != g1_count) fail($sformatf("%0d takes for %0d G1 bytes sent", takes, g1_count));
    if (rewrite_rate > 0) begin
      if (changes == 0) fail("no host change under traffic");
      $display("FIGURE host changes under traffic %0d, longest acknowledge %0d cycles", changes,
               max_wait);
    end

    $display(
        "FIGURE words %0d g1 %0d takes %0d b3 %0d msg16 %0d (crc good %0d) msg64 %0d alarm bytes %0d tu3 poh %0d tu3 ais dec %0d tu3 uneq poh %0d own b3 %0d",
        out_words, g1_count, takes, b3_count, msgs_16, crc_good, msgs_64, alarm_bytes, tu3_poh,
        tu3_ais_dec, tu3_uneq_poh, tu3_own_b3);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "default";
    if (!$value$plusargs("frames=%d", frames)) frames = 4;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sdh=%d", sdh)) sdh = 0;
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 1;
    if (!$value$plusargs("struct=%s", structure)) structure = "sts1";
    if (!$value$plusargs("term_rate=%d", term_rate)) term_rate = 1000;
    if (!$value$plusargs("j1_mode=%d", j1_mode)) j1_mode = 2;
    if (!$value$plusargs("erdi=%d", erdi_mode)) erdi_mode = 2;
    if (!$value$plusargs("alarm_rate=%d", alarm_rate)) alarm_rate = 0;
    if (!$value$plusargs("move_rate=%d", move_rate)) move_rate = 0;
    if (!$value$plusargs("rei_rate=%d", rei_rate)) rei_rate = 0;
    if (!$value$plusargs("rei_raw=%d", rei_raw)) rei_raw = 0;
    if (!$value$plusargs("rdi_mode=%d", rdi_mode)) rdi_mode = 0;
    if (!$value$plusargs("rdi_frame=%d", rdi_frame)) rdi_frame = 3;
    if (!$value$plusargs("clr_rate=%d", clr_rate)) clr_rate = 0;
    if (!$value$plusargs("lo_clr_rate=%d", lo_clr_rate)) lo_clr_rate = 0;
    if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = -1;
    if (!$value$plusargs("rewrite_rate=%d", rewrite_rate)) rewrite_rate = 0;
    if (!$value$plusargs("equal_ptr=%d", equal_ptr)) equal_ptr = 0;
    if (!$value$plusargs("tu3=%d", tu3_groups)) tu3_groups = 0;
    if (!$value$plusargs("lo_move_rate=%d", lo_move_rate)) lo_move_rate = 0;
    if (!$value$plusargs("lo_alarm_rate=%d", lo_alarm_rate)) lo_alarm_rate = 0;
    if (!$value$plusargs("lo_uneq_rate=%d", lo_uneq_rate)) lo_uneq_rate = 0;
    if (!$value$plusargs("ais_dec_min=%d", ais_dec_min)) ais_dec_min = 0;
    void'($urandom(seed));
    budget    = longint'(frames + reset_frame + 5) * WORDS_PER_FRAME * 2 + 400000;

    cfg_glob  = '{sdh: sdh, sec_ext: 1'b0, lo_en: 1'b1, dcc_en: 1'b1};
    tick      = '0;
    hpi_clr   = '0;
    lpi_clr   = '0;
    word_in   = '0;
    rsp       = '0;
    win_req   = '0;
    running   = 1'b0;
    out_words = 0;
    model_reset();
    for (int p = 0; p < PATH_NUM; p++) begin
      ptr[p] = $urandom_range(30, 750);
      // a decrement from these pointers puts a POH byte into H3
      if ($urandom_range(0, 3) == 0) ptr[p] = 783 - 87 * $urandom_range(1, 8);
      if (equal_ptr > 0) ptr[p] = equal_ptr;
      inc[p]        = 1'b0;
      dec[p]        = 1'b0;
      alarm[p]      = 0;
      lo_off[p]     = $urandom_range(0, 764);
      lo_inc_now[p] = 1'b0;
      lo_dec_now[p] = 1'b0;
      lo_alarm[p]   = 1;
    end
    build_structure();
    build_schedule();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    start_after_reset();
    if (rewrite_rate > 0) begin
      fork
        host_changes();
      join_none
    end

    if (reset_frame >= 0) begin
      // core reset in mid frame, then a window access in its first cycle
      wait (frame_in == reset_frame && row_in == 5);
      @(posedge clk);
      running = 1'b0;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      exp_q.delete();
      model_reset();
      rst_n <= 1'b1;
      start_after_reset();
    end

    wait (done);
    repeat (LATENCY + 10) @(posedge clk);
    running = 1'b0;
    finish_test();
  end

endmodule
