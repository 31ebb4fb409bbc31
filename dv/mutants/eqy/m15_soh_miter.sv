// =============================================================================
// m15_soh_miter.sv : section monitor against mutant 15 from reset
// =============================================================================

module m15_soh_miter #(
    parameter int unsigned STS_NUM = 48
) (
    input logic                   clk,
    input logic                   rst_n,
    input fzo_pkg::fzo_cfg_glob_t cfg_glob,
    input fzo_pkg::fzo_tick_t     tick,
    input fzo_pkg::fzo_rx_word_t  frm_word,
    input fzo_pkg::fzo_frm_sts_t  frm_sts,
    input fzo_pkg::fzo_aps_t      tx_aps,
    input fzo_pkg::fzo_win_req_t  win_req
);

  import fzo_pkg::*;

  // Reset forced in the first cycle
  logic started_q = 1'b0;
  logic rst_n_eff;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n_eff = rst_n && started_q;

  // Original and mutant
  typedef struct packed {
    fzo_rx_word_t  hpi_word;
    fzo_event_t    dcpm_event;
    fzo_aps_t      aps;
    fzo_oh_byte_t  dcc_drop;
    fzo_oh_byte_t  ow_drop;
    fzo_win_rsp_t  win_rsp;
    logic          init_busy;
    logic          irq;
  } soh_out_t;

  soh_out_t gold;
  soh_out_t gate;

  fzo_rx_soh #(
      .STS_NUM(STS_NUM)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n_eff),
      .cfg_glob_i      (cfg_glob),
      .tick_i          (tick),
      .frm_soh_word_i  (frm_word),
      .frm_soh_sts_i   (frm_sts),
      .tx_soh_aps_i    (tx_aps),
      .soh_hpi_word_o  (gold.hpi_word),
      .soh_dcpm_event_o(gold.dcpm_event),
      .soh_aps_o       (gold.aps),
      .soh_dcc_drop_o  (gold.dcc_drop),
      .soh_ow_drop_o   (gold.ow_drop),
      .win_req_i       (win_req),
      .win_rsp_o       (gold.win_rsp),
      .init_busy_o     (gold.init_busy),
      .irq_o           (gold.irq)
  );

  fzo_rx_soh_m15 #(
      .STS_NUM(STS_NUM)
  ) u_gate (
      .clk             (clk),
      .rst_n           (rst_n_eff),
      .cfg_glob_i      (cfg_glob),
      .tick_i          (tick),
      .frm_soh_word_i  (frm_word),
      .frm_soh_sts_i   (frm_sts),
      .tx_soh_aps_i    (tx_aps),
      .soh_hpi_word_o  (gate.hpi_word),
      .soh_dcpm_event_o(gate.dcpm_event),
      .soh_aps_o       (gate.aps),
      .soh_dcc_drop_o  (gate.dcc_drop),
      .soh_ow_drop_o   (gate.ow_drop),
      .win_req_i       (win_req),
      .win_rsp_o       (gate.win_rsp),
      .init_busy_o     (gate.init_busy),
      .irq_o           (gate.irq)
  );

  // Same outputs in every cycle
  always_comb begin
    assert (gold == gate);
  end

endmodule
