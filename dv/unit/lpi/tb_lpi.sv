// =============================================================================
// tb_lpi.sv : unit testbench of the low-order pointer interpreter
// =============================================================================

module tb_lpi;

  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int LOG_DEPTH = 64;
  localparam int LATENCY = 6;
  localparam int ACK_DELAY = 2;
  localparam int ACK_LIMIT = 2000;
  localparam int MISMATCH_SHOW = 20;
  localparam int MISMATCH_STOP = 200;

  localparam int ADDR_CTRL = 'h000;
  localparam int ADDR_IRQ_CHG = 'h001;
  localparam int ADDR_IRQ_MASK = 'h002;
  localparam int ADDR_STATUS = 'h003;
  localparam int ADDR_SLOT = 'h100;
  localparam int ADDR_ACTIVE = 'h200;
  localparam int ADDR_PATH = 'h300;
  localparam int ADDR_TRIB = 'h2000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic          clk;
  logic          rst_n;
  fzo_cfg_glob_t cfg_glob;
  fzo_tick_t     tick;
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
      .tick_i        (tick),
      .hpi_lpi_word_i(word_in),
      .lpi_hpm_word_o(word_out),
      .lpi_all_clr_o (clr),
      .win_req_i     (win_req),
      .win_rsp_o     (win_rsp),
      .init_busy_o   (init_busy),
      .irq_o         (irq)
  );

  `include "lpi_model.svh"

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

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  // ===========================================================================
  // Host access
  // ===========================================================================

  // One request at a time on the window, shared by the main and host threads
  semaphore host_port = new(1);

  task automatic reg_access(input bit write, input int addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err);
    int waited;
    rdata = '0;
    err   = 0;
    if (model_only) return;
    host_port.get(1);
    @(posedge clk);
    win_req <= '{req: 1'b1, write: write, addr: WIN_AW'(addr), wdata: wdata, wstrb: 4'hF};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > ACK_LIMIT)
        $fatal(1, "TEST FAILED: no ack for %h after %0d cycles", addr, waited);
    end while (!win_rsp.ack);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    win_req <= '0;
    host_port.put(1);
    if (addr < ADDR_TRIB && waited != ACK_DELAY + 1)
      $fatal(1, "TEST FAILED: ack after %0d edges, expected %0d", waited, ACK_DELAY + 1);
  endtask

  task automatic reg_write(int addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit        err;
    reg_access(1, addr, wdata, rdata, err);
    if (err) $fatal(1, "TEST FAILED: write to %h answered with err", addr);
  endtask

  task automatic reg_read(int addr, output bit [31:0] rdata);
    bit err;
    reg_access(0, addr, 0, rdata, err);
    if (err) $fatal(1, "TEST FAILED: read of %h answered with err", addr);
  endtask

  // ===========================================================================
  // Stream and scenarios
  // ===========================================================================

  // Runs the model and its self-checks without looking at the unit
  bit    model_only;
  string test;
  int    frames;
  int    seed;
  int    rseed;
  int    cur_frame;

  `include "lpi_source.svh"
  `include "lpi_tests.svh"

  // ===========================================================================
  // Checker
  // ===========================================================================

  fzo_rx_word_t       exp_log       [LOG_DEPTH];
  fzo_rx_word_t       exp_in;
  bit           [3:0] exp_lo_log    [LOG_DEPTH];
  bit           [3:0] exp_lo_in;
  int                 latency;
  longint             cycle;
  longint             bytes_checked;
  longint             vbytes_seen;
  longint             starts_seen;
  longint             events_seen;
  int                 quiet;
  int                 just_seen     [ TRIB_MAX];
  longint             poh_marks;
  longint             poh_h3_marks;
  bit           [8:0] poh_h3_rows;

  function automatic string mark_diff(fzo_lane_mark_t got, fzo_lane_mark_t exp);
    string s = "";
    if (got.mf_phase != exp.mf_phase)
      s = {s, $sformatf(" mf_phase %0d/%0d", got.mf_phase, exp.mf_phase)};
    if (got.mf_valid != exp.mf_valid)
      s = {s, $sformatf(" mf_valid %0d/%0d", got.mf_valid, exp.mf_valid)};
    if (got.vbyte != exp.vbyte) s = {s, $sformatf(" vbyte %0d/%0d", got.vbyte, exp.vbyte)};
    if (got.vbyte_idx != exp.vbyte_idx)
      s = {s, $sformatf(" vbyte_idx %0d/%0d", got.vbyte_idx, exp.vbyte_idx)};
    if (got.vt_spe != exp.vt_spe) s = {s, $sformatf(" vt_spe %0d/%0d", got.vt_spe, exp.vt_spe)};
    if (got.lo_start != exp.lo_start)
      s = {s, $sformatf(" lo_start %0d/%0d", got.lo_start, exp.lo_start)};
    if (got.lo_type != exp.lo_type)
      s = {s, $sformatf(" lo_type %0d/%0d", got.lo_type, exp.lo_type)};
    if (got.trib != exp.trib) s = {s, $sformatf(" trib %0d/%0d", got.trib, exp.trib)};
    if (got.lo_ptr_state != exp.lo_ptr_state)
      s = {s, $sformatf(" lo_ptr_state %0d/%0d", got.lo_ptr_state, exp.lo_ptr_state)};
    if (got.lo_inc != exp.lo_inc) s = {s, $sformatf(" lo_inc %0d/%0d", got.lo_inc, exp.lo_inc)};
    if (got.lo_dec != exp.lo_dec) s = {s, $sformatf(" lo_dec %0d/%0d", got.lo_dec, exp.lo_dec)};
    if (got.lo_ndf != exp.lo_ndf) s = {s, $sformatf(" lo_ndf %0d/%0d", got.lo_ndf, exp.lo_ndf)};
    if (got.lo_srv_fail != exp.lo_srv_fail)
      s = {s, $sformatf(" lo_srv_fail %0d/%0d", got.lo_srv_fail, exp.lo_srv_fail)};
    if (got.lopoh != exp.lopoh) s = {s, $sformatf(" lopoh %0d/%0d", got.lopoh, exp.lopoh)};
    if (got.poh_row != exp.poh_row)
      s = {s, $sformatf(" poh_row %0d/%0d", got.poh_row, exp.poh_row)};
    if (got.path != exp.path) s = {s, $sformatf(" path %0d/%0d", got.path, exp.path)};
    if (s == "") s = " a mark of another unit";
    return s;
  endfunction

  always @(posedge clk) begin
    fzo_rx_word_t       exp_word;
    bit           [3:0] exp_lo;
    exp_word = (latency == 0) ? exp_in : exp_log[(cycle-latency)&(LOG_DEPTH-1)];
    exp_lo   = (latency == 0) ? exp_lo_in : exp_lo_log[(cycle-latency)&(LOG_DEPTH-1)];
    exp_log[cycle&(LOG_DEPTH-1)]    <= exp_in;
    exp_lo_log[cycle&(LOG_DEPTH-1)] <= exp_lo_in;
    cycle                           <= cycle + 1;
    if (quiet > 0) quiet <= quiet - 1;
    if (rst_n && cycle >= latency && quiet == 0 && !model_only) begin
      if (word_out.valid != exp_word.valid)
        $fatal(
            1,
            "TEST FAILED: valid %0d, expected %0d at cycle %0d",
            word_out.valid,
            exp_word.valid,
            cycle
        );
      if (!exp_word.valid) begin
        if (word_out != exp_word) $fatal(1, "TEST FAILED: idle word changed at cycle %0d", cycle);
      end else begin
        if (word_out.data != exp_word.data || word_out.row != exp_word.row ||
            word_out.col != exp_word.col || word_out.word_idx != exp_word.word_idx ||
            word_out.fs != exp_word.fs)
          $fatal(1, "TEST FAILED: word fields changed at cycle %0d", cycle);
        for (int b = 0; b < 4; b++) begin
          fzo_lane_mark_t got, exp_mark;
          got      = word_out.mark[b];
          exp_mark = exp_word.mark[b];
          if (got != exp_mark) begin
            n_mismatch++;
            if (n_mismatch <= MISMATCH_SHOW)
              $display(
                  "MISMATCH frame %0d row %0d col %0d slot %0d trib %0d:%s (got/expected)",
                  out_frame,
                  word_out.row,
                  word_out.col,
                  4 * int'(word_out.word_idx) + b,
                  exp_mark.trib,
                  mark_diff(
                      got, exp_mark
                  )
              );
            if (n_mismatch >= MISMATCH_STOP)
              $fatal(1, "TEST FAILED: %0d marks differ from the model", n_mismatch);
          end
          bytes_checked++;
          if (exp_lo[b]) begin
            vbytes_seen += got.vbyte;
            starts_seen += got.lo_start;
            events_seen += got.lo_inc + got.lo_dec + got.lo_ndf;
          end
          if (exp_lo[b] && (got.lo_inc || got.lo_dec)) just_seen[got.trib]++;
          if (exp_lo[b] && exp_mark.lopoh) begin
            poh_marks++;
            if (exp_mark.vbyte) begin
              poh_h3_marks++;
              if (exp_mark.poh_row < 9) poh_h3_rows[exp_mark.poh_row] = 1'b1;
            end
          end
        end
        if (word_out.fs) out_frame++;
      end
    end
  end

  task automatic send_word(fzo_rx_word_t word, fzo_rx_word_t expect_word, bit [3:0] lo_mask);
    while ((rnd() % 100) >= valid_pct) idle_cycle();
    @(posedge clk);
    word_in   <= word;
    exp_in    <= expect_word;
    exp_lo_in <= lo_mask;
  endtask

  task automatic idle_cycle();
    @(posedge clk);
    word_in   <= '0;
    exp_in    <= '0;
    exp_lo_in <= '0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  int n_mismatch;
  int out_frame;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("frames=%d", frames)) frames = 12;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 81;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("rseed=%d", rseed)) seed += 1000 * rseed;
    if (!$value$plusargs("latency=%d", latency)) latency = LATENCY;
    if (!$value$plusargs("modelonly=%d", model_only)) model_only = 0;
    rnd_state = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    if (rnd_state == 0) rnd_state = 1;
    cycle         = 0;
    quiet         = 0;
    n_mismatch    = 0;
    out_frame     = -1;
    bytes_checked = 0;
    vbytes_seen   = 0;
    starts_seen   = 0;
    events_seen   = 0;
    poh_marks     = 0;
    poh_h3_marks  = 0;
    poh_h3_rows   = '0;
    in_mark_rnd   = 1000;
    cfg_glob      = '0;
    tick          = '0;
    word_in       = '0;
    exp_in        = '0;
    exp_lo_in     = '0;
    win_req       = '0;
    rst_n         = 1'b0;
    for (int i = 0; i < LOG_DEPTH; i++) exp_log[i] = '0;
    for (int t = 0; t < TRIB_MAX; t++) just_seen[t] = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_test();
    repeat (latency + 4) idle_cycle();
    final_checks();
    $display("FIGURE lpi_latency_cycles %0d", latency);
    $display("FIGURE lpi_bytes_checked %0d", bytes_checked);
    $display("FIGURE lpi_vbyte_marks %0d", vbytes_seen);
    $display("FIGURE lpi_start_marks %0d", starts_seen);
    $display("FIGURE lpi_pointer_events %0d", events_seen);
    $display("FIGURE lpi_model_decisions %0d", m_decisions);
    if (n_mismatch != 0) $fatal(1, "TEST FAILED: %0d marks differ from the model", n_mismatch);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    longint limit;
    int     f;
    if (!$value$plusargs("frames=%d", f)) f = 12;
    limit = longint'(f + 4) * longint'(STS_NUM * 810 / 4) * 2 + 400000;
    while (cycle < limit) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
  end

endmodule
