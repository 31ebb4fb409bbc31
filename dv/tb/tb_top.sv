// =============================================================================
// tb_top.sv : top-level testbench around fzo_top
// =============================================================================

module tb_top #(
    parameter int unsigned STS_NUM = 192
);

  import fzo_tb_pkg::*;
  import fzo_tb_env_pkg::*;
  import fzo_tb_test_pkg::*;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam int unsigned CLK_HALF_PS = 1300;

  fzo_tb_if tb_if ();

  int unsigned pclk_half_ps = 3900;
  bit          clk_run = 1;
  bit          pclk_run = 1;

  initial begin
    tb_if.clk = 0;
    forever #(CLK_HALF_PS) tb_if.clk = clk_run ? !tb_if.clk : tb_if.clk;
  end

  initial begin
    void'($value$plusargs("pclk_half_ps=%d", pclk_half_ps));
    tb_if.pclk = 0;
    #(777);
    forever #(pclk_half_ps) tb_if.pclk = pclk_run ? !tb_if.pclk : tb_if.pclk;
  end

  always @(posedge tb_if.clk) tb_if.cycle <= tb_if.cycle + 1;

  // ===========================================================================
  // Transmit add bus and line loopback
  // ===========================================================================

  // The add bus comes from its own bundle when +tx_add=1. With +tx_loop=1
  // line_tx feeds line_rx, and tx_if.line_rx_data carries the bit errors put
  // on the loop.
  fzo_tb_if tx_if ();

  bit tx_add_on;
  bit tx_loop_on;

  initial begin
    void'($value$plusargs("tx_add=%d", tx_add_on));
    void'($value$plusargs("tx_loop=%d", tx_loop_on));
    tx_if.add_data        = '0;
    tx_if.add_valid       = 0;
    tx_if.add_spe         = '0;
    tx_if.add_j1          = '0;
    tx_if.add_v1          = '0;
    tx_if.dcc_add_data    = 8'hFF;
    tx_if.ow_add_data     = 8'hFF;
    tx_if.line_rx_data    = '0;
    fzo_tb_tx_pkg::tx_vif = tx_if;
  end

  wire [31:0] dut_add_data = tx_add_on ? tx_if.add_data : tb_if.add_data;
  wire dut_add_valid = tx_add_on ? tx_if.add_valid : tb_if.add_valid;
  wire [3:0] dut_add_spe = tx_add_on ? tx_if.add_spe : tb_if.add_spe;
  wire [3:0] dut_add_j1 = tx_add_on ? tx_if.add_j1 : tb_if.add_j1;
  wire [3:0] dut_add_v1 = tx_add_on ? tx_if.add_v1 : tb_if.add_v1;
  wire [7:0] dut_dcc_add_data = tx_add_on ? tx_if.dcc_add_data : tb_if.dcc_add_data;
  wire [7:0] dut_ow_add_data = tx_add_on ? tx_if.ow_add_data : tb_if.ow_add_data;
  wire [31:0] dut_line_rx_data =
      tx_loop_on ? tb_if.line_tx_data ^ tx_if.line_rx_data : tb_if.line_rx_data;
  wire dut_line_rx_valid = tx_loop_on ? tb_if.line_tx_valid : tb_if.line_rx_valid;

  // ===========================================================================
  // Design
  // ===========================================================================

  fzo_top #(
      .STS_NUM(STS_NUM)
  ) dut (
      .clk            (tb_if.clk),
      .rst_n          (tb_if.rst_n),
      .pclk           (tb_if.pclk),
      .presetn        (tb_if.presetn),
      .psel           (tb_if.psel),
      .penable        (tb_if.penable),
      .pwrite         (tb_if.pwrite),
      .paddr          (tb_if.paddr),
      .pwdata         (tb_if.pwdata),
      .pstrb          (tb_if.pstrb),
      .pprot          (tb_if.pprot),
      .pready         (tb_if.pready),
      .prdata         (tb_if.prdata),
      .pslverr        (tb_if.pslverr),
      .irq            (tb_if.irq),
      .line_rx_data   (dut_line_rx_data),
      .line_rx_valid  (dut_line_rx_valid),
      .line_rx_los    (tb_if.line_rx_los),
      .line_tx_data   (tb_if.line_tx_data),
      .line_tx_valid  (tb_if.line_tx_valid),
      .sys_fp         (tb_if.sys_fp),
      .pm_1s          (tb_if.pm_1s),
      .drop_data      (tb_if.drop_data),
      .drop_valid     (tb_if.drop_valid),
      .drop_fs        (tb_if.drop_fs),
      .drop_spe       (tb_if.drop_spe),
      .drop_j1        (tb_if.drop_j1),
      .drop_v1        (tb_if.drop_v1),
      .add_req        (tb_if.add_req),
      .add_fs_req     (tb_if.add_fs_req),
      .add_data       (dut_add_data),
      .add_valid      (dut_add_valid),
      .add_spe        (dut_add_spe),
      .add_j1         (dut_add_j1),
      .add_v1         (dut_add_v1),
      .dcc_drop_strobe(tb_if.dcc_drop_strobe),
      .dcc_drop_index (tb_if.dcc_drop_index),
      .dcc_drop_data  (tb_if.dcc_drop_data),
      .ow_drop_strobe (tb_if.ow_drop_strobe),
      .ow_drop_index  (tb_if.ow_drop_index),
      .ow_drop_data   (tb_if.ow_drop_data),
      .dcc_add_req    (tb_if.dcc_add_req),
      .dcc_add_index  (tb_if.dcc_add_index),
      .dcc_add_data   (dut_dcc_add_data),
      .ow_add_req     (tb_if.ow_add_req),
      .ow_add_index   (tb_if.ow_add_index),
      .ow_add_data    (dut_ow_add_data),
      .aps_valid      (tb_if.aps_valid),
      .aps_k1         (tb_if.aps_k1),
      .aps_k2         (tb_if.aps_k2),
      .aps_fop        (tb_if.aps_fop),
      .prot_valid     (tb_if.prot_valid),
      .prot_layer     (tb_if.prot_layer),
      .prot_chan      (tb_if.prot_chan),
      .prot_sf        (tb_if.prot_sf),
      .prot_sd        (tb_if.prot_sd),
      .line_sf        (tb_if.line_sf),
      .line_sd        (tb_if.line_sd)
  );

  // ===========================================================================
  // Cover points
  // ===========================================================================

  fzo_tb_cov #(
      .STS_NUM(STS_NUM)
  ) u_cov (
      .clk          (tb_if.clk),
      .rst_n        (tb_if.rst_n),
      .pclk         (tb_if.pclk),
      .presetn      (tb_if.presetn),
      .psel         (tb_if.psel),
      .penable      (tb_if.penable),
      .line_rx_valid(tb_if.line_rx_valid),
      .sys_fp       (tb_if.sys_fp)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint unsigned cycle_budget = 2_000_000;

  initial begin
    void'($value$plusargs("cycles=%d", cycle_budget));
    wait (tb_if.cycle >= cycle_budget);
    $display("TEST FAILED: watchdog, %0d cycles used", tb_if.cycle);
    $fatal(1, "TEST FAILED: watchdog");
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  fzo_tb_env  env;
  fzo_tb_test test;

  initial begin
    string       name;
    int unsigned seed = 1;
    tb_if.cycle         = 0;
    tb_if.rst_n         = 0;
    tb_if.presetn       = 0;
    tb_if.line_rx_data  = '0;
    tb_if.line_rx_valid = 0;
    tb_if.line_rx_los   = 0;
    tb_if.sys_fp        = 0;
    tb_if.pm_1s         = 0;
    tb_if.add_data      = '0;
    tb_if.add_valid     = 0;
    tb_if.add_spe       = '0;
    tb_if.add_j1        = '0;
    tb_if.add_v1        = '0;
    tb_if.dcc_add_data  = 8'hFF;
    tb_if.ow_add_data   = 8'hFF;
    void'($value$plusargs("seed=%d", seed));
    // a fixed seed of the test list wins over the runner's seed
    void'($value$plusargs("test_seed=%d", seed));
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", name)) $fatal(1, "TEST FAILED: no +test given");
    env = new(tb_if, STS_NUM);
    env.apb.idle();
    test = make_test(name, env);
    if (test == null) test = fzo_tb_test_pkg::make_tx_test(name, env);
    if (test == null) $fatal(1, "TEST FAILED: unknown test %s", name);
    fork
      env.drive_line();
      env.drive_sys();
      env.monitor();
      env.drive_add();
    join_none
    test.run();
    env.finish();
    $display("FIGURE top_%s_cycles %0d", name, tb_if.cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
