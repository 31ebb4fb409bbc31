// =============================================================================
// tb_lpi_smoke.sv : bring-up bench of the low-order pointer interpreter
// =============================================================================

module tb_lpi_smoke;

  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int LATENCY = 6;
  localparam int WORD_NUM = STS_NUM / 4;
  localparam int GROUP_NUM = STS_NUM / 3;
  localparam int CHECK_FROM = 21;
  localparam int JUST_FROM = 6;

  // Slots of the bench: one STS-1 of 28 VT1.5, one STS-1 of mixed groups and
  // one AU-4 with a TU-3 and two TUG-3s of TUG-2s
  localparam int SLOT_VT = 0;
  localparam int SLOT_MIX = 5;
  localparam int SLOT_AU4 = 2;

  localparam int MODE_NONE = 0;
  localparam int MODE_VT = 1;
  localparam int MODE_TU3 = 2;
  localparam int MODE_TUG2 = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic          clk;
  logic          rst_n;
  fzo_cfg_glob_t cfg_glob;
  fzo_rx_word_t  word_in;
  fzo_rx_word_t  word_out;
  fzo_clr_t      clr;
  fzo_win_req_t  win_req;
  fzo_win_rsp_t  win_rsp;
  logic          init_busy;
  logic          irq;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fzo_rx_lpi #(
      .STS_NUM(STS_NUM)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_glob_i    (cfg_glob),
      .tick_i        ('0),
      .hpi_lpi_word_i(word_in),
      .lpi_hpm_word_o(word_out),
      .lpi_all_clr_o (clr),
      .win_req_i     (win_req),
      .win_rsp_o     (win_rsp),
      .init_busy_o   (init_busy),
      .irq_o         (irq)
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
  // Structure of the bench line
  // ===========================================================================

  int slot_mode   [STS_MAX];
  int slot_grp    [STS_MAX] [7];
  int lom_test;
  int change_test;
  int host_test;
  int host_max;
  int host_reads;
  bit stream_done;
  int cycle_count;
  int ais_test;

  // Tributary that sends AIS pointers, then NDF, in the AIS scenario
  localparam int AIS_TRIB = SLOT_VT * 28 + 3;
  localparam int AIS_FROM = 7;
  localparam int AIS_TO = 10;
  int errors;
  int checked;
  int starts;
  int justs;
  int ais_bytes;
  int pohs;

  function automatic int au4_rank(int p);
    if (p % GROUP_NUM == SLOT_AU4) return p / GROUP_NUM;
    return -1;
  endfunction

  function automatic int grp_width(int grp);
    return (grp == 1) ? 4 : (grp == 2) ? 12 : 3;
  endfunction

  function automatic int grp_bytes(int grp);
    return 9 * grp_width(grp) - 1;
  endfunction

  function automatic int grp_members(int grp);
    return (grp == 1) ? 3 : (grp == 2) ? 1 : 4;
  endfunction

  function automatic bit [1:0] grp_ss(int grp);
    return (grp == 1) ? 2'b10 : (grp == 2) ? 2'b00 : 2'b11;
  endfunction

  // ===========================================================================
  // Source pointers
  // ===========================================================================

  // Offset of each tributary at the start of each superframe (VT) or frame
  // (TU-3), and its justification in that superframe: 0 none, 1 inc, 2 dec.
  localparam int SF_MAX = 64;
  localparam int FRAME_MAX = 256;
  int vt_off  [STS_MAX*28] [SF_MAX];
  int vt_just [STS_MAX*28] [SF_MAX];
  int tu3_off [ FRAME_MAX];
  int tu3_just[ FRAME_MAX];

  function automatic bit vt_quiet(int p, int s);
    // The source holds still around the multiframe loss of the VT slot and
    // around the structure change of the mixed slot.
    if (lom_test != 0 && p == SLOT_VT && s >= 7 && s <= 13) return 1;
    if (change_test != 0 && p == SLOT_MIX) return 1;
    if (ais_test != 0 && p == SLOT_VT && s >= JUST_FROM && s <= AIS_TO + 2) return 1;
    return 0;
  endfunction

  task automatic plan_sources();
    for (int t = 0; t < STS_MAX * 28; t++) begin
      int p;
      int g;
      int size;
      p            = t / 28;
      g            = (t % 28) / 4;
      size         = 4 * grp_bytes(slot_grp[p][g]);
      vt_off[t][0] = (t * 7 + 3) % size;
      for (int s = 0; s < SF_MAX; s++) begin
        int just;
        just = 0;
        if (s >= JUST_FROM && !vt_quiet(p, s) && (s + t) % 3 == 0) begin
          just = (((s + t) / 3) % 2 == 0) ? 1 : 2;
        end
        vt_just[t][s] = just;
        if (s + 1 < SF_MAX) begin
          vt_off[t][s+1] = (just == 1) ? (vt_off[t][s] + 1) % size :
              (just == 2) ? (vt_off[t][s] + size - 1) % size : vt_off[t][s];
        end
      end
    end
    tu3_off[0] = 500;
    for (int f = 0; f < FRAME_MAX; f++) begin
      int just;
      just = 0;
      if (f >= 24 && f % 4 == 0) just = 1;
      if (f >= 24 && f % 4 == 2) just = 2;
      tu3_just[f] = just;
      if (f + 1 < FRAME_MAX) begin
        tu3_off[f+1] = (just == 1) ? (tu3_off[f] + 1) % 765 :
            (just == 2) ? (tu3_off[f] + 764) % 765 : tu3_off[f];
      end
    end
  endtask

  // Pointer word in effect at superframe s, with the I or D bits inverted
  // when it announces a justification. H1 or V1 is in bits 15:8.
  function automatic bit [15:0] ptr_word(int off, int just, bit [1:0] ss);
    bit [9:0] value;
    value = 10'(off);
    if (just == 1) value = value ^ 10'h2AA;
    if (just == 2) value = value ^ 10'h155;
    return {4'b0110, ss, value};
  endfunction

  // ===========================================================================
  // Multiframe model of the VT path under test
  // ===========================================================================

  typedef struct {
    bit im;
    bit lom;
    int last;
    int seq;
    int oom;
  } mf_t;

  mf_t mf_model[STS_MAX];

  function automatic int h4_value(int p, int n);
    if (lom_test != 0 && p == SLOT_VT && n >= 30 && n <= 41) return 0;
    return (n + 1) % 4;
  endfunction

  task automatic mf_step(int p, int h4);
    bit in_seq;
    in_seq           = (mf_model[p].seq != 0) && (h4 == (mf_model[p].last + 1) % 4);
    mf_model[p].last = h4;
    mf_model[p].seq  = in_seq ? ((mf_model[p].seq < 4) ? mf_model[p].seq + 1 : 4) : 1;
    if (mf_model[p].im) begin
      if (!in_seq) begin
        mf_model[p].im  = 0;
        mf_model[p].oom = 1;
      end
    end else if (mf_model[p].seq == 4) begin
      mf_model[p].im  = 1;
      mf_model[p].lom = 0;
      mf_model[p].oom = 0;
    end else begin
      if (mf_model[p].oom < 8) mf_model[p].oom++;
      if (mf_model[p].oom == 8) mf_model[p].lom = 1;
    end
  endtask

  // ===========================================================================
  // One byte: data, high-order marks and the expected low-order marks
  // ===========================================================================

  typedef struct packed {
    logic           care;
    logic [1:0]     mf_phase;
    logic           mf_valid;
    logic           vbyte;
    logic [1:0]     vbyte_idx;
    logic           vt_spe;
    logic           lo_start;
    fzo_trib_type_e lo_type;
    fzo_trib_t      trib;
    fzo_ptr_state_e lo_ptr_state;
    logic           lo_inc;
    logic           lo_dec;
    logic           lo_ndf;
    logic           lo_srv_fail;
    logic           lopoh;
    logic [3:0]     poh_row;
    logic           own_path;
  } exp_t;

  // Payload bytes of a VT tributary at SPE n, row r and own column v
  task automatic vt_byte(input int p, input int n, input int r, input int g, input int m,
                         input int v, output fzo_byte_t data, inout exp_t exp);
    int t;
    int grp;
    int size;
    int nbytes;
    int phase;
    int s;
    int pos;
    int o_old;
    int o_new;
    int just;
    int state_sf;
    t                = p * 28 + g * 4 + m;
    grp              = slot_grp[p][g];
    nbytes           = grp_bytes(grp);
    size             = 4 * nbytes;
    phase            = n % 4;
    s                = (phase == 0) ? n / 4 - 1 : n / 4;
    data             = 8'(rnd());
    exp.trib         = TRIB_W'(t);
    exp.lo_type      = (grp == 2) ? TRIB_VT6 : (grp == 1) ? TRIB_VT2 : TRIB_VT15;
    exp.lo_ptr_state = PTR_NORM;
    if (s < 0) s = 0;
    o_old    = vt_off[t][s];
    o_new    = vt_off[t][s+1];
    just     = vt_just[t][s];

    // Pointer frame state seen by the marks. The V2 byte still shows the
    // frame before its own decision.
    state_sf = (r == 0 && v == 0 && phase == 1) ? s - 1 : s;
    if (ais_test != 0 && t == AIS_TRIB) begin
      if (state_sf >= AIS_FROM && state_sf <= AIS_FROM + 1) exp.lo_srv_fail = !cfg_glob.sdh;
      if (state_sf >= AIS_FROM + 2 && state_sf <= AIS_TO) begin
        exp.lo_ptr_state = PTR_AIS;
        exp.lo_srv_fail  = 1;
      end
    end

    if (r == 0 && v == 0) begin
      int        sf;
      bit [15:0] word;
      exp.vbyte     = 1;
      exp.vbyte_idx = 2'(phase);
      sf            = (phase == 0) ? n / 4 : s;
      word          = ptr_word(vt_off[t][sf], vt_just[t][sf], grp_ss(grp));
      if (ais_test != 0 && t == AIS_TRIB && sf >= AIS_FROM && sf <= AIS_TO) word = 16'hFFFF;
      if (ais_test != 0 && t == AIS_TRIB && sf == AIS_TO + 1) word[15:12] = 4'b1001;
      unique case (phase)
        0:       data = word[15:8];
        1:       data = word[7:0];
        2: begin
          if (just != 2) data = 8'h00;
          exp.vt_spe   = just == 2;
          exp.lo_start = just == 2 && o_new == nbytes - 1;
          exp.lo_inc   = just == 1;
          exp.lo_dec   = just == 2;
          exp.lo_ndf   = ais_test != 0 && t == AIS_TRIB && s == AIS_TO + 1;
        end
        default: data = 8'h00;
      endcase
    end else begin
      pos = nbytes * ((phase + 3) % 4) + grp_width(grp) * r + v - 1;
      if (pos < nbytes) begin
        exp.vt_spe   = 1;
        exp.lo_start = pos == o_old;
      end else begin
        exp.vt_spe   = !(just == 1 && pos == nbytes);
        exp.lo_start = exp.vt_spe && pos == o_new;
        if (!exp.vt_spe) data = 8'h00;
      end
    end
    exp.care = n >= CHECK_FROM;
  endtask

  // TU-3 bytes of the AU-4 member slot at SPE n, row r, column c
  task automatic tu3_byte(input int p, input int n, input int r, input int c,
                          output fzo_byte_t data, inout exp_t exp);
    int f;
    int at;
    data = 8'(rnd());
    if (c == 0) return;
    if (c == 1 && r > 2) begin
      data = 8'h00;
      return;
    end
    exp.trib         = TRIB_W'(p * 28);
    exp.lo_type      = TRIB_TU3;
    exp.lo_ptr_state = PTR_NORM;
    exp.own_path     = 1;
    exp.care         = n >= CHECK_FROM;
    if (c == 1) begin
      unique case (r)
        0: data = ptr_word(tu3_off[n], tu3_just[n], 2'b10) [15:8];
        1: data = ptr_word(tu3_off[n], tu3_just[n], 2'b10) [7:0];
        default: begin
          data          = (tu3_just[n] == 2) ? data : 8'h00;
          exp.vt_spe    = tu3_just[n] == 2;
          exp.lo_start  = tu3_just[n] == 2 && tu3_off[n+1] == 764;
          exp.lo_inc    = tu3_just[n] == 1;
          exp.lo_dec    = tu3_just[n] == 2;
          exp.vbyte     = 1;
          exp.vbyte_idx = 2;
          if (tu3_just[n] == 2) tu3_poh(764, tu3_off[n+1], exp);
        end
      endcase
      return;
    end
    f            = (r >= 2 || n == 0) ? n : n - 1;
    at           = 85 * ((r + 7) % 9) + c - 2;
    exp.vt_spe   = !(tu3_just[f] == 1 && at == 0);
    exp.lo_start = exp.vt_spe && at == tu3_off[f+1];
    if (exp.vt_spe) tu3_poh(at, tu3_off[f+1], exp);
    if (!exp.vt_spe) data = 8'h00;
  endtask

  // VC-3 POH rows lie in the J1 column, one TU-3 row of 85 positions apart
  task automatic tu3_poh(input int at, input int j1, inout exp_t exp);
    int rel;
    rel = (at - j1 + 765) % 765;
    if (rel % 85 == 0) begin
      exp.lopoh   = 1;
      exp.poh_row = 4'(rel / 85);
    end
  endtask

  // Column k of a VT-structured SPE row, -1 for POH and fixed stuff
  function automatic int vt_col(int mode, int c);
    if (mode == MODE_VT) begin
      if (c == 0 || c == 29 || c == 58) return -1;
      return (c < 29) ? c - 1 : (c < 58) ? c - 2 : c - 3;
    end
    return (c < 3) ? -1 : c - 3;
  endfunction

  task automatic make_byte(input int f, input int row, input int col, input int p,
                           output fzo_byte_t data, output fzo_lane_mark_t mark, output exp_t exp);
    int rank;
    int n;
    int r;
    int c;
    int mode;
    int path;
    bit excluded;
    excluded         = 0;
    mark             = '0;
    exp              = '0;
    data             = 8'(rnd());
    rank             = au4_rank(p);
    mode             = slot_mode[p];
    mark.conc        = (rank >= 0) ? CONC_3C : CONC_1;
    mark.conc_member = rank > 0;
    mark.ptr_state   = (rank > 0) ? PTR_CONC : PTR_NORM;
    mark.path        = (rank >= 0) ? PATH_W'(STS_NUM + SLOT_AU4) : PATH_W'(p);
    if (col < 3) begin
      if (row == 3) begin
        mark.hptr     = 1;
        mark.hptr_idx = 2'(col);
      end
      return;
    end
    n        = (row >= 3) ? f : f - 1;
    r        = (row + 6) % 9;
    c        = col - 3;
    mark.spe = 1;
    if (c == 0 && rank <= 0) begin
      mark.hopoh   = 1;
      mark.poh_row = 4'(r);
      if (r == 0) mark.hoj1 = 1;
      data = 8'h00;
    end
    if (n < 0 || mode == MODE_NONE) return;

    path         = (rank > 0) ? SLOT_AU4 : p;
    // A LOM change at H4 shows from the byte after the H4
    exp.mf_phase = 2'(n % 4);
    exp.mf_valid = !mf_model[path].lom;
    if (c == 0 && r == 5 && rank <= 0) begin
      data = 8'(h4_value(p, n));
      mf_step(p, h4_value(p, n));
    end

    if (mode == MODE_TU3) begin
      fzo_byte_t tu3_data;
      tu3_byte(p, n, r, c, tu3_data, exp);
      if (c > 0) data = tu3_data;
    end else begin
      int k;
      k = vt_col(mode, c);
      if (mode == MODE_TUG2 && c == 1 && r == 0) data = 8'h93;
      if (mode == MODE_TUG2 && c == 1 && r == 1) data = 8'hE0;
      if (k >= 0) begin
        int g;
        int j;
        int grp;
        int m;
        int v;
        g   = k % 7;
        j   = k / 7;
        grp = slot_grp[p][g];
        m   = (grp == 1) ? j % 3 : (grp == 2) ? 0 : j % 4;
        v   = (grp == 1) ? j / 3 : (grp == 2) ? j : j / 4;
        if (grp != 3) begin
          vt_byte(p, n, r, g, m, v, data, exp);
          if (change_test != 0 && p == SLOT_MIX && g == 0) excluded = 1;
          if (mf_model[path].lom) begin
            exp.lo_ptr_state = PTR_AIS;
            exp.lo_srv_fail  = 1;
          end
        end
      end
    end
    exp.care = (n >= CHECK_FROM) && !excluded;
  endtask

  // ===========================================================================
  // Stream and check
  // ===========================================================================

  typedef struct packed {
    logic         structured;
    exp_t [3:0]   exp;
    fzo_rx_word_t word;
  } sent_t;

  sent_t sent_q    [$];
  int    valid_pct;
  int    frames;

  task automatic check_word(sent_t sent, fzo_rx_word_t got);
    fzo_rx_word_t want;
    want = sent.word;
    for (int b = 0; b < 4; b++) begin
      int p;
      p = 4 * int'(sent.word.word_idx) + b;
      if (!sent.word.valid || slot_mode[p] == MODE_NONE || !sent.exp[b].care) begin
        if (!sent.word.valid || slot_mode[p] == MODE_NONE) begin
          if (got.mark[b] != want.mark[b]) begin
            errors++;
            if (errors < 10) $display("pass-through marks changed on slot %0d", p);
          end
        end
        want.mark[b] = got.mark[b];
        continue;
      end
      want.mark[b].mf_phase     = sent.exp[b].mf_phase;
      want.mark[b].mf_valid     = sent.exp[b].mf_valid;
      want.mark[b].vbyte        = sent.exp[b].vbyte;
      want.mark[b].vbyte_idx    = sent.exp[b].vbyte_idx;
      want.mark[b].vt_spe       = sent.exp[b].vt_spe;
      want.mark[b].lo_start     = sent.exp[b].lo_start;
      want.mark[b].lo_type      = sent.exp[b].lo_type;
      want.mark[b].trib         = sent.exp[b].trib;
      want.mark[b].lo_ptr_state = sent.exp[b].lo_ptr_state;
      want.mark[b].lo_inc       = sent.exp[b].lo_inc;
      want.mark[b].lo_dec       = sent.exp[b].lo_dec;
      want.mark[b].lo_ndf       = sent.exp[b].lo_ndf;
      want.mark[b].lo_srv_fail  = sent.exp[b].lo_srv_fail;
      want.mark[b].lopoh        = sent.exp[b].lopoh;
      if (sent.exp[b].lopoh) want.mark[b].poh_row = sent.exp[b].poh_row;
      if (sent.exp[b].own_path) want.mark[b].path = PATH_W'(p);
      checked++;
      pohs += int'(sent.exp[b].lopoh);
      starts += int'(sent.exp[b].lo_start);
      justs += int'(sent.exp[b].lo_inc || sent.exp[b].lo_dec);
      ais_bytes += int'(sent.exp[b].lo_ptr_state == PTR_AIS);
    end
    if (got != want) begin
      errors++;
      if (errors < 20) begin
        $display("mismatch at frame row %0d col %0d word %0d", sent.word.row, sent.word.col,
                 sent.word.word_idx);
        for (int b = 0; b < 4; b++) begin
          if (got.mark[b] != want.mark[b]) begin
            $display("  slot %0d got %p", 4 * int'(sent.word.word_idx) + b, got.mark[b]);
            $display("  slot %0d want %p", 4 * int'(sent.word.word_idx) + b, want.mark[b]);
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Host window
  // ===========================================================================

  task automatic win_access(input bit write, input int addr, input int wdata, output int rdata,
                            output bit err);
    @(negedge clk);
    win_req.req   = 1'b1;
    win_req.write = write;
    win_req.addr  = WIN_AW'(addr);
    win_req.wdata = wdata;
    win_req.wstrb = 4'hF;
    do @(posedge clk); while (!win_rsp.ack);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    @(negedge clk);
    win_req = '0;
  endtask

  function automatic void reg_error(string what, int rdata);
    errors++;
    $display("register %s reads %h", what, rdata);
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  // Clears: one TUG-3 clear per provisioned slot when it enters its mode,
  // and one VT group clear for the change of the mixed slot
  int clr_seen;
  int clr_tug3 [STS_MAX];
  int clr_vtg;

  always @(posedge clk) begin
    if (clr.valid) begin
      clr_seen++;
      if (clr.kind == CLR_TUG3 && clr.group == 0) begin
        clr_tug3[clr.slot]++;
      end else if (clr.kind == CLR_VTG && clr.slot == SLOT_W'(SLOT_MIX) && clr.group == 0) begin
        clr_vtg++;
      end else begin
        errors++;
        $display("unexpected clear kind %0d slot %0d group %0d", clr.kind, clr.slot, clr.group);
      end
    end
  end

  initial begin
    int           rdata;
    bit           err;
    int           words;
    int           f;
    int           latency_seen;
    fzo_rx_word_t next_word;

    if (!$value$plusargs("seed=%d", rnd_state)) rnd_state = 1;
    rnd_state = rnd_state * 2654435761 + 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 30;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 81;
    if (!$value$plusargs("lom=%d", lom_test)) lom_test = 0;
    if (!$value$plusargs("change=%d", change_test)) change_test = 0;
    if (!$value$plusargs("ais=%d", ais_test)) ais_test = 0;
    if (!$value$plusargs("host=%d", host_test)) host_test = 0;
    host_max    = 0;
    host_reads  = 0;
    stream_done = 0;
    errors      = 0;
    checked     = 0;
    clr_seen    = 0;
    clr_vtg     = 0;
    for (int p = 0; p < STS_MAX; p++) clr_tug3[p] = 0;

    for (int p = 0; p < STS_MAX; p++) begin
      slot_mode[p] = MODE_NONE;
      for (int g = 0; g < 7; g++) slot_grp[p][g] = 0;
      mf_model[p] = '{im: 0, lom: 0, last: 0, seq: 0, oom: 0};
    end
    // Every other STS-1 carries 28 VT1.5 in the dense case, so each lane
    // reads a V2 in every valid word of SPE row 0
    if ($test$plusargs("dense")) begin
      for (int p = 0; p < STS_NUM; p++) begin
        if (au4_rank(p) < 0) slot_mode[p] = MODE_VT;
      end
    end
    slot_mode[SLOT_VT]              = MODE_VT;
    slot_mode[SLOT_MIX]             = MODE_VT;
    slot_grp[SLOT_MIX]              = '{1, 2, 0, 1, 3, 2, 0};
    slot_mode[SLOT_AU4]             = MODE_TU3;
    slot_mode[SLOT_AU4+GROUP_NUM]   = MODE_TUG2;
    slot_grp[SLOT_AU4+GROUP_NUM]    = '{0, 1, 1, 2, 0, 0, 1};
    slot_mode[SLOT_AU4+2*GROUP_NUM] = MODE_TUG2;
    slot_grp[SLOT_AU4+2*GROUP_NUM]  = '{1, 1, 1, 1, 1, 1, 1};
    plan_sources();

    cfg_glob = '0;
    if ($test$plusargs("sdh")) cfg_glob.sdh = 1'b1;
    word_in = '0;
    win_req = '0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Provisioning before the first frame
    for (int p = 0; p < STS_NUM; p++) begin
      int value;
      if (slot_mode[p] == MODE_NONE) continue;
      value = slot_mode[p];
      for (int g = 0; g < 7; g++) value |= slot_grp[p][g] << (2 * g + 2);
      win_access(1, 'h100 + p, value, rdata, err);
      win_access(0, 'h100 + p, 0, rdata, err);
      if (err || rdata != value) begin
        errors++;
        $display("SLOT %0d read back %h, want %h", p, rdata, value);
      end
    end
    wait (!init_busy);

    // Registers, against the map of the specification
    win_access(1, 'h000, 3, rdata, err);
    win_access(0, 'h000, 0, rdata, err);
    if (err || rdata != 3) reg_error("CTRL", rdata);
    win_access(1, 'h000, 0, rdata, err);
    win_access(1, 'h002, 'h7, rdata, err);
    win_access(0, 'h002, 0, rdata, err);
    if (err || rdata != 'h7) reg_error("IRQ_MASK", rdata);
    win_access(1, 'h002, 0, rdata, err);
    win_access(0, 'h003, 0, rdata, err);
    if (err || rdata != 0) reg_error("STATUS", rdata);
    win_access(0, 'h004, 0, rdata, err);
    if (!err) reg_error("unmapped 0x004", rdata);
    win_access(0, 'h100 + STS_NUM, 0, rdata, err);
    if (!err) reg_error("SLOT past the build", rdata);
    win_access(0, 'h2000 + 28, 0, rdata, err);
    if (!err) reg_error("TRIB member 28", rdata);
    win_access(0, 'h2000 + 32 * SLOT_VT, 0, rdata, err);
    if (err || rdata != 'h2C00) reg_error("TRIB before traffic", rdata);

    // Tributary reads in the idle cycles of the stream, timed against the
    // bound of the specification
    if (host_test != 0 && change_test == 0) begin
      fork
        begin
          int slots[5] = '{
              SLOT_VT,
              SLOT_MIX,
              SLOT_AU4,
              SLOT_AU4 + GROUP_NUM,
              SLOT_AU4 + 2 * GROUP_NUM
          };
          while (!stream_done) begin
            int rd;
            bit rd_err;
            int p;
            int tslot;
            int start;
            p     = slots[rnd()%5];
            tslot = (slot_mode[p] == MODE_TU3) ? 0 : int'(rnd() % 28);
            start = cycle_count;
            win_access(0, 'h2000 + 32 * p + tslot, 0, rd, rd_err);
            if (cycle_count - start > host_max) host_max = cycle_count - start;
            host_reads++;
            if (rd_err) begin
              errors++;
              $display("TRIB read of slot %0d answered an error", p);
            end
          end
        end
      join_none
    end

    // Frames
    latency_seen = -1;
    for (f = 0; f < frames; f++) begin
      if (change_test != 0 && f == 26) begin
        fork
          begin
            int value;
            value                 = MODE_VT;
            slot_grp[SLOT_MIX][0] = 0;
            for (int g = 0; g < 7; g++) value |= slot_grp[SLOT_MIX][g] << (2 * g + 2);
            win_access(1, 'h100 + SLOT_MIX, value, rdata, err);
          end
        join_none
      end
      for (int row = 0; row < 9; row++) begin
        for (int col = 0; col < 90; col++) begin
          for (int w = 0; w < WORD_NUM; w++) begin
            sent_t sent;
            while (int'(rnd() % 100) >= valid_pct) begin
              sent          = '0;
              sent.word.row = fzo_row_t'(row);
              drive_word(sent);
            end
            sent               = '0;
            next_word          = '0;
            next_word.valid    = 1'b1;
            next_word.fs       = (row == 0 && col == 0 && w == 0);
            next_word.row      = fzo_row_t'(row);
            next_word.col      = fzo_col_t'(col);
            next_word.word_idx = fzo_word_idx_t'(w);
            for (int b = 0; b < 4; b++) begin
              fzo_byte_t      data;
              fzo_lane_mark_t mark;
              exp_t           exp;
              make_byte(f, row, col, 4 * w + b, data, mark, exp);
              next_word.data[31-8*b-:8] = data;
              next_word.mark[b]         = mark;
              sent.exp[b]               = exp;
            end
            sent.word = next_word;
            drive_word(sent);
          end
        end
      end
    end
    repeat (LATENCY + 2) drive_word('0);
    stream_done = 1;
    repeat (STS_NUM * 100) @(negedge clk);
    if (host_test != 0) begin
      $display("%0d TRIB reads during traffic, longest %0d cycles", host_reads, host_max);
      if (host_reads == 0 || host_max > ((STS_NUM == 48) ? 1000 : 4000)) begin
        errors++;
        $display("TRIB read bound missed");
      end
    end

    // Tributary record read back
    win_access(0, 'h2000 + 32 * SLOT_VT + 5, 0, rdata, err);
    $display("TRIB slot %0d trib 5: %h", SLOT_VT, rdata);
    if (err || ((rdata >> 10) & 7) != PTR_NORM) begin
      errors++;
      $display("TRIB read wrong: err %0d data %h", err, rdata);
    end
    win_access(0, 'h300 + SLOT_VT, 0, rdata, err);
    $display("PATH slot %0d: %h", SLOT_VT, rdata);
    if (err || (rdata & 'h1F) != (16'h14 | ((frames - 1) % 4))) reg_error("PATH", rdata);
    for (int p = 0; p < STS_NUM; p++) begin
      int value;
      value = (slot_mode[p] == MODE_TU3) ? MODE_TU3 : slot_mode[p];
      if (slot_mode[p] == MODE_VT || slot_mode[p] == MODE_TUG2) begin
        for (int g = 0; g < 7; g++) value |= slot_grp[p][g] << (2 * g + 2);
      end
      win_access(0, 'h200 + p, 0, rdata, err);
      if (err || rdata != value) reg_error($sformatf("ACTIVE %0d", p), rdata);
    end
    for (int p = 0; p < STS_NUM; p++) begin
      if (clr_tug3[p] != ((slot_mode[p] == MODE_NONE) ? 0 : 1)) begin
        errors++;
        $display("slot %0d posted %0d TUG-3 clears", p, clr_tug3[p]);
      end
    end
    if (clr_vtg != ((change_test != 0) ? 1 : 0)) begin
      errors++;
      $display("%0d VT group clears posted for the structure change", clr_vtg);
    end

    $display(
        "checked %0d bytes (%0d starts, %0d VC-3 POH, %0d justifications, %0d under AIS), %0d errors",
        checked, starts, pohs, justs, ais_bytes, errors);
    if ((lom_test != 0 || ais_test != 0) && ais_bytes == 0) begin
      errors++;
      $display("no byte was checked under multiframe loss");
    end
    if (errors == 0 && checked > 0 && starts > 0 && justs > 0 && pohs > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Each call is one cycle. The output seen at this falling edge belongs to
  // the word driven LATENCY falling edges earlier.
  task automatic drive_word(sent_t sent);
    @(negedge clk);
    if (sent_q.size() == LATENCY) check_word(sent_q.pop_front(), word_out);
    sent_q.push_back(sent);
    word_in = sent.word;
  endtask

endmodule
