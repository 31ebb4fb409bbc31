// =============================================================================
// tb_dcpm.sv : correlator unit testbench with specification model
// =============================================================================

module tb_dcpm;
  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned LEAF_NUM = PATH_NUM / 32;
  localparam int unsigned KEEP_W = DEF_HP_INIT + 1;
  localparam int unsigned PROV_W = $bits(fzo_prov_t);
  localparam int unsigned PROV_ERDI = PROV_W - 1;
  localparam int unsigned ACT_LATENCY = 4;
  localparam int unsigned STAT_SF = 14;

  // Word offsets
  localparam int unsigned A_SUMMARY = 'h000;
  localparam int unsigned A_MASK_RS = 'h001;
  localparam int unsigned A_MASK_MS = 'h002;
  localparam int unsigned A_MASK_HP = 'h003;
  localparam int unsigned A_RS_STATUS = 'h004;
  localparam int unsigned A_MS_STATUS = 'h005;
  localparam int unsigned A_RS_CHANGE = 'h006;
  localparam int unsigned A_MS_CHANGE = 'h007;
  localparam int unsigned A_BER_MS = 'h008;
  localparam int unsigned A_BER_HP = 'h009;
  localparam int unsigned A_DEG_MS = 'h00A;
  localparam int unsigned A_DEG_HP = 'h00B;
  localparam int unsigned A_LEAF = 'h010;
  localparam int unsigned A_RS_PM0 = 'h020;
  localparam int unsigned A_RS_PM1 = 'h021;
  localparam int unsigned A_MS_PM0 = 'h024;
  localparam int unsigned A_MS_PM1 = 'h025;
  localparam int unsigned A_STATUS = 'h1000;
  localparam int unsigned A_CHANGE = 'h1400;
  localparam int unsigned A_CFG = 'h1800;
  localparam int unsigned GROUP_NUM = STS_NUM / 3;
  localparam int unsigned INIT_CYCLES = STS_NUM * 28 / LANE_NUM;
  localparam int unsigned A_PM = 'h2000;
  localparam int unsigned A_TPM = 'h20000;
  localparam int unsigned A_MASK_LP = 'h018;
  localparam int unsigned A_BER_LP = 'h019;
  localparam int unsigned A_DEG_LP = 'h01A;
  localparam int unsigned A_TRIB_NEXT = 'h01B;
  localparam int unsigned A_TSTATUS = 'h8000;
  localparam int unsigned A_TCHANGE = 'hC000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  fzo_cfg_glob_t                cfg_glob;
  fzo_tick_t                    tick;
  fzo_event_t                   soh_ev;
  fzo_event_t    [LANE_NUM-1:0] hpm_ev;
  fzo_event_t    [LANE_NUM-1:0] lpm_ev;
  logic          [ STS_MAX-1:0] es_ais;
  fzo_prot_t                    prot;
  logic                         line_sf;
  logic                         line_sd;
  fzo_clr_t                     hpi_clr;
  fzo_clr_t                     lpi_clr;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  logic                         init_busy;
  logic                         irq;

  // low-order and back-reporting ports
  fzo_trib_t     [LANE_NUM-1:0] lpm_ais_trib;
  logic          [LANE_NUM-1:0] lpm_ais;
  logic          [ STS_MAX-1:0] tu3_ais;
  logic          [  REIL_W-1:0] line_rei;
  logic                         line_rdi;
  logic                         line_take;
  logic          [  REIL_W-1:0] line_rei_max;
  fzo_back_req_t [LANE_NUM-1:0] path_req;
  fzo_back_rsp_t [LANE_NUM-1:0] path_rsp;
  fzo_back_req_t [LANE_NUM-1:0] trib_req;
  fzo_back_rsp_t [LANE_NUM-1:0] trib_rsp;

  always #5 clk = ~clk;

  fzo_dcpm #(
      .STS_NUM(STS_NUM)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_glob_i            (cfg_glob),
      .tick_i                (tick),
      .hpi_all_clr_i         (hpi_clr),
      .lpi_all_clr_i         (lpi_clr),
      .soh_dcpm_event_i      (soh_ev),
      .hpm_dcpm_event_i      (hpm_ev),
      .lpm_dcpm_event_i      (lpm_ev),
      .dcpm_es_ais_o         (es_ais),
      .lpm_dcpm_ais_trib_i   (lpm_ais_trib),
      .dcpm_lpm_ais_o        (lpm_ais),
      .dcpm_lpm_tu3_ais_o    (tu3_ais),
      .dcpm_tx_line_rei_o    (line_rei),
      .dcpm_tx_line_rdi_o    (line_rdi),
      .tx_dcpm_line_take_i   (line_take),
      .tx_dcpm_line_rei_max_i(line_rei_max),
      .tx_dcpm_path_req_i    (path_req),
      .dcpm_tx_path_rsp_o    (path_rsp),
      .tx_dcpm_trib_req_i    (trib_req),
      .dcpm_tx_trib_rsp_o    (trib_rsp),
      .dcpm_prot_o           (prot),
      .dcpm_line_sf_o        (line_sf),
      .dcpm_line_sd_o        (line_sd),
      .win_req_i             (win_req),
      .win_rsp_o             (win_rsp),
      .init_busy_o           (init_busy),
      .irq_o                 (irq)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================

  logic        [KEEP_W-1:0] m_def     [PATH_NUM];
  logic                     m_present [PATH_NUM];
  logic        [PROV_W-1:0] m_prov    [PATH_NUM];
  logic        [       4:0] m_rs;
  logic        [       2:0] m_ms;
  logic                     m_sdh;

  // per-second counts of the path and line channels
  int unsigned              m_ne      [PATH_NUM];
  int unsigned              m_fe      [PATH_NUM];
  int unsigned              m_pji     [PATH_NUM];
  int unsigned              m_pjd     [PATH_NUM];
  int unsigned              m_line_ne [       2];
  int unsigned              m_line_fe [       2];
  logic                     m_line_nds[       2];
  logic                     m_line_fds[       2];
  logic                     m_line_ofs[       2];

  logic                     err_flag;
  int unsigned              cycle;
  int unsigned              seed;
  int unsigned              watchdog;
  string                    test;

  function automatic logic mode_on(logic [1:0] mode, logic dflt);
    if (mode == 2'd1) return 1'b0;
    if (mode == 2'd2) return 1'b1;
    return dflt;
  endfunction

  function automatic logic m_line_ais();
    return m_rs[DEF_RS_LOS] | m_rs[DEF_RS_LOF] | (m_rs[DEF_RS_TIM] & m_rs[DEF_RS_TIM_AIS]) |
        m_ms[DEF_MS_AIS];
  endfunction

  function automatic logic m_ptr_fail(logic [KEEP_W-1:0] d);
    return d[DEF_HP_AIS] | d[DEF_HP_LOP] | d[DEF_HP_SRV] | d[DEF_HP_INIT];
  endfunction

  // Path AIS-P action (spec section 4.2)
  function automatic logic m_path_ais(int unsigned p);
    logic [KEEP_W-1:0] d;
    logic [PROV_W-1:0] c;
    logic              term;
    if (!m_present[p]) return 1'b0;
    d = m_def[p];
    c = m_prov[p];
    term = (d[DEF_HP_TIM] & mode_on(c[2:1], m_sdh)) | (d[DEF_HP_UNEQ] & mode_on(c[4:3], m_sdh)) |
        (d[DEF_HP_PLM] & mode_on(c[6:5], 1'b1));
    return m_ptr_fail(d) | (!c[0] & term);
  endfunction

  // Path SF (spec section 5)
  function automatic logic m_path_sf(int unsigned p);
    logic [KEEP_W-1:0] d;
    logic              nim;
    logic              extra;
    if (!m_present[p]) return 1'b0;
    d   = m_def[p];
    nim = m_prov[p][0];
    if (m_sdh && !nim) extra = d[DEF_HP_UNEQ] | d[DEF_HP_TIM] | d[DEF_HP_PLM];
    else if (m_sdh) extra = d[DEF_HP_UNEQ] | d[DEF_HP_TIM] | d[DEF_HP_VCAIS];
    else if (!nim) extra = d[DEF_HP_PLM];
    else extra = d[DEF_HP_UNEQ] | d[DEF_HP_PDI];
    return m_line_ais() | m_ptr_fail(d) | extra;
  endfunction

  // Elastic store bits (spec section 4.5)
  function automatic logic [STS_MAX-1:0] m_es_ais();
    logic [STS_MAX-1:0] v;
    v = '0;
    for (int unsigned s = 0; s < STS_NUM; s++) begin
      if (s < GROUP_NUM && m_present[STS_NUM+s]) v[s] = m_line_ais() | m_path_ais(STS_NUM + s);
      else v[s] = m_line_ais() | m_path_ais(s);
    end
    return v;
  endfunction

  function automatic int unsigned sat16(int unsigned value);
    return (value > 65535) ? 65535 : value;
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic fail(string why);
    $fatal(1, "TEST FAILED: %s (cycle %0d)", why, cycle);
  endtask

  // Every bench step ends one time unit after a clock edge
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > watchdog) fail("watchdog");
  endtask

  task automatic clear_inputs();
    soh_ev  = '0;
    hpm_ev  = '0;
    tick    = '0;
    hpi_clr = '0;
    lpi_clr = '0;
  endtask

  function automatic fzo_event_t make_hp(int unsigned p, logic [KEEP_W-1:0] d);
    fzo_event_t e;
    e        = '0;
    e.valid  = 1'b1;
    e.layer  = LAYER_HP;
    e.chan   = CHAN_W'(p);
    e.prov   = fzo_prov_t'(m_prov[p]);
    e.defect = DEF_W'(d);
    return e;
  endfunction

  function automatic fzo_event_t make_line(logic ms, logic [4:0] d);
    fzo_event_t e;
    e        = '0;
    e.valid  = 1'b1;
    e.layer  = ms ? LAYER_MS : LAYER_RS;
    e.defect = DEF_W'(d);
    return e;
  endfunction

  // Applies a path record to the model, counts included
  task automatic model_hp(fzo_event_t e);
    int unsigned p;
    logic        block;
    p            = int'(e.chan);
    m_def[p]     = e.defect[KEEP_W-1:0];
    m_present[p] = 1'b1;
    block        = m_sdh || e.prov.erdi_en;
    if (e.bip_valid) m_ne[p] = sat16(m_ne[p] + (block ? int'(e.bip_err != 0) : int'(e.bip_err)));
    if (e.rei_valid) m_fe[p] = sat16(m_fe[p] + (block ? int'(e.rei != 0) : int'(e.rei)));
    m_pji[p] = sat16(m_pji[p] + int'(e.pj_inc));
    m_pjd[p] = sat16(m_pjd[p] + int'(e.pj_dec));
  endtask

  task automatic model_line(fzo_event_t e);
    int unsigned c;
    c = (e.layer == LAYER_MS) ? 1 : 0;
    if (c == 0) m_rs = e.defect[4:0];
    else m_ms = e.defect[2:0];
    if (e.bip_valid)
      m_line_ne[c] = sat16(m_line_ne[c] + (m_sdh ? int'(e.bip_err != 0) : int'(e.bip_err)));
    if (e.rei_valid && c == 1)
      m_line_fe[c] = sat16(m_line_fe[c] + (m_sdh ? int'(e.rei != 0) : int'(e.rei)));
    if (c == 0) begin
      m_line_nds[0] |= e.defect[DEF_RS_LOS] | e.defect[DEF_RS_LOF] | (m_sdh & e.defect[DEF_RS_TIM]);
      m_line_ofs[0] |= e.defect[DEF_RS_OOF] | e.defect[DEF_RS_LOF];
    end else begin
      m_line_nds[1] |= m_rs[DEF_RS_LOS] | m_rs[DEF_RS_LOF] |
          (m_rs[DEF_RS_TIM] & m_rs[DEF_RS_TIM_AIS]) | e.defect[DEF_MS_AIS];
      m_line_fds[1] |= e.defect[DEF_MS_RDI];
    end
  endtask

  task automatic model_clear_counts();
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      m_ne[p]  = 0;
      m_fe[p]  = 0;
      m_pji[p] = 0;
      m_pjd[p] = 0;
    end
    for (int unsigned c = 0; c < 2; c++) begin
      m_line_ne[c]  = 0;
      m_line_fe[c]  = 0;
      m_line_nds[c] = 1'b0;
      m_line_fds[c] = 1'b0;
      m_line_ofs[c] = 1'b0;
    end
  endtask

  task automatic model_reset();
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      m_def[p]     = '0;
      m_present[p] = 1'b0;
      m_prov[p]    = '0;
    end
    m_rs = '0;
    m_ms = '0;
    model_clear_counts();
  endtask

  // Host access: request in this step, answer three steps later
  task automatic host(input logic write, input int unsigned addr, input logic [31:0] wdata,
                      output logic [31:0] rdata, output logic err);
    int unsigned wait_cycles;
    win_req       = '0;
    win_req.req   = 1'b1;
    win_req.write = write;
    win_req.addr  = WIN_AW'(addr);
    win_req.wdata = wdata;
    wait_cycles   = 0;
    do begin
      step();
      wait_cycles++;
      if (wait_cycles > 8) fail($sformatf("no ack for address %h", addr));
    end while (!win_rsp.ack);
    if (wait_cycles != 3) fail($sformatf("ack after %0d cycles", wait_cycles));
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    // the request stays high through the ack cycle and drops after it
    step();
    win_req = '0;
    step();
  endtask

  task automatic host_read(input int unsigned addr, output logic [31:0] rdata);
    logic err;
    host(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("read of %h answered err", addr));
  endtask

  task automatic host_write(input int unsigned addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        err;
    host(1'b1, addr, wdata, rdata, err);
    if (err) fail($sformatf("write of %h answered err", addr));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_inputs();
    win_req = '0;
    repeat (3) step();
    rst_n = 1'b1;
    model_reset();
  endtask

  // The count tables sweep for exactly INIT_CYCLES cycles after reset
  task automatic wait_init(input bit from_reset = 1'b0);
    int unsigned busy_cycles;
    busy_cycles = 0;
    while (init_busy === 1'b1) begin
      step();
      busy_cycles++;
      if (busy_cycles > INIT_CYCLES) fail("init_busy longer than the table sweep");
    end
    if (from_reset && busy_cycles + 1 < INIT_CYCLES)
      fail($sformatf("init_busy for %0d cycles", busy_cycles));
  endtask

  task automatic settle(int unsigned cycles);
    clear_inputs();
    repeat (cycles) step();
  endtask

  // Records for every path with the model's vectors, one lane port each
  task automatic send_all_paths();
    for (int unsigned base = 0; base < PATH_NUM; base += LANE_NUM) begin
      clear_inputs();
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        hpm_ev[l]         = make_hp(base + l, m_def[base+l]);
        m_present[base+l] = 1'b1;
      end
      step();
    end
    clear_inputs();
  endtask

  task automatic check_es_ais(string where);
    logic [STS_MAX-1:0] expect_ais;
    expect_ais = m_es_ais();
    if (es_ais !== expect_ais) begin
      for (int unsigned s = 0; s < STS_NUM; s++) begin
        if (es_ais[s] !== expect_ais[s]) begin
          fail($sformatf("%s: slot %0d AIS %b expected %b", where, s, es_ais[s], expect_ais[s]));
        end
      end
      fail($sformatf("%s: AIS bits above STS_NUM set", where));
    end
  endtask

  task automatic check_path_status(int unsigned p, string where);
    logic [31:0] rdata;
    logic [31:0] expect_status;
    host_read(A_STATUS + p, rdata);
    expect_status          = 32'(m_def[p]);
    expect_status[STAT_SF] = m_path_sf(p);
    expect_status[18]      = m_path_ais(p);
    expect_status[19]      = m_present[p];
    expect_status[27:20]   = m_prov[p];
    if (rdata !== expect_status) begin
      fail($sformatf("%s: path %0d status %h expected %h", where, p, rdata, expect_status));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Consequent action table: random vectors and provisioning in both standards
  task automatic test_actions();
    for (int unsigned round = 0; round < 24; round++) begin
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      for (int unsigned p = 0; p < PATH_NUM; p++) begin
        // provisioning travels in every record, zero in the first round
        m_prov[p] = (round == 0) ? '0 : PROV_W'($urandom());
        // single defects mostly, so every row of the table is seen alone
        if ($urandom_range(3) == 0) m_def[p] = KEEP_W'($urandom());
        else if ($urandom_range(4) == 0) m_def[p] = '0;
        else m_def[p] = KEEP_W'(1) << $urandom_range(KEEP_W - 1);
        m_def[p][DEF_HP_LOM] = 1'b0;
      end
      m_rs   = (round % 6 == 5) ? 5'(1 << $urandom_range(4)) : '0;
      m_ms   = (round % 8 == 7) ? 3'b001 : '0;
      soh_ev = make_line(1'b0, m_rs);
      step();
      soh_ev = make_line(1'b1, 5'(m_ms));
      step();
      send_all_paths();
      settle(ACT_LATENCY + 1);
      check_es_ais("actions");
      if (line_sf !== m_line_ais()) fail("line SF");
      for (int unsigned p = 0; p < PATH_NUM; p += 1 + $urandom_range(2)) begin
        check_path_status(p, "actions");
      end
    end
  endtask

  // Latency from a record to the elastic store bit, both directions
  task automatic test_ais_timing();
    int unsigned p;
    int unsigned seen;
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    send_all_paths();
    settle(8);
    check_es_ais("idle");
    for (int unsigned round = 0; round < 40; round++) begin
      // set in even rounds and clear in odd ones, with every other path clear,
      // never on a head slot, whose own path is hidden by its present group
      if (!round[0]) p = GROUP_NUM + $urandom_range(PATH_NUM - GROUP_NUM - 1);
      m_def[p]           = round[0] ? '0 : (KEEP_W'(1) << DEF_HP_AIS);
      hpm_ev[p%LANE_NUM] = make_hp(p, m_def[p]);
      seen               = 0;
      for (int unsigned c = 1; c <= ACT_LATENCY + 2; c++) begin
        step();
        clear_inputs();
        if (es_ais === m_es_ais() && seen == 0) seen = c;
      end
      if (seen != ACT_LATENCY) fail($sformatf("AIS after %0d cycles", seen));
      check_es_ais("timing");
    end
    $display("FIGURE dcpm_ais_latency_cycles %0d", ACT_LATENCY);
  endtask

  // Every port carries a record in every cycle for one frame
  task automatic test_burst();
    int unsigned               frame_cycles;
    logic        [STS_MAX-1:0] expect_pipe  [ACT_LATENCY+1];
    logic        [       31:0] rdata;
    frame_cycles = cycles_per_frame(STS_NUM);
    m_sdh        = $urandom_range(1);
    cfg_glob.sdh = m_sdh;
    for (int unsigned k = 0; k <= ACT_LATENCY; k++) expect_pipe[k] = '0;
    // ERDI on about half the paths, so SONET counts both violations and blocks
    for (int unsigned p = 0; p < PATH_NUM; p++) m_prov[p][PROV_ERDI] = 1'($urandom_range(1));
    // counts start on a clean second
    tick.sec = 1'b1;
    step();
    tick.sec = 1'b0;
    model_clear_counts();
    for (int unsigned c = 0; c < frame_cycles; c++) begin
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        int unsigned p;
        fzo_event_t  e;
        p                    = l + LANE_NUM * $urandom_range(PATH_NUM / LANE_NUM - 1);
        e                    = make_hp(p, ($urandom_range(7) == 0) ? KEEP_W'($urandom()) : '0);
        e.defect[DEF_HP_LOM] = 1'b0;
        e.bip_valid          = $urandom_range(1);
        e.bip_err            = e.bip_valid ? CNT_W'($urandom_range(9)) : '0;
        e.rei_valid          = $urandom_range(1);
        e.rei                = e.rei_valid ? CNT_W'($urandom_range(9)) : '0;
        e.pj_inc             = 2'($urandom_range(3));
        e.pj_dec             = 2'($urandom_range(3));
        hpm_ev[l]            = e;
        model_hp(e);
      end
      soh_ev = make_line(c[0], ($urandom_range(15) == 0) ? 5'($urandom()) : '0);
      if (c[0]) soh_ev.defect = soh_ev.defect & 16'h0007;
      soh_ev.bip_valid = 1'b1;
      soh_ev.bip_err   = CNT_W'($urandom_range(3));
      soh_ev.rei_valid = c[0];
      soh_ev.rei       = c[0] ? CNT_W'($urandom_range(3)) : '0;
      model_line(soh_ev);
      for (int unsigned k = ACT_LATENCY; k > 0; k--) expect_pipe[k] = expect_pipe[k-1];
      expect_pipe[0] = m_es_ais();
      step();
      if (c >= ACT_LATENCY && es_ais !== expect_pipe[ACT_LATENCY-1]) begin
        fail("AIS differs from the model during the burst");
      end
    end
    clear_inputs();
    // the records of the last cycle still count in this second
    tick.sec = 1'b1;
    step();
    tick.sec = 1'b0;
    settle(6);
    check_es_ais("after burst");
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      check_path_status(p, "burst");
      host_read(A_PM + 4 * p, rdata);
      if (rdata !== {16'(m_fe[p]), 16'(m_ne[p])}) begin
        fail($sformatf("path %0d PM0 %h expected %h", p, rdata, {16'(m_fe[p]), 16'(m_ne[p])}));
      end
      host_read(A_PM + 4 * p + 1, rdata);
      if (rdata !== {16'(m_pjd[p]), 16'(m_pji[p])}) begin
        fail($sformatf("path %0d PM1 %h expected %h", p, rdata, {16'(m_pjd[p]), 16'(m_pji[p])}));
      end
    end
    host_read(A_RS_PM0, rdata);
    if (rdata !== 32'(m_line_ne[0])) fail($sformatf("RS PM0 %h", rdata));
    host_read(A_RS_PM1, rdata);
    if (rdata !== {29'd0, m_line_ofs[0], 1'b0, m_line_nds[0]}) fail($sformatf("RS PM1 %h", rdata));
    host_read(A_MS_PM0, rdata);
    if (rdata !== {16'(m_line_fe[1]), 16'(m_line_ne[1])}) fail($sformatf("MS PM0 %h", rdata));
    host_read(A_MS_PM1, rdata);
    if (rdata !== {30'd0, m_line_fds[1], m_line_nds[1]}) fail($sformatf("MS PM1 %h", rdata));
    $display("FIGURE dcpm_burst_records %0d", frame_cycles * (LANE_NUM + 1));
  endtask

  // Change bits, masks, the four-read search and clear races
  task automatic test_irq();
    logic        [31:0] rdata;
    int unsigned        p;
    int unsigned        g;
    m_sdh        = 1'b1;
    cfg_glob.sdh = 1'b1;
    send_all_paths();
    settle(8);
    // clean start
    for (int unsigned q = 0; q < PATH_NUM; q++) host_write(A_CHANGE + q, '1);
    host_write(A_RS_CHANGE, '1);
    host_write(A_MS_CHANGE, '1);
    host_write(A_MASK_HP, 32'h3ffff);
    host_write(A_MASK_RS, 32'h3ffff);
    host_write(A_MASK_MS, 32'h3ffff);
    settle(4);
    if (irq !== 1'b0) fail("irq set after clearing");
    for (int unsigned round = 0; round < 30; round++) begin
      p                  = $urandom_range(PATH_NUM - 1);
      m_def[p]           = m_def[p] ^ (KEEP_W'(1) << $urandom_range(7));
      hpm_ev[p%LANE_NUM] = make_hp(p, m_def[p]);
      step();
      clear_inputs();
      settle(6);
      if (irq !== 1'b1) fail("irq not raised by a change");
      // four reads: the global summary is the host's, then these three
      host_read(A_SUMMARY, rdata);
      g = p / 32;
      if (rdata !== (32'(1) << (8 + g))) fail($sformatf("summary %h for path %0d", rdata, p));
      host_read(A_LEAF + g, rdata);
      if (rdata !== (32'(1) << (p % 32))) fail($sformatf("leaf %h for path %0d", rdata, p));
      host_read(A_CHANGE + p, rdata);
      if (rdata[KEEP_W-1:0] == '0) fail("change word empty");
      // race: the clear meets a new change of the same bit
      if (round[0]) begin
        logic [31:0] dummy;
        logic        err;
        m_def[p]           = m_def[p] ^ KEEP_W'(1);
        hpm_ev[p%LANE_NUM] = make_hp(p, m_def[p]);
        fork
          host(1'b1, A_CHANGE + p, rdata | 32'h1, dummy, err);
          begin
            step();
            clear_inputs();
          end
        join
        settle(6);
        host_read(A_CHANGE + p, rdata);
        if (rdata[0] !== 1'b1) fail("change in the clear cycle lost");
        if (irq !== 1'b1) fail("irq dropped with a change pending");
        host_write(A_CHANGE + p, rdata);
      end else begin
        host_write(A_CHANGE + p, rdata);
      end
      settle(6);
      if (irq !== 1'b0) fail("irq stays after the clear");
    end
    // mask hides a change
    host_write(A_MASK_HP, 32'h0);
    p                  = $urandom_range(PATH_NUM - 1);
    m_def[p]           = m_def[p] ^ (KEEP_W'(1) << DEF_HP_RDI);
    hpm_ev[p%LANE_NUM] = make_hp(p, m_def[p]);
    step();
    settle(6);
    if (irq !== 1'b0) fail("masked change raised irq");
    host_write(A_MASK_HP, 32'(1) << DEF_HP_RDI);
    settle(5);
    if (irq !== 1'b1) fail("unmasked change did not raise irq");
    // section channel found in three reads
    host_write(A_MASK_HP, 32'h0);
    soh_ev = make_line(1'b0, 5'(1) << DEF_RS_LOF);
    step();
    settle(6);
    // LOF also raises SF of the MS channel
    host_read(A_SUMMARY, rdata);
    if (rdata !== 32'h3) fail($sformatf("summary %h for RS", rdata));
    host_read(A_RS_CHANGE, rdata);
    if (rdata[DEF_RS_LOF] !== 1'b1 || rdata[STAT_SF] !== 1'b1) fail("RS change word");
    host_write(A_RS_CHANGE, rdata);
    host_read(A_MS_CHANGE, rdata);
    if (rdata !== (32'(1) << STAT_SF)) fail($sformatf("MS change word %h", rdata));
    host_write(A_MS_CHANGE, rdata);
    settle(5);
    if (irq !== 1'b0) fail("irq stays after the RS clear");
    $display("FIGURE dcpm_irq_search_reads 4");
  endtask

  // SF events under LOS and back, one event a cycle, none lost
  task automatic test_sfsd();
    int unsigned events;
    int unsigned first;
    int unsigned last;
    logic        seen_rs;
    logic        seen_ms;
    logic        seen_path[PATH_NUM];
    for (int unsigned pass = 0; pass < 2; pass++) begin
      m_sdh        = pass[0];
      cfg_glob.sdh = m_sdh;
      for (int unsigned p = 0; p < PATH_NUM; p++) m_def[p] = '0;
      send_all_paths();
      settle(PATH_NUM + 8);
      for (int unsigned onoff = 0; onoff < 2; onoff++) begin
        m_rs   = (onoff == 0) ? (5'(1) << DEF_RS_LOS) : '0;
        soh_ev = make_line(1'b0, m_rs);
        step();
        clear_inputs();
        events  = 0;
        first   = 0;
        last    = 0;
        seen_rs = 1'b0;
        seen_ms = 1'b0;
        for (int unsigned p = 0; p < PATH_NUM; p++) seen_path[p] = 1'b0;
        for (int unsigned c = 1; c < 2 * PATH_NUM + 16; c++) begin
          step();
          if (prot.valid) begin
            logic want;
            want = (onoff == 0);
            if (prot.sf !== want || prot.sd !== 1'b0) fail("event value");
            if (prot.layer == LAYER_RS) begin
              if (seen_rs) fail("RS event twice");
              seen_rs = 1'b1;
            end else if (prot.layer == LAYER_MS) begin
              if (seen_ms) fail("MS event twice");
              seen_ms = 1'b1;
            end else if (prot.layer == LAYER_HP) begin
              if (seen_path[prot.chan]) fail("path event twice");
              seen_path[prot.chan] = 1'b1;
            end else begin
              fail("event layer");
            end
            if (events == 0) first = c;
            last = c;
            events++;
          end
        end
        if (events != PATH_NUM + 2)
          fail($sformatf("%0d SF events, expected %0d", events, PATH_NUM + 2));
        if (last - first + 1 > PATH_NUM + 2 + 1) fail("burst not sent one a cycle");
        if (last > PATH_NUM + 2 + 8) fail($sformatf("last event after %0d cycles", last));
        if (line_sf !== (onoff == 0)) fail("line SF level");
        $display("FIGURE dcpm_sf_burst_last_event_cycles %0d", last);
      end
    end
  endtask

  // A read in the swap cycle and reads around it see whole seconds
  task automatic test_pm_swap();
    logic        [31:0] rdata;
    int unsigned        p;
    int unsigned        prev_ne;
    int unsigned        older_ne;
    int unsigned        expect_ne;
    prev_ne      = 0;
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    p            = $urandom_range(PATH_NUM - 1);
    tick.sec     = 1'b1;
    step();
    clear_inputs();
    for (int unsigned round = 0; round < 20; round++) begin
      fzo_event_t  e;
      int unsigned offset;
      model_clear_counts();
      for (int unsigned k = 0; k < 10; k++) begin
        e                  = make_hp(p, '0);
        e.bip_valid        = 1'b1;
        e.bip_err          = CNT_W'(1 + $urandom_range(7));
        hpm_ev[p%LANE_NUM] = e;
        model_hp(e);
        step();
        clear_inputs();
      end
      // last record in the tick cycle, it counts in the ending second
      e                  = make_hp(p, '0);
      e.bip_valid        = 1'b1;
      e.bip_err          = 13'd5;
      hpm_ev[p%LANE_NUM] = e;
      model_hp(e);
      older_ne = prev_ne;
      prev_ne  = m_ne[p];
      // the read is taken in a cycle around the swap
      offset   = $urandom_range(4);
      fork
        begin
          tick.sec = 1'b1;
          step();
          tick.sec = 1'b0;
          clear_inputs();
        end
        begin
          repeat (offset) step();
          host_read(A_PM + 4 * p, rdata);
        end
      join
      // a read taken in the tick cycle still sees the second before
      expect_ne = (offset == 0) ? older_ne : prev_ne;
      if (rdata[15:0] !== 16'(expect_ne)) begin
        fail($sformatf(
             "PM read at offset %0d gave %0d, expected %0d", offset, rdata[15:0], expect_ne));
      end
    end
  endtask

  // Paths drop out after four frame pulses without records, not under LOS
  task automatic test_aging();
    m_sdh        = 1'b1;
    cfg_glob.sdh = 1'b1;
    for (int unsigned p = 0; p < PATH_NUM; p++) m_def[p] = KEEP_W'(1) << DEF_HP_AIS;
    send_all_paths();
    settle(8);
    check_es_ais("aging start");
    for (int unsigned k = 0; k < 3; k++) begin
      tick.sys_frame = 1'b1;
      step();
      settle(10);
    end
    check_es_ais("three pulses");
    // LOS freezes the age
    soh_ev = make_line(1'b0, 5'(1) << DEF_RS_LOS);
    m_rs   = 5'(1) << DEF_RS_LOS;
    step();
    settle(6);
    for (int unsigned k = 0; k < 4; k++) begin
      tick.sys_frame = 1'b1;
      step();
      settle(10);
    end
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      if (!dut.u_path.present_q[p]) fail("path dropped under LOS");
    end
    soh_ev = make_line(1'b0, '0);
    m_rs   = '0;
    step();
    settle(6);
    tick.sys_frame = 1'b1;
    step();
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      m_present[p] = 1'b0;
      m_def[p]     = '0;
    end
    settle(8);
    check_es_ais("dropped");
    check_path_status($urandom_range(PATH_NUM - 1), "dropped");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] rdata;
    m_sdh        = 1'b1;
    cfg_glob.sdh = 1'b1;
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned c = 0; c < 300 + $urandom_range(300); c++) begin
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          hpm_ev[l] =
              make_hp(l + LANE_NUM * $urandom_range(PATH_NUM / LANE_NUM - 1), KEEP_W'($urandom()));
        end
        soh_ev = make_line(c[0], 5'($urandom()));
        step();
      end
      rst_n = 1'b0;
      #2;
      if (es_ais !== '0 || prot !== '0 || irq !== 1'b0 || line_sf !== 1'b0) begin
        fail("outputs not cleared by reset");
      end
      clear_inputs();
      step();
      rst_n = 1'b1;
      model_reset();
      if (init_busy !== 1'b1) fail("count tables not sweeping after reset");
      host_read(A_PM + 4 * $urandom_range(PATH_NUM - 1), rdata);
      if (rdata !== '0) fail("count read during the sweep");
      host_read(A_STATUS + $urandom_range(PATH_NUM - 1), rdata);
      if (rdata !== '0) fail("status after reset");
      host_read(A_SUMMARY, rdata);
      if (rdata !== '0) fail("summary after reset");
      check_es_ais("after reset");
      wait_init();
      host_read(A_PM + 4 * $urandom_range(PATH_NUM - 1), rdata);
      if (rdata !== '0) fail("count read after the sweep");
    end
  endtask

  // Paths hit by a channel clear, as the model numbers them
  function automatic bit m_clear_hits(fzo_clr_t hpi, fzo_clr_t lpi, int unsigned p);
    if (hpi.valid && hpi.kind == CLR_STS3 && hpi.slot < GROUP_NUM) begin
      if (p == hpi.slot || p == hpi.slot + GROUP_NUM || p == hpi.slot + 2 * GROUP_NUM) return 1;
      if (p == STS_NUM + hpi.slot) return 1;
    end
    if (lpi.valid && lpi.kind == CLR_TUG3 && lpi.slot < STS_NUM && p == lpi.slot) return 1;
    return 0;
  endfunction

  // Channel clears: STS-3 group and TUG-3 clears, a record meeting a clear,
  // VT group clears that touch nothing, dDEG restarted by a clear
  task automatic test_clear();
    logic        [31:0] rdata;
    int unsigned        p;
    int unsigned        hits;
    int unsigned        meets;
    hits  = 0;
    meets = 0;
    for (int unsigned round = 0; round < 40; round++) begin
      fzo_clr_t    hpi;
      fzo_clr_t    lpi;
      int unsigned kind;
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      for (int unsigned q = 0; q < PATH_NUM; q++) begin
        m_prov[q] = PROV_W'($urandom());
        m_def[q] = ($urandom_range(1) == 0) ? (KEEP_W'(1) << DEF_HP_AIS) : KEEP_W'($urandom());
        m_def[q][DEF_HP_LOM] = 1'b0;
      end
      send_all_paths();
      settle(ACT_LATENCY + 1);
      check_es_ais("before clear");
      hpi  = '0;
      lpi  = '0;
      kind = round % 4;
      if (kind != 1) begin
        hpi.valid = 1'b1;
        hpi.kind  = CLR_STS3;
        hpi.slot  = SLOT_W'($urandom_range(GROUP_NUM - 1));
      end
      if (kind != 0) begin
        lpi.valid = 1'b1;
        lpi.kind  = (kind == 3) ? CLR_VTG : CLR_TUG3;
        lpi.slot  = SLOT_W'($urandom_range(STS_NUM - 1));
        lpi.group = 3'($urandom_range(6));
      end
      // in odd rounds a record of a hit path meets the clear and is dropped
      hpi_clr = hpi;
      lpi_clr = lpi;
      if (round[0] && hpi.valid) begin
        p = (round % 8 == 1) ? STS_NUM + int'(hpi.slot) : int'(hpi.slot) + GROUP_NUM;
        hpm_ev[p%LANE_NUM] = make_hp(p, '1);
        meets++;
      end
      for (int unsigned q = 0; q < PATH_NUM; q++) begin
        if (m_clear_hits(hpi, lpi, q)) begin
          m_present[q] = 1'b0;
          m_def[q]     = '0;
          m_prov[q]    = '0;
          hits++;
        end
      end
      step();
      clear_inputs();
      settle(ACT_LATENCY + 1);
      check_es_ais("after clear");
      for (int unsigned q = 0; q < PATH_NUM; q++) begin
        if (m_clear_hits(hpi, lpi, q) || $urandom_range(7) == 0) check_path_status(q, "clear");
      end
      // a record after the clear brings the path back
      if (hpi.valid) begin
        p                  = int'(hpi.slot);
        m_prov[p]          = PROV_W'($urandom());
        m_def[p]           = KEEP_W'(1) << DEF_HP_LOP;
        m_present[p]       = 1'b1;
        hpm_ev[p%LANE_NUM] = make_hp(p, m_def[p]);
        step();
        clear_inputs();
        settle(ACT_LATENCY + 1);
        check_es_ais("record after clear");
        check_path_status(p, "record after clear");
      end
    end
    if (hits < 40 || meets < 10) fail("too few clears");
    $display("FIGURE dcpm_clear_paths_hit %0d", hits);

    // SDH dDEG of a path restarts from clear
    m_sdh        = 1'b1;
    cfg_glob.sdh = 1'b1;
    host_write(A_DEG_HP, 32'((2 << 16) | 1));
    p = GROUP_NUM + $urandom_range(GROUP_NUM - 1);
    for (int unsigned second = 0; second < 3; second++) begin
      fzo_event_t e;
      e                  = make_hp(p, '0);
      e.bip_valid        = 1'b1;
      e.bip_err          = CNT_W'(3);
      hpm_ev[p%LANE_NUM] = e;
      m_present[p]       = 1'b1;
      m_def[p]           = '0;
      step();
      clear_inputs();
      settle(INIT_CYCLES + 4);
      tick.sec = 1'b1;
      step();
      clear_inputs();
      settle(PATH_NUM + 10);
    end
    host_read(A_STATUS + p, rdata);
    if (rdata[17] !== 1'b1) fail("dDEG not declared before the clear");
    hpi_clr       = '0;
    hpi_clr.valid = 1'b1;
    hpi_clr.kind  = CLR_STS3;
    hpi_clr.slot  = SLOT_W'(p % GROUP_NUM);
    step();
    clear_inputs();
    settle(4);
    host_read(A_STATUS + p, rdata);
    if (rdata !== '0) fail($sformatf("path %0d status %h after its clear", p, rdata));
  endtask

  // Map and error answers
  task automatic test_regs();
    logic [31:0] rdata;
    logic        err;
    host(1'b0, 'h00C, '0, rdata, err);
    if (!err) fail("unmapped register without err");
    host(1'b0, A_LEAF + LEAF_NUM, '0, rdata, err);
    if (!err) fail("leaf word beyond the table without err");
    host_read(A_BER_HP, rdata);
    if (rdata !== 32'h63) fail("BER_HP reset value");
    host_read(A_DEG_MS, rdata);
    if (rdata !== 32'h70960) fail("DEG_MS reset value");
    host(1'b0, A_STATUS + PATH_NUM, '0, rdata, err);
    if ((PATH_NUM < 1024) && !err) fail("status beyond the table without err");
    host(1'b0, 'h3000, '0, rdata, err);
    if (!err) fail("unmapped region without err");
    host_write(A_MASK_MS, 32'hffffffff);
    host_read(A_MASK_MS, rdata);
    if (rdata !== 32'h3ffff) fail("mask width");
    // the path configuration region is gone, provisioning comes with records
    host(1'b1, A_CFG + 1, 32'h000000d5, rdata, err);
    if (!err) fail("write of the removed path configuration without err");
    host(1'b0, A_CFG + 1, '0, rdata, err);
    if (!err || rdata !== '0) fail("read of the removed path configuration without err");
    host_write(A_STATUS + 1, 32'hffffffff);
    host_read(A_STATUS + 1, rdata);
    if (rdata !== '0) fail("status written");
    host_read(A_PM + 3, rdata);
    if (rdata !== '0) fail("PM3 not zero");
    $display("FIGURE dcpm_ack_cycles 3");
  endtask



  // Defect seconds of the section, line and paths, one second at a time
  task automatic test_ds();
    logic        [       4:0] rs_choice   [6];
    logic        [       2:0] ms_choice   [3];
    logic        [      31:0] rdata;
    int unsigned              p;
    logic        [KEEP_W-1:0] path_def;
    logic                     expect_near;
    logic                     expect_far;
    rs_choice = '{5'd0, 5'b00001, 5'b00100, 5'b00010, 5'b01000, 5'b11000};
    ms_choice = '{3'd0, 3'b001, 3'b010};
    tick.sec  = 1'b1;
    step();
    clear_inputs();
    for (int unsigned second = 0; second < 96; second++) begin
      m_sdh        = 1'((second / 24) % 2);
      cfg_glob.sdh = m_sdh;
      model_clear_counts();
      m_rs     = '0;
      m_ms     = '0;
      // one path with one defect for the whole second, the others clear
      p        = $urandom_range(PATH_NUM - 1);
      // every defect bit alone in both standards and modes
      path_def = ((second / 2) % 12 < 11) ? (KEEP_W'(1) << ((second / 2) % 12)) : '0;
      for (int unsigned q = 0; q < PATH_NUM; q++) m_def[q] = (q == p) ? path_def : '0;
      m_prov[p] = PROV_W'((second / 48) % 2);
      // the section and line report once per frame, with defects only in odd
      // seconds so that even seconds show the path rules alone
      for (int unsigned frame = 0; frame < 3; frame++) begin
        fzo_event_t e;
        e      = make_line(1'b0, rs_choice[second[0]?$urandom_range(5) : 0]);
        soh_ev = e;
        model_line(e);
        step();
        e      = make_line(1'b1, 5'(ms_choice[second[0]?$urandom_range(2) : 0]));
        soh_ev = e;
        model_line(e);
        step();
        clear_inputs();
        send_all_paths();
      end
      // back to clean so the next second starts clear
      soh_ev = make_line(1'b0, '0);
      step();
      soh_ev = make_line(1'b1, '0);
      step();
      m_rs = '0;
      m_ms = '0;
      clear_inputs();
      repeat (PATH_NUM + 8) step();
      expect_near = m_def[p][DEF_HP_AIS] | m_def[p][DEF_HP_LOP] | m_def[p][DEF_HP_SRV] |
          (m_sdh & (m_def[p][DEF_HP_UNEQ] | m_def[p][DEF_HP_TIM] |
          (m_prov[p][0] & m_def[p][DEF_HP_VCAIS])));
      expect_far = m_def[p][DEF_HP_RDI] | m_def[p][DEF_HP_RDIS] | m_def[p][DEF_HP_RDIC];
      for (int unsigned q = 0; q < PATH_NUM; q++) m_def[q] = '0;
      send_all_paths();
      // a line defect in this second puts every present path in near-end defect
      if (m_line_nds[1]) expect_near = 1'b1;
      repeat (PATH_NUM + 8) step();
      tick.sec = 1'b1;
      step();
      clear_inputs();
      repeat (4) step();
      host_read(A_RS_PM0, rdata);
      host_read(A_RS_PM1, rdata);
      if (rdata !== {29'd0, m_line_ofs[0], 1'b0, m_line_nds[0]}) begin
        fail($sformatf("RS PM1 %h expected OFS %b NDS %b", rdata, m_line_ofs[0], m_line_nds[0]));
      end
      host_read(A_MS_PM0, rdata);
      host_read(A_MS_PM1, rdata);
      if (rdata !== {30'd0, m_line_fds[1], m_line_nds[1]}) begin
        fail($sformatf("MS PM1 %h expected FDS %b NDS %b", rdata, m_line_fds[1], m_line_nds[1]));
      end
      host_read(A_PM + 4 * p, rdata);
      host_read(A_PM + 4 * p + 2, rdata);
      if (rdata !== {30'd0, expect_far, expect_near}) begin
        fail($sformatf(
             "path %0d PM2 %h expected FDS %b NDS %b (defects %h, sdh %b)",
             p,
             rdata,
             expect_far,
             expect_near,
             path_def,
             m_sdh
             ));
      end
    end
  endtask

  // ===========================================================================
  // Degradation model
  // ===========================================================================

  // Window rules of the specification: block frames, set and clear
  function automatic void ber_rule(input logic line, input int unsigned x,
                                   output int unsigned block, output int unsigned set,
                                   output int unsigned clear);
    int unsigned b3_block  [7] = '{3, 14, 129, 1278, 12772, 127715, 1277140};
    int unsigned b3_set    [7] = '{37, 32, 32, 32, 32, 32, 32};
    int unsigned b3_clear  [7] = '{18, 16, 16, 16, 16, 16, 16};
    int unsigned b12_block [7] = '{1, 1, 10, 104, 1040, 10404, 104037};
    int unsigned b12_set   [7] = '{153, 32, 32, 32, 32, 32, 32};
    int unsigned b12_clear [7] = '{76, 16, 16, 16, 16, 16, 16};
    int unsigned b24_block [7] = '{1, 1, 5, 52, 520, 5202, 52018};
    int unsigned b24_set   [7] = '{306, 56, 32, 32, 32, 32, 32};
    int unsigned b24_clear [7] = '{153, 28, 16, 16, 16, 16, 16};
    int unsigned b48_block [7] = '{1, 1, 3, 26, 260, 2601, 26009};
    int unsigned b48_set   [7] = '{613, 113, 36, 32, 32, 32, 32};
    int unsigned b48_clear [7] = '{306, 56, 18, 16, 16, 16, 16};
    int unsigned b192_block[7] = '{1, 1, 1, 7, 65, 650, 6502};
    int unsigned b192_set  [7] = '{2454, 454, 48, 34, 32, 32, 32};
    int unsigned b192_clear[7] = '{1227, 227, 24, 17, 16, 16, 16};
    int unsigned i;
    i = (x < 3) ? 0 : ((x > 9) ? 6 : x - 3);
    if (!line) begin
      block = b3_block[i];
      set   = b3_set[i];
      clear = b3_clear[i];
      return;
    end
    case (STS_NUM)
      12: begin
        block = b12_block[i];
        set   = b12_set[i];
        clear = b12_clear[i];
      end
      24: begin
        block = b24_block[i];
        set   = b24_set[i];
        clear = b24_clear[i];
      end
      48: begin
        block = b48_block[i];
        set   = b48_set[i];
        clear = b48_clear[i];
      end
      192: begin
        block = b192_block[i];
        set   = b192_set[i];
        clear = b192_clear[i];
      end
      default: $fatal(1, "no B2 window rules for %0d slots", STS_NUM);
    endcase
  endfunction

  // BIP violations of one frame at a bit error ratio of 10^-x
  function automatic int unsigned bip_draw(int unsigned bip_bits, int unsigned covered,
                                           int unsigned x);
    real         ratio;
    real         odd;
    int unsigned count;
    int unsigned limit;
    ratio = 1.0;
    for (int unsigned k = 0; k < x; k++) ratio = ratio / 10.0;
    odd   = (1.0 - ((1.0 - 2.0 * ratio) ** covered)) / 2.0;
    limit = int'(odd * 1000000.0);
    count = 0;
    for (int unsigned b = 0; b < bip_bits; b++) begin
      if ($urandom_range(999999) < limit) count++;
    end
    return count;
  endfunction

  typedef struct {
    int unsigned count;
    int unsigned sum;
    logic        state;
  } ber_det_t;

  // One detector: count a block, close it at its end, judge the window
  task automatic ber_close(inout ber_det_t det, input int unsigned set, input int unsigned clear);
    det.sum   = det.sum - (det.sum >> 3) + det.count;
    det.count = 0;
    if (det.sum >= set) det.state = 1'b1;
    else if (det.sum < clear) det.state = 1'b0;
  endtask

  // SONET dEXC and dDEG at set ratios, paths and line, against the model
  task automatic test_ber();
    localparam int unsigned TEST_PATHS = 4;
    localparam int unsigned FRAME_CYCLES = 48;
    int unsigned        exc_x;
    int unsigned        deg_x;
    int unsigned        ms_exc_x;
    int unsigned        ms_deg_x;
    int unsigned        path_id  [TEST_PATHS];
    int unsigned        rate     [TEST_PATHS];
    int unsigned        ms_rate;
    ber_det_t           det      [TEST_PATHS] [2];
    ber_det_t           ms_det   [         2];
    int unsigned        frames   [         2];
    int unsigned        ms_frames[         2];
    int unsigned        blk      [         2];
    int unsigned        set      [         2];
    int unsigned        clr      [         2];
    int unsigned        ms_blk   [         2];
    int unsigned        ms_set   [         2];
    int unsigned        ms_clr   [         2];
    int unsigned        declared [         2];
    int unsigned        cleared  [         2];
    logic        [31:0] rdata;
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    exc_x        = 3;
    deg_x        = 4;
    ms_exc_x     = 4;
    ms_deg_x     = 5;
    host_write(A_BER_HP, 32'((deg_x << 4) | exc_x));
    host_write(A_BER_MS, 32'((ms_deg_x << 4) | ms_exc_x));
    ber_rule(1'b0, exc_x, blk[0], set[0], clr[0]);
    ber_rule(1'b0, deg_x, blk[1], set[1], clr[1]);
    ber_rule(1'b1, ms_exc_x, ms_blk[0], ms_set[0], ms_clr[0]);
    ber_rule(1'b1, ms_deg_x, ms_blk[1], ms_set[1], ms_clr[1]);
    for (int unsigned d = 0; d < 2; d++) begin
      frames[d]    = 0;
      ms_frames[d] = 0;
      ms_det[d]    = '{0, 0, 1'b0};
      declared[d]  = 0;
      cleared[d]   = 0;
    end
    // Paths 2 and 3 repeat the ratios of paths 0 and 1 with ERDI, whose
    // detectors still count BIP violations
    for (int unsigned k = 0; k < TEST_PATHS; k++) begin
      path_id[k] = k + LANE_NUM * $urandom_range(PATH_NUM / LANE_NUM - 1);
      m_prov[path_id[k]][PROV_ERDI] = 1'(k / 2);
      for (int unsigned d = 0; d < 2; d++) det[k][d] = '{0, 0, 1'b0};
    end
    // high ratios first, then one decade lower, then two
    for (int unsigned phase = 0; phase < 3; phase++) begin
      for (int unsigned k = 0; k < TEST_PATHS; k++) rate[k] = 3 + k % 2 + phase;
      ms_rate = 4 + phase;
      for (int unsigned frame = 0; frame < 500; frame++) begin
        fzo_event_t e;
        // records of the frame, one per test path, and the MS record
        for (int unsigned k = 0; k < TEST_PATHS; k++) begin
          e                           = make_hp(path_id[k], '0);
          e.bip_valid                 = 1'b1;
          e.bip_err                   = CNT_W'(bip_draw(8, 783, rate[k]));
          hpm_ev[path_id[k]%LANE_NUM] = e;
          for (int unsigned d = 0; d < 2; d++) begin
            det[k][d].count = (det[k][d].count + e.bip_err > 1023) ? 1023 :
                det[k][d].count + e.bip_err;
          end
        end
        e           = make_line(1'b1, '0);
        e.bip_valid = 1'b1;
        e.bip_err   = CNT_W'(bip_draw(8 * STS_NUM, 801, ms_rate));
        soh_ev      = e;
        for (int unsigned d = 0; d < 2; d++) begin
          ms_det[d].count = (ms_det[d].count + e.bip_err > 1023) ? 1023 : ms_det[d].count + e.bip_err;
        end
        step();
        clear_inputs();
        repeat (4) step();
        // frame pulse, blocks close
        tick.sys_frame = 1'b1;
        for (int unsigned d = 0; d < 2; d++) begin
          frames[d]++;
          if (frames[d] >= blk[d]) begin
            frames[d] = 0;
            for (int unsigned k = 0; k < TEST_PATHS; k++) begin
              logic was_set;
              was_set = det[k][d].state;
              ber_close(det[k][d], set[d], clr[d]);
              if (!was_set && det[k][d].state) declared[d]++;
              if (was_set && !det[k][d].state) cleared[d]++;
            end
          end
          ms_frames[d]++;
          if (ms_frames[d] >= ms_blk[d]) begin
            ms_frames[d] = 0;
            ber_close(ms_det[d], ms_set[d], ms_clr[d]);
          end
        end
        step();
        clear_inputs();
        repeat (8) step();
        for (int unsigned k = 0; k < TEST_PATHS; k++) begin
          host_read(A_STATUS + path_id[k], rdata);
          if (rdata[16] !== det[k][0].state || rdata[17] !== det[k][1].state) begin
            fail($sformatf(
                 "path %0d dEXC/dDEG %b%b expected %b%b at phase %0d frame %0d",
                 path_id[k],
                 rdata[16],
                 rdata[17],
                 det[k][0].state,
                 det[k][1].state,
                 phase,
                 frame
                 ));
          end
          if (rdata[14] !== det[k][0].state || rdata[15] !== det[k][1].state) begin
            fail("path SF or SD does not follow dEXC or dDEG");
          end
        end
        host_read(A_MS_STATUS, rdata);
        if (rdata[16] !== ms_det[0].state || rdata[17] !== ms_det[1].state) begin
          fail($sformatf(
               "MS dEXC/dDEG %b%b expected %b%b",
               rdata[16],
               rdata[17],
               ms_det[0].state,
               ms_det[1].state
               ));
        end
        if (line_sf !== ms_det[0].state || line_sd !== ms_det[1].state) fail("line SF or SD pin");
        while (cycle % FRAME_CYCLES != 0) step();
      end
      // ratio checks at the end of each phase
      for (int unsigned k = 0; k < TEST_PATHS; k++) begin
        if (det[k][0].state !== (rate[k] <= exc_x)) begin
          fail($sformatf("path dEXC %b at 10^-%0d with x = %0d", det[k][0].state, rate[k], exc_x));
        end
        if (det[k][1].state !== (rate[k] <= deg_x)) begin
          fail($sformatf("path dDEG %b at 10^-%0d with x = %0d", det[k][1].state, rate[k], deg_x));
        end
      end
      if (ms_det[0].state !== (ms_rate <= ms_exc_x)) fail("MS dEXC at the phase ratio");
      if (ms_det[1].state !== (ms_rate <= ms_deg_x)) fail("MS dDEG at the phase ratio");
    end
    $display("FIGURE dcpm_ber_declared %0d", declared[0] + declared[1]);
    $display("FIGURE dcpm_ber_cleared %0d", cleared[0] + cleared[1]);
  endtask

  // SDH dDEG from one-second errored blocks, two paths and the line
  task automatic test_degm();
    localparam int unsigned CHAN = 3;
    int unsigned        degthr;
    int unsigned        degm;
    int unsigned        path_id [   2];
    int unsigned        run     [CHAN];
    logic               state   [CHAN];
    int unsigned        declared[CHAN];
    int unsigned        cleared [CHAN];
    logic        [31:0] rdata;
    m_sdh        = 1'b1;
    cfg_glob.sdh = 1'b1;
    degthr       = 5;
    degm         = 2 + $urandom_range(4);
    host_write(A_DEG_HP, 32'((degm << 16) | degthr));
    host_write(A_DEG_MS, 32'((degm << 16) | degthr));
    // the last path sits in the last entry the sweep reads
    path_id[0] = $urandom_range(2) + LANE_NUM * $urandom_range(PATH_NUM / LANE_NUM - 1);
    path_id[1] = PATH_NUM - 1;
    for (int unsigned c = 0; c < CHAN; c++) begin
      run[c]   = 0;
      state[c] = 1'b0;
    end
    for (int unsigned c = 0; c < CHAN; c++) begin
      declared[c] = 0;
      cleared[c]  = 0;
    end
    tick.sec = 1'b1;
    step();
    clear_inputs();
    for (int unsigned second = 0; second < 72; second++) begin
      int unsigned blocks[CHAN];
      // long bad and good stretches with single odd seconds in between
      for (int unsigned c = 0; c < CHAN; c++) begin
        logic want_bad;
        want_bad  = ((second / 12) % 2 == c % 2) ^ ($urandom_range(7) == 0);
        blocks[c] = want_bad ? degthr + $urandom_range(3) : $urandom_range(degthr - 1);
      end
      for (int unsigned r = 0; r < 12; r++) begin
        fzo_event_t e;
        for (int unsigned k = 0; k < 2; k++) begin
          e                           = make_hp(path_id[k], '0);
          e.bip_valid                 = 1'b1;
          e.bip_err                   = (r < blocks[k]) ? CNT_W'(1 + $urandom_range(5)) : '0;
          hpm_ev[path_id[k]%LANE_NUM] = e;
        end
        e           = make_line(1'b1, '0);
        e.bip_valid = 1'b1;
        e.bip_err   = (r < blocks[2]) ? CNT_W'(1 + $urandom_range(50)) : '0;
        soh_ev      = e;
        step();
        clear_inputs();
        repeat (20) step();
      end
      tick.sec = 1'b1;
      step();
      clear_inputs();
      for (int unsigned c = 0; c < CHAN; c++) begin
        logic bad;
        bad = blocks[c] >= degthr;
        if (bad == state[c]) begin
          run[c] = 0;
        end else if (run[c] + 1 >= degm) begin
          run[c]   = 0;
          state[c] = bad;
          if (bad) declared[c]++;
          else cleared[c]++;
        end else begin
          run[c]++;
        end
      end
      repeat (PATH_NUM + 10) step();
      for (int unsigned k = 0; k < 2; k++) begin
        host_read(A_STATUS + path_id[k], rdata);
        if (rdata[17] !== state[k] || rdata[15] !== state[k]) begin
          fail($sformatf(
               "path %0d dDEG %b expected %b after second %0d",
               path_id[k],
               rdata[17],
               state[k],
               second
               ));
        end
        if (rdata[16] !== 1'b0) fail("dEXC in SDH");
      end
      host_read(A_MS_STATUS, rdata);
      if (rdata[17] !== state[2]) fail($sformatf("MS dDEG %b expected %b", rdata[17], state[2]));
      if (line_sd !== state[2]) fail("line SD pin");
    end
    for (int unsigned c = 0; c < CHAN; c++) begin
      if (declared[c] == 0 || cleared[c] == 0)
        fail($sformatf("dDEG of channel %0d not exercised", c));
    end
    $display("FIGURE dcpm_degm_declared %0d", declared[0] + declared[1] + declared[2]);
  endtask

  // ===========================================================================
  // Back-reporting and tributary model
  // ===========================================================================

  localparam int unsigned TRIB_NUM = STS_NUM * 28;
  localparam int unsigned LANE_TRIBS = TRIB_NUM / LANE_NUM;
  localparam int unsigned CLS_NONE = 0;
  localparam int unsigned CLS_PAYLOAD = 1;
  localparam int unsigned CLS_SERVER = 2;
  localparam int unsigned CLS_CONN = 3;

  logic              m_t_ais       [TRIB_NUM];
  int unsigned       m_t_class     [TRIB_NUM];
  logic              m_t_rei       [TRIB_NUM];
  logic        [PROV_W-1:0] m_t_prov      [TRIB_NUM];
  int unsigned       m_p_rei       [PATH_NUM];
  // tributary counts of the running second and of the last one ended
  int unsigned       m_t_cnt       [TRIB_NUM] [4];
  logic        [1:0] m_t_ds        [TRIB_NUM];
  int unsigned       m_t_last_cnt  [TRIB_NUM] [4];
  logic        [1:0] m_t_last_ds   [TRIB_NUM];
  int unsigned       m_p_class_seen[PATH_NUM];
  // TU-3 pointer actions of the member slots
  logic              m_tu3_ais     [ STS_NUM];
  logic              m_tu3_server  [ STS_NUM];

  localparam int unsigned STAT_W = 18;
  localparam int unsigned RFI_SET = 3;
  localparam int unsigned RFI_CLEAR = 10;

  logic          [KEEP_W-1:0] m_s_def          [TRIB_NUM];
  logic                       m_s_present      [TRIB_NUM];
  logic          [PROV_W-1:0] m_s_prov         [TRIB_NUM];
  logic          [STAT_W-1:0] m_s_change       [TRIB_NUM];
  logic                       m_s_seen         [TRIB_NUM];
  logic                       m_s_rdi_seen     [TRIB_NUM];
  logic                       m_s_rfi          [TRIB_NUM];
  int unsigned                m_s_rfi_run      [TRIB_NUM];
  logic                       m_s_sdh_deg      [TRIB_NUM];
  int unsigned                m_s_deg_run      [TRIB_NUM];
  int unsigned                m_s_ne           [TRIB_NUM];
  ber_det_t                   m_s_ber          [TRIB_NUM] [2];
  logic          [       1:0] m_s_sent         [TRIB_NUM];
  int unsigned                m_degthr = 'h258;
  int unsigned                m_degm = 7;
  int unsigned                trib_events;
  int unsigned                trib_ack_max;

  fzo_back_rsp_t              exp_path         [LANE_NUM];
  fzo_back_rsp_t              exp_trib         [LANE_NUM];
  logic                       exp_ais          [LANE_NUM];
  fzo_back_rsp_t              exp_path_q       [LANE_NUM];
  fzo_back_rsp_t              exp_trib_q       [LANE_NUM];
  logic                       exp_ais_q        [LANE_NUM];
  int unsigned                back_checks;
  logic                       back_on = 1'b0;

  // Lane of a tributary is the lane of its slot
  function automatic int unsigned trib_lane(int unsigned t);
    return (t / 28) % LANE_NUM;
  endfunction

  // Tributary at entry e of lane l, entries in slot order
  function automatic int unsigned lane_trib(int unsigned l, int unsigned e);
    return ((e / 28) * LANE_NUM + l) * 28 + e % 28;
  endfunction

  function automatic int unsigned m_class(logic [KEEP_W-1:0] d, logic nim, logic server_extra);
    if (nim) return CLS_NONE;
    if (server_extra | d[DEF_LP_AIS] | d[DEF_LP_LOP] | d[DEF_LP_SRV] | d[DEF_LP_INIT])
      return CLS_SERVER;
    if (d[DEF_LP_UNEQ] | d[DEF_LP_TIM]) return CLS_CONN;
    if (d[DEF_LP_PLM]) return CLS_PAYLOAD;
    return CLS_NONE;
  endfunction

  function automatic int unsigned m_path_class(int unsigned p);
    if (!m_present[p]) return CLS_NONE;
    return m_class(m_def[p], m_prov[p][0], m_line_ais());
  endfunction

  function automatic fzo_back_rsp_t m_level(int unsigned cls, int unsigned rei);
    fzo_back_rsp_t r;
    r     = '0;
    r.rei = 4'(rei);
    r.rdi = (cls == CLS_SERVER) || (m_sdh && cls == CLS_CONN);
    case (cls)
      CLS_SERVER:  r.erdi = 3'b101;
      CLS_CONN:    r.erdi = 3'b110;
      CLS_PAYLOAD: r.erdi = 3'b010;
      default:     r.erdi = 3'b001;
    endcase
    return r;
  endfunction

  function automatic logic m_trib_ais_of(logic [KEEP_W-1:0] d, logic [PROV_W-1:0] c);
    logic term;
    term = (d[DEF_LP_TIM] & mode_on(c[2:1], m_sdh)) | (d[DEF_LP_UNEQ] & mode_on(c[4:3], m_sdh)) |
        (d[DEF_LP_PLM] & mode_on(c[6:5], 1'b1));
    return d[DEF_LP_AIS] | d[DEF_LP_LOP] | d[DEF_LP_SRV] | d[DEF_LP_INIT] | (!c[0] & term);
  endfunction

  function automatic fzo_event_t make_lp(int unsigned t, logic [KEEP_W-1:0] d, int unsigned err);
    fzo_event_t e;
    e           = '0;
    e.valid     = 1'b1;
    e.layer     = LAYER_LP;
    e.chan      = CHAN_W'(t);
    e.prov      = fzo_prov_t'(m_t_prov[t]);
    e.defect    = DEF_W'(d);
    e.bip_valid = 1'b1;
    e.bip_err   = CNT_W'(err);
    return e;
  endfunction

  function automatic logic [KEEP_W-1:0] random_defect();
    if ($urandom_range(3) != 0) return '0;
    if ($urandom_range(3) == 0) return KEEP_W'($urandom());
    return KEEP_W'(1) << $urandom_range(KEEP_W - 1);
  endfunction

  task automatic model_back_reset();
    for (int unsigned t = 0; t < TRIB_NUM; t++) begin
      m_t_ais[t]     = 1'b0;
      m_t_class[t]   = CLS_NONE;
      m_t_rei[t]     = 1'b0;
      m_t_prov[t]    = '0;
      m_t_ds[t]      = '0;
      m_t_last_ds[t] = '0;
      model_trib_state_reset(t);
      for (int unsigned c = 0; c < 4; c++) begin
        m_t_cnt[t][c]      = 0;
        m_t_last_cnt[t][c] = 0;
      end
    end
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      m_p_rei[p]        = 0;
      m_p_class_seen[p] = CLS_NONE;
    end
    for (int unsigned p = 0; p < STS_NUM; p++) begin
      m_tu3_ais[p]    = 1'b0;
      m_tu3_server[p] = 1'b0;
    end
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      exp_path_q[l] = '0;
      exp_trib_q[l] = '0;
      exp_ais_q[l]  = 1'b0;
    end
    back_checks = 0;
    back_on     = 1'b1;
  endtask

  // Counts of one accepted tributary record (sections 8.1 and 11)
  task automatic model_trib_counts(fzo_event_t e);
    int unsigned              t;
    logic        [KEEP_W-1:0] d;
    logic                     block;
    t     = int'(e.chan);
    d     = e.defect[KEEP_W-1:0];
    block = m_sdh || e.prov.erdi_en;
    if (e.bip_valid)
      m_t_cnt[t][0] = sat16(m_t_cnt[t][0] + (block ? int'(e.bip_err != 0) : int'(e.bip_err)));
    if (e.rei_valid)
      m_t_cnt[t][1] = sat16(m_t_cnt[t][1] + (block ? int'(e.rei != 0) : int'(e.rei)));
    m_t_cnt[t][2] = sat16(m_t_cnt[t][2] + int'(e.pj_inc));
    m_t_cnt[t][3] = sat16(m_t_cnt[t][3] + int'(e.pj_dec));
    m_t_ds[t][0] |= d[DEF_LP_AIS] | d[DEF_LP_LOP] | d[DEF_LP_SRV] |
        (m_sdh & (d[DEF_LP_UNEQ] | d[DEF_LP_TIM] | (e.prov.nim & d[DEF_LP_VCAIS])));
    m_t_ds[t][1] |= d[DEF_LP_RDI] | d[DEF_LP_RDIS] | d[DEF_LP_RDIC];
  endtask

  task automatic model_trib_clear(int unsigned t);
    m_t_ais[t]   = 1'b0;
    m_t_class[t] = CLS_NONE;
    m_t_rei[t]   = 1'b0;
    model_trib_state_clear(t);
  endtask

  task automatic model_path_clear(int unsigned p);
    if (p < STS_NUM) begin
      m_tu3_ais[p]    = 1'b0;
      m_tu3_server[p] = 1'b0;
    end
    m_present[p] = 1'b0;
    m_def[p]     = '0;
    m_prov[p]    = '0;
    m_p_rei[p]   = 0;
  endtask

  // One bench cycle with the current inputs. Lookup answers are predicted
  // from the model before this cycle's takes, records and clears, and the
  // answers of the previous cycle's lookups are compared after the edge.
  task automatic back_model();
    int unsigned t;
    int unsigned p;
    int unsigned g;

    // answers
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      exp_path[l] = '0;
      p           = int'(path_req[l].chan);
      if (path_req[l].valid && p < PATH_NUM && p % LANE_NUM == l)
        exp_path[l] = m_level(m_p_class_seen[p], m_p_rei[p]);
      exp_trib[l] = '0;
      t           = int'(trib_req[l].chan);
      if (trib_req[l].valid && t < TRIB_NUM && trib_lane(t) == l) begin
        exp_trib[l]     = m_level(m_t_class[t], int'(m_t_rei[t]));
        exp_trib[l].rfi = m_s_rfi[t];
      end
      t          = int'(lpm_ais_trib[l]);
      exp_ais[l] = (t < TRIB_NUM && trib_lane(t) == l) ? m_t_ais[t] : 1'b0;
    end

    // path levels reach a lookup one cycle later than the counts
    // a TU-3 pointer defect is a server defect of the VC-3 in its slot's path
    for (int unsigned q = 0; q < PATH_NUM; q++) begin
      m_p_class_seen[q] = m_path_class(q);
      if (q < STS_NUM && m_tu3_server[q]) m_p_class_seen[q] = CLS_SERVER;
    end

    // takes
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      p = int'(path_req[l].chan);
      if (path_req[l].valid && path_req[l].take && p < PATH_NUM && p % LANE_NUM == l)
        m_p_rei[p] = 0;
      t = int'(trib_req[l].chan);
      if (trib_req[l].valid && trib_req[l].take && t < TRIB_NUM && trib_lane(t) == l)
        m_t_rei[t] = 1'b0;
    end

    // records
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      p = int'(hpm_ev[l].chan);
      if (hpm_ev[l].valid && hpm_ev[l].layer == LAYER_HP && p < PATH_NUM && p % LANE_NUM == l) begin
        m_prov[p] = PROV_W'(hpm_ev[l].prov);
        model_hp(hpm_ev[l]);
        if (!hpm_ev[l].prov.nim && hpm_ev[l].bip_valid)
          m_p_rei[p] = (m_p_rei[p] + int'(hpm_ev[l].bip_err) > 8) ? 8 :
              m_p_rei[p] + int'(hpm_ev[l].bip_err);
      end
      t = int'(lpm_ev[l].chan);
      if (lpm_ev[l].valid && lpm_ev[l].layer == LAYER_LP && t < TRIB_NUM && trib_lane(t) == l) begin
        m_t_ais[t]   = m_trib_ais_of(lpm_ev[l].defect[KEEP_W-1:0], PROV_W'(lpm_ev[l].prov));
        m_t_class[t] = m_class(lpm_ev[l].defect[KEEP_W-1:0], lpm_ev[l].prov.nim, 1'b0);
        if (lpm_ev[l].lo_type == TRIB_TU3 && t % 28 == 0) begin
          m_tu3_ais[t/28]    = m_t_ais[t];
          m_tu3_server[t/28] = m_t_class[t] == CLS_SERVER;
        end
        if (!lpm_ev[l].prov.nim && lpm_ev[l].bip_valid && lpm_ev[l].bip_err != 0) m_t_rei[t] = 1'b1;
        model_trib_counts(lpm_ev[l]);
        if (!m_trib_clear_hit(hpi_clr, lpi_clr, t)) model_trib_record(lpm_ev[l]);
      end
    end

    // a record in the tick cycle counts in the second that ends
    if (tick.sec) begin
      for (int unsigned u = 0; u < TRIB_NUM; u++) model_trib_second(u);
      for (int unsigned u = 0; u < TRIB_NUM; u++) begin
        m_t_last_cnt[u] = m_t_cnt[u];
        m_t_last_ds[u]  = m_t_ds[u];
        m_t_ds[u]       = '0;
        for (int unsigned c = 0; c < 4; c++) m_t_cnt[u][c] = 0;
      end
    end

    // clears win over records of the same cycle
    if (hpi_clr.valid && hpi_clr.kind == CLR_STS3 && hpi_clr.slot < GROUP_NUM) begin
      g = int'(hpi_clr.slot);
      for (int unsigned m = 0; m < 3; m++) begin
        model_path_clear(g + m * GROUP_NUM);
        for (int unsigned k = 0; k < 28; k++) model_trib_clear((g + m * GROUP_NUM) * 28 + k);
      end
      model_path_clear(STS_NUM + g);
    end
    if (lpi_clr.valid && lpi_clr.kind == CLR_TUG3 && lpi_clr.slot < STS_NUM) begin
      model_path_clear(int'(lpi_clr.slot));
      for (int unsigned k = 0; k < 28; k++) model_trib_clear(int'(lpi_clr.slot) * 28 + k);
    end
    if (lpi_clr.valid && lpi_clr.kind == CLR_VTG && lpi_clr.slot < STS_NUM && lpi_clr.group < 7)
    begin
      for (int unsigned k = 0; k < 4; k++)
      model_trib_clear(int'(lpi_clr.slot) * 28 + int'(lpi_clr.group) * 4 + k);
    end

  endtask

  // The model runs in its own processes while back_on is set, so it is
  // compiled once and not inlined at every bench step. It samples the inputs
  // at the clock edge, as the DUT does, and compares the answers just after.
  always @(posedge clk) begin
    if (back_on) back_model();
  end

  always @(posedge clk) begin
    if (back_on) begin
      #1;
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        if (path_rsp[l] !== exp_path_q[l])
          fail($sformatf("lane %0d path answer %h expected %h", l, path_rsp[l], exp_path_q[l]));
        if (trib_rsp[l] !== exp_trib_q[l])
          fail($sformatf("lane %0d tributary answer %h expected %h", l, trib_rsp[l], exp_trib_q[l]
               ));
        if (lpm_ais[l] !== exp_ais_q[l])
          fail($sformatf("lane %0d tributary AIS %b expected %b", l, lpm_ais[l], exp_ais_q[l]));
        exp_path_q[l] = exp_path[l];
        exp_trib_q[l] = exp_trib[l];
        exp_ais_q[l]  = exp_ais[l];
      end
      back_checks++;
    end
  end

  task automatic back_step();
    step();
  endtask

  task automatic back_idle(int unsigned cycles);
    clear_inputs();
    lpm_ev       = '0;
    path_req     = '0;
    trib_req     = '0;
    lpm_ais_trib = '0;
    repeat (cycles) back_step();
  endtask

  function automatic fzo_back_req_t random_req(int unsigned chan);
    fzo_back_req_t r;
    r.valid = $urandom_range(4) != 0;
    r.take  = $urandom_range(1);
    r.chan  = CHAN_W'(chan);
    return r;
  endfunction

  // Random tributary of lane l, now and then one of another lane or out of range
  function automatic int unsigned random_trib(int unsigned l);
    int unsigned pick;
    pick = $urandom_range(15);
    if (pick == 0) return TRIB_NUM + $urandom_range(100);
    if (pick == 1) return $urandom_range(TRIB_NUM - 1);
    return lane_trib(l, $urandom_range(LANE_TRIBS - 1));
  endfunction

  function automatic int unsigned random_path(int unsigned l);
    if ($urandom_range(15) == 0) return $urandom_range(PATH_NUM + 20);
    return $urandom_range(PATH_NUM / LANE_NUM - 1) * LANE_NUM + l;
  endfunction

  // Line REI count, take and saturation, and RDI-L timing
  task automatic test_back_line();
    int unsigned        m_rei;
    int unsigned        m_add;
    int unsigned        max_now;
    int unsigned        sum;
    int unsigned        took;
    logic        [12:0] err;
    m_rei   = 0;
    m_add   = 0;
    took    = 0;
    max_now = 255;
    for (int unsigned i = 0; i < 4000; i++) begin
      if (line_rei !== REIL_W'(m_rei)) fail($sformatf("REI-L %0d expected %0d", line_rei, m_rei));

      // inputs of this cycle
      clear_inputs();
      if (i % 1000 == 500) max_now = 1536;
      if (i % 1000 == 0) max_now = 255;
      if (i == 3500) max_now = 40;
      line_rei_max = REIL_W'(max_now);
      err          = (i % 700 < 350) ? 13'($urandom_range(1, 700)) : 13'($urandom_range(3));
      if ($urandom_range(2) != 0) begin
        soh_ev           = make_line(1'b1, '0);
        soh_ev.bip_valid = $urandom_range(5) != 0;
        soh_ev.bip_err   = err;
        if ($urandom_range(7) == 0) soh_ev.layer = LAYER_RS;
      end
      line_take = $urandom_range(3) == 0;
      if (line_take && m_add != 0) took++;

      // shown count of the next cycle
      sum = (line_take ? 0 : m_rei) + m_add;
      m_rei = (sum > max_now) ? max_now : sum;
      m_add = (soh_ev.valid && soh_ev.layer == LAYER_MS && soh_ev.bip_valid) ?
          int'(soh_ev.bip_err) : 0;
      step();
    end
    if (took == 0) fail("no take met an increment");
    clear_inputs();
    line_take = 1'b0;

    // RDI-L follows the line AIS action four cycles after the record
    for (int unsigned round = 0; round < 8; round++) begin
      logic       old_rdi;
      logic       ms;
      logic [4:0] def;
      ms  = (round == 4) || (round == 5);
      def = '0;
      case (round)
        0:       def = 5'(1 << DEF_RS_LOS);
        2:       def = 5'((1 << DEF_RS_TIM) | (1 << DEF_RS_TIM_AIS));
        4:       def = 5'(1 << DEF_MS_AIS);
        6:       def = 5'(1 << DEF_RS_TIM);
        default: ;
      endcase
      old_rdi = m_line_ais();
      soh_ev  = make_line(ms, def);
      if (ms) m_ms = def[2:0];
      else m_rs = def;
      step();
      soh_ev = '0;
      repeat (2) step();
      if (line_rdi !== old_rdi)
        fail($sformatf("RDI-L changed before four cycles, round %0d", round));
      step();
      if (line_rdi !== m_line_ais())
        fail($sformatf("RDI-L %b expected %b", line_rdi, m_line_ais()));
    end
    if (m_line_ais()) fail("bench: line AIS left set");
    $display("FIGURE dcpm_back_line_takes_met %0d", took);
  endtask

  // Path REI counts, RDI and ERDI levels and the TU-3 AIS outputs
  task automatic test_back_path();
    int unsigned p;
    model_back_reset();
    for (int unsigned round = 0; round < 4; round++) begin
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      back_idle(4);
      for (int unsigned i = 0; i < 3000; i++) begin
        clear_inputs();
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          hpm_ev[l] = '0;
          if ($urandom_range(2) != 0) begin
            p = random_path(l);
            if (p < PATH_NUM) hpm_ev[l] = make_hp(p, random_defect());
            else hpm_ev[l] = make_hp(l, random_defect());
            hpm_ev[l].chan      = CHAN_W'(p);
            hpm_ev[l].bip_valid = $urandom_range(5) != 0;
            hpm_ev[l].bip_err   = CNT_W'($urandom_range(3) == 0 ? $urandom_range(13) : 0);
            if (round > 0 && $urandom_range(5) == 0) hpm_ev[l].prov = fzo_prov_t'(PROV_W'($urandom()));
          end
          path_req[l] = random_req(random_path(l));
          // a lookup of the path whose record is on the same lane now
          if ($urandom_range(5) == 0) path_req[l].chan = hpm_ev[l].chan;
        end
        if ($urandom_range(200) == 0) begin
          lpi_clr.valid = 1'b1;
          lpi_clr.kind  = CLR_TUG3;
          lpi_clr.slot  = SLOT_W'($urandom_range(STS_NUM - 1));
        end
        if ($urandom_range(300) == 0) begin
          hpi_clr.valid = 1'b1;
          hpi_clr.kind  = CLR_STS3;
          hpi_clr.slot  = SLOT_W'($urandom_range(GROUP_NUM - 1));
        end
        back_step();
      end
      back_idle(4);
      for (int unsigned s = 0; s < STS_NUM; s++) begin
        if (tu3_ais[s] !== m_path_ais(s)) fail($sformatf("TU-3 AIS of path %0d", s));
      end
      if (tu3_ais[STS_MAX-1:STS_NUM] !== '0) fail("TU-3 AIS above STS_NUM");
    end

    // line AIS makes every present PT path a server defect
    m_rs   = 5'(1 << DEF_RS_LOF);
    soh_ev = make_line(1'b0, m_rs);
    step();
    back_idle(6);
    for (int unsigned base = 0; base < PATH_NUM; base += LANE_NUM) begin
      for (int unsigned l = 0; l < LANE_NUM; l++)
      path_req[l] = '{valid: 1'b1, take: 1'b1, chan: CHAN_W'(base + l)};
      back_step();
    end
    back_idle(3);
    $display("FIGURE dcpm_back_path_checks %0d", back_checks);
  endtask

  // Tributary AIS, RDI, ERDI and REI with random records, lookups and clears
  task automatic test_trib_actions();
    int unsigned t;
    model_back_reset();
    for (int unsigned round = 0; round < 4; round++) begin
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      for (int unsigned u = 0; u < TRIB_NUM; u++) m_t_prov[u] = (round < 2) ? '0 : PROV_W'($urandom());
      back_idle(2);
      for (int unsigned i = 0; i < 4000; i++) begin
        clear_inputs();
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          lpm_ev[l] = '0;
          if ($urandom_range(3) != 0) begin
            t = random_trib(l);
            lpm_ev[l] = make_lp(
                t < TRIB_NUM ? t : 0,
                random_defect(),
                ($urandom_range(
                    3
                ) == 0) ? $urandom_range(
                    1, 2) : 0
            );
            lpm_ev[l].chan = CHAN_W'(t);
            if ($urandom_range(9) == 0) lpm_ev[l].layer = LAYER_HP;
          end
          trib_req[l]     = random_req(random_trib(l));
          lpm_ais_trib[l] = TRIB_W'(random_trib(l));
          if ($urandom_range(4) == 0) begin
            trib_req[l].chan = lpm_ev[l].chan;
            lpm_ais_trib[l]  = TRIB_W'(lpm_ev[l].chan);
          end
        end
        case ($urandom_range(
            150
        ))
          0: begin
            lpi_clr.valid = 1'b1;
            lpi_clr.kind  = CLR_VTG;
            lpi_clr.slot  = SLOT_W'(int'(lpm_ev[0].chan) / 28);
            lpi_clr.group = 3'($urandom_range(7));
          end
          1: begin
            lpi_clr.valid = 1'b1;
            lpi_clr.kind  = CLR_TUG3;
            lpi_clr.slot  = SLOT_W'($urandom_range(STS_NUM - 1));
          end
          2: begin
            hpi_clr.valid = 1'b1;
            hpi_clr.kind  = CLR_STS3;
            hpi_clr.slot  = SLOT_W'($urandom_range(GROUP_NUM - 1));
          end
          default: ;
        endcase
        back_step();
      end
      back_idle(3);
    end
    $display("FIGURE dcpm_trib_checks %0d", back_checks);
  endtask

  // Four records a cycle, one per lane, for every tributary in slot order,
  // with a lookup on every lane in every cycle, then every count read back
  task automatic test_trib_full();
    int unsigned errors;
    int unsigned sent;
    model_back_reset();
    errors = 0;
    sent   = 0;
    // the tributary count tables sweep after reset
    back_idle(LANE_TRIBS + 8);
    for (int unsigned round = 0; round < 2; round++) begin
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      for (int unsigned u = 0; u < TRIB_NUM; u++) m_t_prov[u] = PROV_W'($urandom()) & ~PROV_W'(1);
      for (int unsigned e = 0; e < LANE_TRIBS; e++) begin
        clear_inputs();
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          int unsigned t;
          int unsigned err;
          t   = lane_trib(l, e);
          err = ($urandom_range(3) == 0) ? $urandom_range(1, 2) : 0;
          if (err != 0) errors++;
          lpm_ev[l] = make_lp(t, random_defect(), err);
          sent++;
          case ($urandom_range(
              3
          ))
            0:       trib_req[l] = random_req(t);
            1:       trib_req[l] = random_req(lane_trib(l, (e == 0) ? 0 : e - 1));
            default: trib_req[l] = random_req(lane_trib(l, $urandom_range(LANE_TRIBS - 1)));
          endcase
          lpm_ais_trib[l] = TRIB_W'(lane_trib(l, (e == 0) ? 0 : e - 1));
        end
        back_step();
      end
      back_idle(3);
    end

    // every tributary's count and levels, then taken
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned e = 0; e < LANE_TRIBS; e++) begin
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          trib_req[l]       = '0;
          trib_req[l].valid = 1'b1;
          trib_req[l].take  = pass[0];
          trib_req[l].chan  = CHAN_W'(lane_trib(l, e));
          lpm_ais_trib[l]   = TRIB_W'(lane_trib(l, e));
        end
        back_step();
      end
    end
    back_idle(3);

    // every tributary's one-second counts
    back_idle(LANE_TRIBS + 2);
    clear_inputs();
    tick.sec = 1'b1;
    back_step();
    back_idle(4);
    for (int unsigned t = 0; t < TRIB_NUM; t++) check_trib_pm(t);
    $display("FIGURE dcpm_trib_full_records %0d errored %0d checks %0d", sent, errors, back_checks);
  endtask

  // Reads every word of a tributary's last second and compares with the model
  task automatic check_trib_pm(int unsigned t);
    logic [31:0] rdata;
    host_read(A_TPM + 4 * t, rdata);
    if (rdata !== {16'(m_t_last_cnt[t][1]), 16'(m_t_last_cnt[t][0])})
      fail($sformatf(
           "tributary %0d PM0 %h expected FE %0d NE %0d",
           t,
           rdata,
           m_t_last_cnt[t][1],
           m_t_last_cnt[t][0]
           ));
    host_read(A_TPM + 4 * t + 1, rdata);
    if (rdata !== {16'(m_t_last_cnt[t][3]), 16'(m_t_last_cnt[t][2])})
      fail($sformatf(
           "tributary %0d PM1 %h expected PJD %0d PJI %0d",
           t,
           rdata,
           m_t_last_cnt[t][3],
           m_t_last_cnt[t][2]
           ));
    host_read(A_TPM + 4 * t + 2, rdata);
    if (rdata !== 32'(m_t_last_ds[t]))
      fail($sformatf("tributary %0d PM2 %h expected %h", t, rdata, m_t_last_ds[t]));
  endtask

  // A random tributary record with counts, justifications and defects
  function automatic fzo_event_t random_lp_record(int unsigned t);
    fzo_event_t e;
    e           = make_lp(t, random_defect(), ($urandom_range(3) == 0) ? $urandom_range(1, 2) : 0);
    e.bip_valid = $urandom_range(7) != 0;
    if (!e.bip_valid) e.bip_err = '0;
    e.rei_valid = e.bip_valid;
    e.rei       = e.rei_valid ? CNT_W'($urandom_range(3) == 0) : '0;
    e.pj_inc    = 2'($urandom_range(5) == 0);
    e.pj_dec    = 2'($urandom_range(5) == 0);
    e.scrub     = $urandom_range(9) == 0;
    return e;
  endfunction

  // Tributary one-second counts and defect seconds, and PM0 reads taken
  // around the second boundary
  task automatic test_trib_pm();
    logic        [31:0] rdata;
    int unsigned        t;
    int unsigned        offset;
    int unsigned        prev_ne;
    int unsigned        older_ne;
    int unsigned        expect_ne;
    model_back_reset();
    for (int unsigned u = 0; u < TRIB_NUM; u++) m_t_prov[u] = PROV_W'($urandom());
    // the tributary tables sweep after reset
    back_idle(LANE_TRIBS + 8);
    for (int unsigned round = 0; round < 4; round++) begin
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      for (int unsigned i = 0; i < 2000; i++) begin
        clear_inputs();
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          lpm_ev[l] = '0;
          if ($urandom_range(2) != 0)
            lpm_ev[l] = random_lp_record(lane_trib(l, $urandom_range(LANE_TRIBS - 1)));
        end
        back_step();
      end
      // every lane idle for a table length before the second ends
      back_idle(LANE_TRIBS + 2);
      clear_inputs();
      for (int unsigned l = 0; l < LANE_NUM; l++) lpm_ev[l] = random_lp_record(lane_trib(l, 0));
      tick.sec = 1'b1;
      back_step();
      back_idle(4);
      for (int unsigned u = 0; u < TRIB_NUM; u += (STS_NUM == 48) ? 1 : 7) check_trib_pm(u);
      back_idle(LANE_TRIBS + 2);
    end

    // a PM0 read taken in a cycle around the tick, with the model applied
    // by hand
    back_on      = 1'b0;
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    t            = lane_trib(1, $urandom_range(LANE_TRIBS - 1));
    prev_ne      = m_t_last_cnt[t][0];
    for (int unsigned round = 0; round < 16; round++) begin
      fzo_event_t e;
      for (int unsigned k = 0; k < 5; k++) begin
        clear_inputs();
        e         = make_lp(t, '0, 1 + $urandom_range(7));
        lpm_ev[1] = e;
        model_trib_counts(e);
        step();
        lpm_ev = '0;
        repeat (3) step();
      end
      // the record in the tick cycle counts in the ending second
      clear_inputs();
      e         = make_lp(t, '0, 5);
      lpm_ev[1] = e;
      model_trib_counts(e);
      older_ne      = prev_ne;
      prev_ne       = m_t_cnt[t][0];
      m_t_cnt[t][0] = 0;
      offset        = $urandom_range(4);
      fork
        begin
          tick.sec = 1'b1;
          step();
          tick.sec = 1'b0;
          lpm_ev   = '0;
          clear_inputs();
        end
        begin
          repeat (offset) step();
          host_read(A_TPM + 4 * t, rdata);
        end
      join
      expect_ne = (offset == 0) ? older_ne : prev_ne;
      if (rdata[15:0] !== 16'(expect_ne))
        fail(
            $sformatf(
            "tributary PM read at offset %0d gave %0d, expected %0d", offset, rdata[15:0], expect_ne
            ));
      repeat (LANE_TRIBS + 2) step();
    end
    host(1'b0, A_TPM + 4 * TRIB_NUM, '0, rdata, err_flag);
    if (!err_flag) fail("tributary count beyond the table without err");
    host_read(A_TPM + 4 * t + 3, rdata);
    if (rdata !== '0) fail("tributary PM3 not zero");
  endtask


  // ===========================================================================
  // Tributary defect table model
  // ===========================================================================

  // A record in the cycle of its tributary's clear is dropped
  function automatic bit m_trib_clear_hit(fzo_clr_t hpi, fzo_clr_t lpi, int unsigned t);
    int unsigned slot;
    slot = t / 28;
    if (hpi.valid && hpi.kind == CLR_STS3 && hpi.slot < GROUP_NUM) begin
      if (slot == hpi.slot || slot == hpi.slot + GROUP_NUM || slot == hpi.slot + 2 * GROUP_NUM)
        return 1;
    end
    if (lpi.valid && lpi.kind == CLR_TUG3 && lpi.slot < STS_NUM && slot == lpi.slot) return 1;
    if (lpi.valid && lpi.kind == CLR_VTG && lpi.slot < STS_NUM && lpi.group < 7 &&
        slot == lpi.slot && (t % 28) / 4 == lpi.group)
      return 1;
    return 0;
  endfunction

  function automatic logic m_t_server(logic [KEEP_W-1:0] d);
    return d[DEF_LP_AIS] | d[DEF_LP_LOP] | d[DEF_LP_SRV] | d[DEF_LP_INIT];
  endfunction

  function automatic logic m_t_rdi(logic [KEEP_W-1:0] d, logic nim);
    return !nim && (m_t_server(d) || (m_sdh && (d[DEF_LP_UNEQ] || d[DEF_LP_TIM])));
  endfunction

  function automatic logic m_s_exc(int unsigned t);
    return !m_sdh && m_s_ber[t][0].state;
  endfunction

  function automatic logic m_s_deg(int unsigned t);
    return m_sdh ? m_s_sdh_deg[t] : m_s_ber[t][1].state;
  endfunction

  // Tributary SF, as a path's without the line AIS action
  function automatic logic m_s_sf(int unsigned t);
    logic [KEEP_W-1:0] d;
    logic              nim;
    logic              extra;
    if (!m_s_present[t]) return 1'b0;
    d   = m_s_def[t];
    nim = m_s_prov[t][0];
    if (m_sdh && !nim) extra = d[DEF_LP_UNEQ] | d[DEF_LP_TIM] | d[DEF_LP_PLM];
    else if (m_sdh) extra = d[DEF_LP_UNEQ] | d[DEF_LP_TIM] | d[DEF_LP_VCAIS];
    else if (!nim) extra = d[DEF_LP_PLM];
    else extra = d[DEF_LP_UNEQ];
    return m_t_server(d) | extra | m_s_exc(t);
  endfunction

  function automatic logic [STAT_W-1:0] m_s_status(int unsigned t);
    return {m_s_deg(t), m_s_exc(t), m_s_present[t] & m_s_deg(t), m_s_sf(t), m_s_def[t]};
  endfunction

  function automatic logic [31:0] m_s_word(int unsigned t);
    return {(12 - PROV_W)'(0), m_s_prov[t], m_s_present[t], m_s_rfi[t], m_s_status(t)};
  endfunction

  task automatic persist(inout int unsigned run, inout logic state, input logic bad,
                         input int unsigned set_len, input int unsigned clear_len);
    if (bad == state) begin
      run = 0;
    end else if (run + 1 >= (state ? clear_len : set_len)) begin
      run   = 0;
      state = bad;
    end else begin
      run++;
    end
  endtask

  task automatic model_trib_mode(logic sdh);
    logic [STAT_W-1:0] old[TRIB_NUM];
    for (int unsigned t = 0; t < TRIB_NUM; t++) old[t] = m_s_status(t);
    m_sdh = sdh;
    for (int unsigned t = 0; t < TRIB_NUM; t++) m_s_change[t] |= old[t] ^ m_s_status(t);
  endtask

  task automatic model_trib_state_reset(int unsigned t);
    m_s_def[t]      = '0;
    m_s_present[t]  = 1'b0;
    m_s_prov[t]     = '0;
    m_s_change[t]   = '0;
    m_s_seen[t]     = 1'b0;
    m_s_rdi_seen[t] = 1'b0;
    m_s_rfi[t]      = 1'b0;
    m_s_rfi_run[t]  = 0;
    m_s_sdh_deg[t]  = 1'b0;
    m_s_deg_run[t]  = 0;
    m_s_ne[t]       = 0;
    m_s_sent[t]     = '0;
    for (int d = 0; d < 2; d++) m_s_ber[t][d] = '{count: 0, sum: 0, state: 1'b0};
  endtask

  task automatic model_trib_state_clear(int unsigned t);
    logic [STAT_W-1:0] old;
    old             = m_s_status(t);
    m_s_def[t]      = '0;
    m_s_prov[t]     = '0;
    m_s_present[t]  = 1'b0;
    m_s_seen[t]     = 1'b0;
    m_s_rdi_seen[t] = 1'b0;
    m_s_rfi[t]      = 1'b0;
    m_s_rfi_run[t]  = 0;
    m_s_sdh_deg[t]  = 1'b0;
    m_s_deg_run[t]  = 0;
    for (int d = 0; d < 2; d++) m_s_ber[t][d] = '{count: 0, sum: 0, state: 1'b0};
    m_s_change[t] |= old ^ m_s_status(t);
  endtask

  task automatic model_trib_record(fzo_event_t e);
    int unsigned              t;
    logic        [STAT_W-1:0] old;
    t               = int'(e.chan);
    old             = m_s_status(t);
    m_s_def[t]      = e.defect[KEEP_W-1:0];
    m_s_prov[t]     = PROV_W'(e.prov);
    m_s_present[t]  = 1'b1;
    m_s_seen[t]     = 1'b1;
    m_s_rdi_seen[t] = m_s_rdi_seen[t] | m_t_rdi(m_s_def[t], e.prov.nim);
    if (e.bip_valid) begin
      m_s_ne[t] = sat16(m_s_ne[t] + ((m_sdh || e.prov.erdi_en) ? int'(e.bip_err != 0) :
          int'(e.bip_err)));
      for (int d = 0; d < 2; d++)
      m_s_ber[t][d].count = (m_s_ber[t][d].count + int'(e.bip_err) > 511) ? 511 :
          m_s_ber[t][d].count + int'(e.bip_err);
    end
    m_s_change[t] |= old ^ m_s_status(t);
  endtask

  // Second close: dDEG, RFI persistence and age expiry
  task automatic model_trib_second(int unsigned t);
    logic [STAT_W-1:0] old;
    old = m_s_status(t);
    persist(m_s_deg_run[t], m_s_sdh_deg[t], m_s_ne[t] >= m_degthr, m_degm, m_degm);
    persist(m_s_rfi_run[t], m_s_rfi[t], m_s_rdi_seen[t] || m_t_rdi(m_s_def[t], m_s_prov[t][0]),
            RFI_SET, RFI_CLEAR);
    if (m_s_present[t] && !m_s_seen[t]) begin
      m_s_present[t] = 1'b0;
      m_s_def[t]     = '0;
      m_s_rfi[t]     = 1'b0;
      m_s_rfi_run[t] = 0;
    end
    m_s_seen[t]     = 1'b0;
    m_s_rdi_seen[t] = 1'b0;
    m_s_ne[t]       = 0;
    m_s_change[t] |= old ^ m_s_status(t);
  endtask

  // Protection events of tributaries: each one a change of what was last
  // sent for the tributary
  always @(posedge clk) begin
    #1;
    if (rst_n && prot.valid && prot.layer == LAYER_LP) begin
      if (int'(prot.chan) >= TRIB_NUM) fail($sformatf("event of tributary %0d", prot.chan));
      if (back_on && {prot.sd, prot.sf} == m_s_sent[prot.chan])
        fail($sformatf("tributary %0d event repeats %b", prot.chan, {prot.sd, prot.sf}));
      if (back_on) m_s_sent[prot.chan] = {prot.sd, prot.sf};
      trib_events++;
    end
  end

  // Tributary status and change accesses wait for a free cycle of the lane
  task automatic host_trib(input logic write, input int unsigned addr, input logic [31:0] wdata,
                           output logic [31:0] rdata);
    int unsigned wait_cycles;
    win_req       = '0;
    win_req.req   = 1'b1;
    win_req.write = write;
    win_req.addr  = WIN_AW'(addr);
    win_req.wdata = wdata;
    wait_cycles   = 0;
    do begin
      step();
      wait_cycles++;
      if (wait_cycles > LANE_TRIBS + 8) fail($sformatf("no ack for address %h", addr));
    end while (!win_rsp.ack);
    if (win_rsp.err) fail($sformatf("access to %h answered err", addr));
    if (wait_cycles > trib_ack_max) trib_ack_max = wait_cycles;
    rdata = win_rsp.rdata;
    step();
    win_req = '0;
    step();
  endtask

  task automatic check_trib_state(int unsigned t, string where);
    logic [31:0] rdata;
    host_trib(1'b0, A_TSTATUS + t, '0, rdata);
    if (rdata !== m_s_word(t))
      fail($sformatf("%s: tributary %0d status %h expected %h", where, t, rdata, m_s_word(t)));
    host_trib(1'b0, A_TCHANGE + t, '0, rdata);
    if (rdata !== 32'(m_s_change[t]))
      fail($sformatf("%s: tributary %0d change %h expected %h", where, t, rdata, m_s_change[t]));
  endtask

  task automatic check_trib_events(string where);
    for (int unsigned t = 0; t < TRIB_NUM; t++) begin
      if (m_s_sent[t] !== {m_s_present[t] & m_s_deg(t), m_s_sf(t)})
        fail($sformatf(
             "%s: tributary %0d last event %b expected %b",
             where,
             t,
             m_s_sent[t],
             {
               m_s_present[t] & m_s_deg(t), m_s_sf(t)
             }
             ));
    end
  endtask

  function automatic int unsigned m_next_source(logic [STAT_W-1:0] mask);
    for (int unsigned t = 0; t < TRIB_NUM; t++) if ((m_s_change[t] & mask) != 0) return t;
    return TRIB_NUM;
  endfunction

  // Walks the tree from irq to the change word of each source, four reads
  // a source, and clears the source
  task automatic trib_irq_walk(input logic [STAT_W-1:0] mask, input int unsigned sources);
    logic        [31:0] rdata;
    int unsigned        t;
    int unsigned        reads;
    for (int unsigned k = 0; k < sources; k++) begin
      t     = m_next_source(mask);
      reads = 1;
      if (irq !== (t < TRIB_NUM)) fail($sformatf("irq %b with next source %0d", irq, t));
      if (t == TRIB_NUM) break;
      host_read(A_SUMMARY, rdata);
      reads++;
      if (rdata[2] !== 1'b1) fail("summary bit 2 clear with a tributary source");
      host_read(A_TRIB_NEXT, rdata);
      reads++;
      if (rdata !== ((32'd1 << 31) | 32'(t)))
        fail($sformatf("TRIB_NEXT %h expected tributary %0d", rdata, t));
      host_trib(1'b0, A_TCHANGE + t, '0, rdata);
      reads++;
      if (rdata !== 32'(m_s_change[t]))
        fail($sformatf("walk: tributary %0d change %h expected %h", t, rdata, m_s_change[t]));
      host_trib(1'b1, A_TCHANGE + t, rdata, rdata);
      m_s_change[t] = '0;
      if (reads != 4) fail("source not reached in four reads");
      settle(4);
    end
  endtask

  // Defect table: records at four a cycle and at random, clears, status and
  // change words, SF events and the interrupt walk, both standards
  task automatic test_trib_state();
    logic        [31:0] rdata;
    int unsigned        t;
    int unsigned        stride;
    model_back_reset();
    trib_ack_max = 0;
    stride       = (STS_NUM == 48) ? 1 : 7;
    host_write(A_MASK_LP, 32'h3ffff);
    // The default build runs the SDH round with PT and the SONET round with
    // random provisioning only, to keep its run time short.
    for (int unsigned pass = 0; pass < ((STS_NUM == 48) ? 4 : 2); pass++) begin
      int unsigned round;
      round = (STS_NUM == 48) ? pass : pass + 1;
      // a change of standard reaches every status at the entry's next visit
      model_trib_mode(round[0]);
      cfg_glob.sdh = m_sdh;
      back_idle(2 * TRIB_NUM + 64);
      for (int unsigned u = 0; u < TRIB_NUM; u++) m_t_prov[u] = (round < 2) ? '0 : PROV_W'($urandom());

      // every tributary once at four records a cycle, with a status read
      // waiting behind the burst
      fork
        begin
          for (int unsigned e = 0; e < LANE_TRIBS; e++) begin
            clear_inputs();
            for (int unsigned l = 0; l < LANE_NUM; l++)
            lpm_ev[l] = make_lp(lane_trib(l, e), random_defect(), 0);
            step();
          end
          lpm_ev = '0;
        end
        begin
          repeat (20) step();
          host_trib(1'b0, A_TSTATUS + lane_trib(2, LANE_TRIBS - 1), '0, rdata);
        end
      join
      back_idle(4);

      // random records and clears
      for (int unsigned i = 0; i < 3000; i++) begin
        clear_inputs();
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          lpm_ev[l] = '0;
          if ($urandom_range(2) == 0) begin
            t              = random_trib(l);
            lpm_ev[l]      = make_lp(t < TRIB_NUM ? t : 0, random_defect(), 0);
            lpm_ev[l].chan = CHAN_W'(t);
          end
        end
        case ($urandom_range(
            300
        ))
          0: begin
            lpi_clr.valid = 1'b1;
            lpi_clr.kind  = CLR_VTG;
            lpi_clr.slot  = SLOT_W'(int'(lpm_ev[0].chan) / 28);
            lpi_clr.group = 3'($urandom_range(6));
          end
          1: begin
            lpi_clr.valid = 1'b1;
            lpi_clr.kind  = CLR_TUG3;
            lpi_clr.slot  = SLOT_W'($urandom_range(STS_NUM - 1));
          end
          2: begin
            hpi_clr.valid = 1'b1;
            hpi_clr.kind  = CLR_STS3;
            hpi_clr.slot  = SLOT_W'($urandom_range(GROUP_NUM - 1));
          end
          default: ;
        endcase
        back_step();
      end

      // a sweep applies the clears and the mode and sends the events
      back_idle(2 * TRIB_NUM + 64);
      check_trib_events($sformatf("round %0d", round));
      for (int unsigned u = round % stride; u < TRIB_NUM; u += stride) check_trib_state(u, "table");
      trib_irq_walk(18'h3ffff, 24);
      back_idle(8);
    end

    // the mask selects the change bits that count
    host_write(A_MASK_LP, 32'(1 << DEF_LP_AIS));
    back_idle(2 * TRIB_NUM + 64);
    trib_irq_walk(18'(1 << DEF_LP_AIS), 16);
    host(1'b0, A_TSTATUS + TRIB_NUM, '0, rdata, err_flag);
    if (!err_flag) fail("status beyond the table without err");
    host(1'b0, A_TCHANGE + TRIB_NUM, '0, rdata, err_flag);
    if (!err_flag) fail("change beyond the table without err");
    $display("FIGURE dcpm_trib_ack_max %0d", trib_ack_max);
    $display("FIGURE dcpm_trib_events %0d", trib_events);
  endtask

  // Tributaries checked by the second and window tests, one per lane
  function automatic int unsigned probe_trib(int unsigned l);
    return lane_trib(l, (LANE_TRIBS - 1) * l / 3);
  endfunction

  // One second of records for the probe tributaries, then the tick
  task automatic trib_second(input int unsigned errored[LANE_NUM], input logic [KEEP_W-1:0] d,
                             input logic [LANE_NUM-1:0] silent);
    for (int unsigned k = 0; k < 40; k++) begin
      clear_inputs();
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        lpm_ev[l] = '0;
        if (!silent[l]) lpm_ev[l] = make_lp(probe_trib(l), d, (k < errored[l]) ? 1 : 0);
      end
      back_step();
      lpm_ev = '0;
      back_step();
    end
    back_idle(4);
    tick.sec = 1'b1;
    back_step();
    back_idle(2 * TRIB_NUM + 64);
  endtask

  // SDH dDEG, RFI and age expiry of tributaries from the second counts
  task automatic test_trib_seconds();
    int unsigned errored[LANE_NUM];
    model_back_reset();
    m_sdh        = 1'b1;
    cfg_glob.sdh = 1'b1;
    m_degthr     = 5;
    m_degm       = 3;
    host_write(A_DEG_LP, 32'h30005);
    host_write(A_MASK_LP, 32'h3ffff);

    // errored blocks per second around DEGTHR
    for (int unsigned sec = 0; sec < 12; sec++) begin
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        errored[l] = (((sec + l) % 7) < 4) ? 4 + $urandom_range(3) : $urandom_range(4);
      end
      trib_second(errored, '0, '0);
      for (int unsigned l = 0; l < LANE_NUM; l++) check_trib_state(probe_trib(l), "dDEG");
      check_trib_events("dDEG");
    end

    // RFI after three seconds with RDI and gone ten seconds after, where UNEQ
    // gives RDI in SDH only
    for (int unsigned l = 0; l < LANE_NUM; l++) errored[l] = 0;
    for (int unsigned standard = 0; standard < 2; standard++) begin
      model_trib_mode(!standard[0]);
      cfg_glob.sdh = m_sdh;
      back_idle(2 * TRIB_NUM + 64);
      for (int unsigned sec = 0; sec < 16; sec++) begin
        logic [KEEP_W-1:0] d;
        d = '0;
        if (sec < 4) d[DEF_LP_AIS] = 1'b1;
        else if (sec < 6) d[DEF_LP_UNEQ] = 1'b1;
        trib_second(errored, d, '0);
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          trib_req[l]       = '0;
          trib_req[l].valid = 1'b1;
          trib_req[l].chan  = CHAN_W'(probe_trib(l));
        end
        back_step();
        back_idle(3);
        check_trib_state(probe_trib(sec % LANE_NUM), "RFI");
      end
    end

    // a tributary without records is dropped at the end of a second
    trib_second(errored, '0, 4'b0101);
    trib_second(errored, '0, 4'b0101);
    for (int unsigned l = 0; l < LANE_NUM; l++) check_trib_state(probe_trib(l), "age");
    check_trib_events("age");
  endtask

  // SONET dEXC and dDEG of tributaries by the window, 10^-3 then 10^-5. The
  // probes of lanes 1 and 3 have ERDI and both BIP-2 bits wrong in three VCs
  // of every fourteen. Their six violations a block declare dEXC, where three
  // errored blocks would hold the sum below SET, while their one-second NE
  // counts errored blocks.
  task automatic test_trib_ber();
    localparam int unsigned FRAME_CYCLES = 40;
    localparam int unsigned BLOCK = 56;
    int unsigned              frames;
    int unsigned              blocks;
    int unsigned              errors;
    logic        [STAT_W-1:0] old_status;
    model_back_reset();
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    host_write(A_BER_LP, 32'h33);
    host_write(A_MASK_LP, 32'h3ffff);
    for (int unsigned l = 1; l < LANE_NUM; l += 2) m_t_prov[probe_trib(l)][PROV_ERDI] = 1'b1;
    frames = 0;
    blocks = 0;
    for (int unsigned n = 0; n < 34 * BLOCK; n++) begin
      // one record per multiframe, with V5 violations drawn at the ratio
      for (int unsigned c = 0; c < FRAME_CYCLES; c++) begin
        clear_inputs();
        lpm_ev = '0;
        if (c == 10 && n % 4 == 0) begin
          for (int unsigned l = 0; l < LANE_NUM; l++) begin
            if (l % 2 == 0) errors = bip_draw(2, 416, (blocks < 12) ? 3 : 5);
            else errors = (blocks < 12 && (n / 4) % 14 % 5 == 0) ? 2 : 0;
            lpm_ev[l] = make_lp(probe_trib(l), '0, errors);
          end
        end
        if (c == FRAME_CYCLES - 1) tick.sys_frame = 1'b1;
        back_step();
      end
      clear_inputs();
      frames++;
      if (frames == BLOCK) begin
        frames = 0;
        blocks++;
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          old_status = m_s_status(probe_trib(l));
          for (int d = 0; d < 2; d++) ber_close(m_s_ber[probe_trib(l)][d], 32, 16);
          m_s_change[probe_trib(l)] |= old_status ^ m_s_status(probe_trib(l));
          // the status read closes the block of its tributary
          check_trib_state(probe_trib(l), $sformatf("block %0d", blocks));
        end
        if (blocks == 12) begin
          for (int unsigned l = 0; l < LANE_NUM; l++) begin
            if (!m_s_ber[probe_trib(l)][0].state) fail("dEXC not declared at 10^-3");
          end
          back_idle(4);
          tick.sec = 1'b1;
          back_step();
          back_idle(4);
          for (int unsigned l = 0; l < LANE_NUM; l++) check_trib_pm(probe_trib(l));
        end
      end
    end
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      if (m_s_ber[probe_trib(l)][0].state) fail("dEXC not cleared at 10^-5");
    end
    check_trib_events("window");
  endtask

  // Frames of a V5 window block of a tributary with the given bits per BIP-2
  // parity bit: eight expected violations, whole multiframes of four frames
  function automatic int unsigned v5_block(int unsigned covered, int unsigned x);
    real ratio;
    real per_frame;
    ratio = 1.0;
    for (int unsigned k = 0; k < x; k++) ratio = ratio / 10.0;
    per_frame = (1.0 - ((1.0 - 2.0 * ratio) ** covered)) / 4.0;
    return 4 * int'(8.0 / per_frame / 4.0);
  endfunction

  // SONET dEXC and dDEG of VT2 and VT6 tributaries, 10^-3 then 10^-5
  task automatic test_trib_ber_size(fzo_trib_type_e lo_type);
    localparam int unsigned FRAME_CYCLES = 40;
    int unsigned              covered;
    int unsigned              block;
    int unsigned              clear;
    int unsigned              frames;
    int unsigned              blocks;
    logic        [STAT_W-1:0] old_status;
    covered = (lo_type == TRIB_VT2) ? 560 : 1712;
    block   = v5_block(covered, 3);
    clear   = (lo_type == TRIB_VT6) ? 24 : 16;
    $display("FIGURE dcpm_trib_ber_block %0d", block);
    model_back_reset();
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    host_write(A_BER_LP, 32'h33);
    host_write(A_MASK_LP, 32'h3ffff);
    frames = 0;
    blocks = 0;
    for (int unsigned n = 0; n < 34 * block; n++) begin
      for (int unsigned c = 0; c < FRAME_CYCLES; c++) begin
        clear_inputs();
        lpm_ev = '0;
        if (c == 10 && n % 4 == 0) begin
          for (int unsigned l = 0; l < LANE_NUM; l++) begin
            lpm_ev[l] = make_lp(probe_trib(l), '0, bip_draw(2, covered, (blocks < 12) ? 3 : 5));
            lpm_ev[l].lo_type = lo_type;
          end
        end
        if (c == FRAME_CYCLES - 1) tick.sys_frame = 1'b1;
        back_step();
      end
      clear_inputs();
      frames++;
      if (frames == block) begin
        frames = 0;
        blocks++;
        for (int unsigned l = 0; l < LANE_NUM; l++) begin
          old_status = m_s_status(probe_trib(l));
          for (int d = 0; d < 2; d++) ber_close(m_s_ber[probe_trib(l)][d], 32, clear);
          m_s_change[probe_trib(l)] |= old_status ^ m_s_status(probe_trib(l));
          check_trib_state(probe_trib(l), $sformatf("block %0d", blocks));
        end
        if (blocks == 12) begin
          for (int unsigned l = 0; l < LANE_NUM; l++) begin
            if (!m_s_ber[probe_trib(l)][0].state) fail("dEXC not declared at 10^-3");
          end
        end
      end
    end
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      if (m_s_ber[probe_trib(l)][0].state) fail("dEXC not cleared at 10^-5");
    end
    check_trib_events("window");
  endtask

  // TU-3 pointer defects on the first tributary of a member slot: status,
  // change bits and interrupt, SF event, defect seconds, TU-3 AIS and RDI of
  // the VC-3 in the slot's own path
  task automatic test_trib_tu3();
    int unsigned              slot   [LANE_NUM];
    logic        [KEEP_W-1:0] d;
    logic        [KEEP_W-1:0] defects[       4];
    defects = '{KEEP_W'(1) << DEF_LP_LOP, KEEP_W'(1) << DEF_LP_AIS, '0, KEEP_W'(1) << DEF_LP_LOP};
    model_back_reset();
    m_sdh        = 1'b0;
    cfg_glob.sdh = 1'b0;
    host_write(A_MASK_LP, 32'h3ffff);
    for (int unsigned l = 0; l < LANE_NUM; l++) slot[l] = 4 * $urandom_range(STS_NUM / 4 - 1) + l;
    for (int unsigned round = 0; round < 4; round++) begin
      d = defects[round];
      for (int unsigned frame = 0; frame < 8; frame++) begin
        for (int unsigned c = 0; c < 40; c++) begin
          clear_inputs();
          lpm_ev = '0;
          for (int unsigned l = 0; l < LANE_NUM; l++) begin
            if (c == 5) begin
              lpm_ev[l]           = make_lp(28 * slot[l], d, 0);
              lpm_ev[l].lo_type   = TRIB_TU3;
              lpm_ev[l].bip_valid = 1'b0;
            end
            path_req[l]     = random_req(slot[l]);
            trib_req[l]     = random_req(28 * slot[l]);
            lpm_ais_trib[l] = TRIB_W'(28 * slot[l]);
          end
          back_step();
        end
      end
      // a full sweep sends the events the records could not
      back_idle(4 * LANE_TRIBS + 16);
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        if (tu3_ais[slot[l]] !== (m_tu3_ais[slot[l]] | m_path_ais(slot[l])))
          fail($sformatf("round %0d: TU-3 AIS of slot %0d is %b", round, slot[l], tu3_ais[slot[l]]
               ));
        if (m_tu3_ais[slot[l]] !== (d != '0)) fail("model TU-3 AIS");
        check_trib_state(28 * slot[l], $sformatf("round %0d", round));
      end

      // a TUG-3 clear of one slot returns its TU-3 to the initial state
      if (round == 3) begin
        clear_inputs();
        lpi_clr.valid = 1'b1;
        lpi_clr.kind  = CLR_TUG3;
        lpi_clr.slot  = SLOT_W'(slot[0]);
        back_step();
        back_idle(4 * LANE_TRIBS + 16);
        if (tu3_ais[slot[0]] !== 1'b0) fail("TU-3 AIS kept over a clear");
        check_trib_state(28 * slot[0], "clear");
      end
      check_trib_events($sformatf("round %0d", round));
      trib_irq_walk(18'h3ffff, LANE_NUM + 1);

      // near-end defect seconds of the pointer defects
      clear_inputs();
      tick.sec = 1'b1;
      back_step();
      back_idle(2 * TRIB_NUM + 64);
      for (int unsigned l = 0; l < LANE_NUM; l++) check_trib_pm(28 * slot[l]);
    end
    $display("FIGURE dcpm_trib_tu3_checks %0d", back_checks);
  endtask

  // One path record, with the elastic store bits checked in every cycle up to
  // the record's latency
  task automatic head_record(int unsigned p, logic [KEEP_W-1:0] d, string where);
    logic [STS_MAX-1:0] ais_before;
    logic [STS_MAX-1:0] ais_after;
    ais_before = m_es_ais();
    clear_inputs();
    hpm_ev[p%LANE_NUM] = make_hp(p, d);
    model_hp(hpm_ev[p%LANE_NUM]);
    ais_after = m_es_ais();
    for (int unsigned c = 1; c <= ACT_LATENCY + 1; c++) begin
      step();
      clear_inputs();
      if (es_ais !== ((c < ACT_LATENCY) ? ais_before : ais_after)) begin
        fail($sformatf("%s: elastic store bits %0d cycles after the record of path %0d", where, c, p
             ));
      end
    end
  endtask

  task automatic check_head_tu3(int unsigned head, logic pointer_ais, string where);
    check_es_ais(where);
    if (tu3_ais[head] !== (m_path_ais(head) | pointer_ais)) begin
      fail($sformatf("%s: TU-3 AIS of slot %0d is %b", where, head, tu3_ais[head]));
    end
  endtask

  // An AU-4 with a TU-3 in TUG-3 0, TUG-2s in TUG-3 1 and a TU-3 in TUG-3 2:
  // the defects of a VC-3 and the TU-3 pointer AIS stay in TU-3 AIS, and only
  // the AU-4 path and the line AIS action reach the head's elastic store bit
  task automatic test_head_tu3();
    int unsigned              head;
    logic        [KEEP_W-1:0] vc3_defects[4];
    vc3_defects = '{
        KEEP_W'(1) << DEF_HP_PLM,
        KEEP_W'(1) << DEF_HP_AIS,
        KEEP_W'(1) << DEF_HP_LOP,
        KEEP_W'(1) << DEF_HP_UNEQ
    };
    for (int unsigned round = 0; round < 8; round++) begin
      // a reset leaves the head's paths the only ones present, so the
      // ageing below drops exactly one path
      m_sdh        = round[0];
      cfg_glob.sdh = m_sdh;
      head         = $urandom_range(GROUP_NUM - 1);
      do_reset();
      wait_init(1'b1);
      check_head_tu3(head, 1'b0, "after reset");

      // AU-4 first, then both VC-3s, the one in TUG-3 0 with a defect
      head_record(STS_NUM + head, '0, "AU-4");
      head_record(head + 2 * GROUP_NUM, '0, "VC-3 of TUG-3 2");
      head_record(head, vc3_defects[round%4], "VC-3 of TUG-3 0");
      if (es_ais[head] !== 1'b0) fail("AU-4 in AIS-P from the VC-3 of TUG-3 0");
      check_head_tu3(head, 1'b0, "VC-3 defect");

      // the VC-3 of TUG-3 2 in defect too, then the AU-4 itself
      head_record(head + 2 * GROUP_NUM, KEEP_W'(1) << DEF_HP_PLM, "VC-3 of TUG-3 2");
      if (es_ais[head] !== 1'b0) fail("AU-4 in AIS-P from the VC-3 of TUG-3 2");
      head_record(STS_NUM + head, KEEP_W'(1) << DEF_HP_AIS, "AU-4 AIS");
      if (es_ais[head] !== 1'b1) fail("AU-4 AIS not sent");
      head_record(STS_NUM + head, '0, "AU-4 clean");
      check_head_tu3(head, 1'b0, "AU-4 clean");

      // TU-3 pointer AIS of TUG-3 0 on a clean VC-3
      head_record(head, '0, "VC-3 clean");
      clear_inputs();
      lpm_ev                          = '0;
      lpm_ev[head%LANE_NUM]           = make_lp(28 * head, KEEP_W'(1) << DEF_LP_AIS, 0);
      lpm_ev[head%LANE_NUM].lo_type   = TRIB_TU3;
      lpm_ev[head%LANE_NUM].bip_valid = 1'b0;
      lpm_ev[head%LANE_NUM].prov      = '0;
      step();
      lpm_ev = '0;
      settle(ACT_LATENCY + 1);
      check_head_tu3(head, 1'b1, "TU-3 pointer AIS");

      // without its AU-4 path the head is an STS-1 and its own path acts
      hpi_clr       = '0;
      hpi_clr.valid = 1'b1;
      hpi_clr.kind  = CLR_STS3;
      hpi_clr.slot  = SLOT_W'(head);
      model_path_clear(head);
      model_path_clear(head + GROUP_NUM);
      model_path_clear(head + 2 * GROUP_NUM);
      model_path_clear(STS_NUM + head);
      step();
      settle(ACT_LATENCY + 1);
      head_record(head, KEEP_W'(1) << DEF_HP_AIS, "STS-1 AIS");
      if (es_ais[head] !== 1'b1) fail("STS-1 AIS-P not sent");
      head_record(STS_NUM + head, '0, "AU-4 returns");
      if (es_ais[head] !== 1'b0) fail("AU-4 in AIS-P from its head slot path");

      // the AU-4 path ages out while the head's own path keeps reporting
      for (int unsigned k = 0; k < 4; k++) begin
        clear_inputs();
        tick.sys_frame = 1'b1;
        step();
        if (k == 3) begin
          m_present[STS_NUM+head] = 1'b0;
          m_def[STS_NUM+head]     = '0;
        end
        settle(ACT_LATENCY + 1);
        check_es_ais($sformatf("frame pulse %0d", k + 1));
        head_record(head, KEEP_W'(1) << DEF_HP_AIS, "aging");
      end
      if (es_ais[head] !== 1'b1) fail("head slot path ignored after its group aged out");

      // line AIS reaches the head in every case
      soh_ev = make_line(1'b1, 5'(1) << DEF_MS_AIS);
      m_ms   = 3'(1) << DEF_MS_AIS;
      step();
      settle(ACT_LATENCY + 1);
      check_es_ais("line AIS");
      soh_ev = make_line(1'b1, '0);
      m_ms   = '0;
      step();
      settle(ACT_LATENCY + 1);
      check_es_ais("line AIS cleared");
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "actions";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watchdog     = 400000;
    cycle        = 0;
    cfg_glob     = '0;
    lpm_ev       = '0;
    win_req      = '0;
    lpm_ais_trib = '0;
    line_take    = 1'b0;
    line_rei_max = REIL_W'(255);
    path_req     = '0;
    trib_req     = '0;
    clear_inputs();
    m_sdh = 1'b0;
    do_reset();
    wait_init(1'b1);
    case (test)
      "actions":      test_actions();
      "ais_timing":   test_ais_timing();
      "burst":        test_burst();
      "irq":          test_irq();
      "sfsd":         test_sfsd();
      "pm_swap":      test_pm_swap();
      "aging":        test_aging();
      "reset":        test_reset();
      "regs":         test_regs();
      "ber":          test_ber();
      "degm":         test_degm();
      "ds":           test_ds();
      "clear":        test_clear();
      "back_line":    test_back_line();
      "back_path":    test_back_path();
      "trib_actions": test_trib_actions();
      "trib_full":    test_trib_full();
      "trib_pm":      test_trib_pm();
      "trib_state":   test_trib_state();
      "trib_seconds": test_trib_seconds();
      "trib_ber":     test_trib_ber();
      "trib_ber_vt2": test_trib_ber_size(TRIB_VT2);
      "trib_ber_vt6": test_trib_ber_size(TRIB_VT6);
      "trib_tu3":     test_trib_tu3();
      "head_tu3":     test_head_tu3();
      default:        fail({"unknown test ", test});
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
