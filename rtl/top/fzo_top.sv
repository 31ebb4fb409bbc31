// =============================================================================
// fzo_top.sv : Faizabad-OHP SONET/SDH overhead processor top level
// =============================================================================

module fzo_top #(
    parameter int unsigned STS_NUM = 192,
    parameter bit          LO_EN   = 1'b1,
    parameter bit          DCC_EN  = 1'b1
) (
    // core clock and reset
    input logic clk,
    input logic rst_n,

    // APB4 host
    input  logic                        pclk,
    input  logic                        presetn,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [fzo_pkg::PADDR_W-1:0] paddr,
    input  logic [                31:0] pwdata,
    input  logic [                 3:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic                        pready,
    output logic [                31:0] prdata,
    output logic                        pslverr,
    output logic                        irq,

    // line receive
    input logic [31:0] line_rx_data,
    input logic        line_rx_valid,
    input logic        line_rx_los,

    // line transmit
    output logic [31:0] line_tx_data,
    output logic        line_tx_valid,

    // system timing
    input logic sys_fp,
    input logic pm_1s,

    // drop telecom bus
    output logic [31:0] drop_data,
    output logic        drop_valid,
    output logic        drop_fs,
    output logic [ 3:0] drop_spe,
    output logic [ 3:0] drop_j1,
    output logic [ 3:0] drop_v1,

    // add telecom bus
    output logic        add_req,
    output logic        add_fs_req,
    input  logic [31:0] add_data,
    input  logic        add_valid,
    input  logic [ 3:0] add_spe,
    input  logic [ 3:0] add_j1,
    input  logic [ 3:0] add_v1,

    // DCC and order-wire drop
    output logic       dcc_drop_strobe,
    output logic [3:0] dcc_drop_index,
    output logic [7:0] dcc_drop_data,
    output logic       ow_drop_strobe,
    output logic [1:0] ow_drop_index,
    output logic [7:0] ow_drop_data,

    // DCC and order-wire add
    output logic       dcc_add_req,
    output logic [3:0] dcc_add_index,
    input  logic [7:0] dcc_add_data,
    output logic       ow_add_req,
    output logic [1:0] ow_add_index,
    input  logic [7:0] ow_add_data,

    // APS and protection
    output logic        aps_valid,
    output logic [ 7:0] aps_k1,
    output logic [ 7:0] aps_k2,
    output logic        aps_fop,
    output logic        prot_valid,
    output logic [ 2:0] prot_layer,
    output logic [12:0] prot_chan,
    output logic        prot_sf,
    output logic        prot_sd,
    output logic        line_sf,
    output logic        line_sd
);

  import fzo_pkg::*;

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic core_rst_n;

  fzo_rst_sync u_core_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(core_rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  fzo_cfg_glob_t                host_all_cfg_glob;
  fzo_tick_t                    host_all_tick;
  logic                         es_host_sys_frame;
  fzo_win_req_t  [UNIT_NUM-1:0] host_unit_win_req;
  fzo_win_rsp_t  [UNIT_NUM-1:0] unit_host_win_rsp;
  logic          [UNIT_NUM-1:0] unit_host_init_busy;
  logic          [UNIT_NUM-1:0] unit_host_irq;

  fzo_rx_word_t                 frm_soh_word;
  fzo_frm_sts_t                 frm_soh_sts;
  fzo_rx_word_t                 soh_hpi_word;
  fzo_rx_word_t                 hpi_lpi_word;
  fzo_rx_word_t                 lpi_hpm_word;
  fzo_rx_word_t                 hpm_lpm_word;
  fzo_rx_word_t                 lpm_es_word;

  fzo_clr_t                     hpi_all_clr;
  fzo_clr_t                     lpi_all_clr;

  fzo_event_t                   soh_dcpm_event;
  fzo_event_t    [LANE_NUM-1:0] hpm_dcpm_event;
  fzo_event_t    [LANE_NUM-1:0] lpm_dcpm_event;
  logic          [ STS_MAX-1:0] dcpm_es_ais;
  logic                         unit_es_core_busy;
  fzo_trib_t     [LANE_NUM-1:0] lpm_dcpm_ais_trib;
  logic          [LANE_NUM-1:0] dcpm_lpm_ais;
  logic          [ STS_MAX-1:0] dcpm_lpm_tu3_ais;
  logic          [  REIL_W-1:0] dcpm_tx_line_rei;
  logic                         dcpm_tx_line_rdi;
  logic                         tx_dcpm_line_take;
  logic          [  REIL_W-1:0] tx_dcpm_line_rei_max;
  fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_path_req;
  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_path_rsp;
  fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_trib_req;
  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_trib_rsp;
  fzo_aps_t                     tx_soh_aps;
  logic                         es_tx_req;
  logic                         es_tx_fs_req;
  fzo_prot_t                    dcpm_prot;
  fzo_aps_t                     soh_aps;
  fzo_oh_byte_t                 soh_dcc_drop;
  fzo_oh_byte_t                 soh_ow_drop;

  // ===========================================================================
  // Host
  // ===========================================================================

  fzo_host #(
      .STS_NUM(STS_NUM),
      .LO_EN  (LO_EN),
      .DCC_EN (DCC_EN)
  ) u_host (
      .pclk       (pclk),
      .presetn    (presetn),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .clk        (clk),
      .rst_n      (core_rst_n),
      .pm_1s_i    (pm_1s),
      .sys_frame_i(es_host_sys_frame),
      .cfg_glob_o (host_all_cfg_glob),
      .tick_o     (host_all_tick),
      .win_req_o  (host_unit_win_req),
      .win_rsp_i  (unit_host_win_rsp),
      .init_busy_i(unit_host_init_busy),
      .irq_i      (unit_host_irq),
      .irq_o      (irq)
  );

  assign unit_host_win_rsp[UNIT_GLOB]   = '0;
  assign unit_host_init_busy[UNIT_GLOB] = 1'b0;
  assign unit_host_irq[UNIT_GLOB]       = 1'b0;

  // ===========================================================================
  // Receive pipeline
  // ===========================================================================

  fzo_rx_frm #(
      .STS_NUM(STS_NUM)
  ) u_rx_frm (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .cfg_glob_i     (host_all_cfg_glob),
      .tick_i         (host_all_tick),
      .line_rx_data_i (line_rx_data),
      .line_rx_valid_i(line_rx_valid),
      .line_rx_los_i  (line_rx_los),
      .frm_soh_word_o (frm_soh_word),
      .frm_soh_sts_o  (frm_soh_sts),
      .win_req_i      (host_unit_win_req[UNIT_FRM]),
      .win_rsp_o      (unit_host_win_rsp[UNIT_FRM]),
      .init_busy_o    (unit_host_init_busy[UNIT_FRM]),
      .irq_o          (unit_host_irq[UNIT_FRM])
  );

  fzo_rx_soh #(
      .STS_NUM(STS_NUM)
  ) u_rx_soh (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg_glob_i      (host_all_cfg_glob),
      .tick_i          (host_all_tick),
      .frm_soh_word_i  (frm_soh_word),
      .frm_soh_sts_i   (frm_soh_sts),
      .tx_soh_aps_i    (tx_soh_aps),
      .soh_hpi_word_o  (soh_hpi_word),
      .soh_dcpm_event_o(soh_dcpm_event),
      .soh_aps_o       (soh_aps),
      .soh_dcc_drop_o  (soh_dcc_drop),
      .soh_ow_drop_o   (soh_ow_drop),
      .win_req_i       (host_unit_win_req[UNIT_SOH]),
      .win_rsp_o       (unit_host_win_rsp[UNIT_SOH]),
      .init_busy_o     (unit_host_init_busy[UNIT_SOH]),
      .irq_o           (unit_host_irq[UNIT_SOH])
  );

  fzo_rx_hpi #(
      .STS_NUM(STS_NUM)
  ) u_rx_hpi (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .cfg_glob_i    (host_all_cfg_glob),
      .tick_i        (host_all_tick),
      .frm_hpi_sts_i (frm_soh_sts),
      .soh_hpi_word_i(soh_hpi_word),
      .hpi_lpi_word_o(hpi_lpi_word),
      .hpi_all_clr_o (hpi_all_clr),
      .win_req_i     (host_unit_win_req[UNIT_HPI]),
      .win_rsp_o     (unit_host_win_rsp[UNIT_HPI]),
      .init_busy_o   (unit_host_init_busy[UNIT_HPI]),
      .irq_o         (unit_host_irq[UNIT_HPI])
  );

  if (LO_EN) begin : g_lpi
    fzo_rx_lpi #(
        .STS_NUM(STS_NUM)
    ) u_rx_lpi (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .cfg_glob_i    (host_all_cfg_glob),
        .tick_i        (host_all_tick),
        .hpi_lpi_word_i(hpi_lpi_word),
        .lpi_hpm_word_o(lpi_hpm_word),
        .lpi_all_clr_o (lpi_all_clr),
        .win_req_i     (host_unit_win_req[UNIT_LPI]),
        .win_rsp_o     (unit_host_win_rsp[UNIT_LPI]),
        .init_busy_o   (unit_host_init_busy[UNIT_LPI]),
        .irq_o         (unit_host_irq[UNIT_LPI])
    );
  end else begin : g_no_lpi
    assign lpi_hpm_word = hpi_lpi_word;
    assign lpi_all_clr = '0;
    assign unit_host_win_rsp[UNIT_LPI] = '{
            ack: host_unit_win_req[UNIT_LPI].req,
            err: 1'b1,
            rdata: '0
        };
    assign unit_host_init_busy[UNIT_LPI] = 1'b0;
    assign unit_host_irq[UNIT_LPI] = 1'b0;
  end

  fzo_rx_hpm #(
      .STS_NUM(STS_NUM)
  ) u_rx_hpm (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg_glob_i      (host_all_cfg_glob),
      .tick_i          (host_all_tick),
      .hpi_all_clr_i   (hpi_all_clr),
      .lpi_all_clr_i   (lpi_all_clr),
      .lpi_hpm_word_i  (lpi_hpm_word),
      .hpm_lpm_word_o  (hpm_lpm_word),
      .hpm_dcpm_event_o(hpm_dcpm_event),
      .win_req_i       (host_unit_win_req[UNIT_HPM]),
      .win_rsp_o       (unit_host_win_rsp[UNIT_HPM]),
      .init_busy_o     (unit_host_init_busy[UNIT_HPM]),
      .irq_o           (unit_host_irq[UNIT_HPM])
  );

  if (LO_EN) begin : g_lpm
    fzo_rx_lpm #(
        .STS_NUM(STS_NUM)
    ) u_rx_lpm (
        .clk                (clk),
        .rst_n              (core_rst_n),
        .cfg_glob_i         (host_all_cfg_glob),
        .tick_i             (host_all_tick),
        .hpi_all_clr_i      (hpi_all_clr),
        .lpi_all_clr_i      (lpi_all_clr),
        .hpm_lpm_word_i     (hpm_lpm_word),
        .lpm_es_word_o      (lpm_es_word),
        .lpm_dcpm_event_o   (lpm_dcpm_event),
        .lpm_dcpm_ais_trib_o(lpm_dcpm_ais_trib),
        .dcpm_lpm_ais_i     (dcpm_lpm_ais),
        .dcpm_lpm_tu3_ais_i (dcpm_lpm_tu3_ais),
        .win_req_i          (host_unit_win_req[UNIT_LPM]),
        .win_rsp_o          (unit_host_win_rsp[UNIT_LPM]),
        .init_busy_o        (unit_host_init_busy[UNIT_LPM]),
        .irq_o              (unit_host_irq[UNIT_LPM])
    );
  end else begin : g_no_lpm
    assign lpm_es_word = hpm_lpm_word;
    assign lpm_dcpm_event = '0;
    assign lpm_dcpm_ais_trib = '0;
    assign unit_host_win_rsp[UNIT_LPM] = '{
            ack: host_unit_win_req[UNIT_LPM].req,
            err: 1'b1,
            rdata: '0
        };
    assign unit_host_init_busy[UNIT_LPM] = 1'b0;
    assign unit_host_irq[UNIT_LPM] = 1'b0;

    logic unused_lo_ais;
    assign unused_lo_ais = ^{dcpm_lpm_ais, dcpm_lpm_tu3_ais};
  end

  // ===========================================================================
  // Elastic store and drop bus
  // ===========================================================================

  assign unit_es_core_busy = |unit_host_init_busy[UNIT_NUM-1:1];

  fzo_es #(
      .STS_NUM(STS_NUM)
  ) u_es (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .cfg_glob_i    (host_all_cfg_glob),
      .tick_i        (host_all_tick),
      .sys_fp_i      (sys_fp),
      .core_busy_i   (unit_es_core_busy),
      .es_sys_frame_o(es_host_sys_frame),
      .hpi_all_clr_i (hpi_all_clr),
      .lpm_es_word_i (lpm_es_word),
      .dcpm_es_ais_i (dcpm_es_ais),
      .drop_data_o   (drop_data),
      .drop_valid_o  (drop_valid),
      .drop_fs_o     (drop_fs),
      .drop_spe_o    (drop_spe),
      .drop_j1_o     (drop_j1),
      .drop_v1_o     (drop_v1),
      .add_req_o     (es_tx_req),
      .add_fs_req_o  (es_tx_fs_req),
      .win_req_i     (host_unit_win_req[UNIT_ES]),
      .win_rsp_o     (unit_host_win_rsp[UNIT_ES]),
      .init_busy_o   (unit_host_init_busy[UNIT_ES]),
      .irq_o         (unit_host_irq[UNIT_ES])
  );

  // ===========================================================================
  // Defect correlator and performance monitor
  // ===========================================================================

  fzo_dcpm #(
      .STS_NUM(STS_NUM)
  ) u_dcpm (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cfg_glob_i            (host_all_cfg_glob),
      .tick_i                (host_all_tick),
      .hpi_all_clr_i         (hpi_all_clr),
      .lpi_all_clr_i         (lpi_all_clr),
      .soh_dcpm_event_i      (soh_dcpm_event),
      .hpm_dcpm_event_i      (hpm_dcpm_event),
      .lpm_dcpm_event_i      (lpm_dcpm_event),
      .dcpm_es_ais_o         (dcpm_es_ais),
      .lpm_dcpm_ais_trib_i   (lpm_dcpm_ais_trib),
      .dcpm_lpm_ais_o        (dcpm_lpm_ais),
      .dcpm_lpm_tu3_ais_o    (dcpm_lpm_tu3_ais),
      .dcpm_tx_line_rei_o    (dcpm_tx_line_rei),
      .dcpm_tx_line_rdi_o    (dcpm_tx_line_rdi),
      .tx_dcpm_line_take_i   (tx_dcpm_line_take),
      .tx_dcpm_line_rei_max_i(tx_dcpm_line_rei_max),
      .tx_dcpm_path_req_i    (tx_dcpm_path_req),
      .dcpm_tx_path_rsp_o    (dcpm_tx_path_rsp),
      .tx_dcpm_trib_req_i    (tx_dcpm_trib_req),
      .dcpm_tx_trib_rsp_o    (dcpm_tx_trib_rsp),
      .dcpm_prot_o           (dcpm_prot),
      .dcpm_line_sf_o        (line_sf),
      .dcpm_line_sd_o        (line_sd),
      .win_req_i             (host_unit_win_req[UNIT_DCPM]),
      .win_rsp_o             (unit_host_win_rsp[UNIT_DCPM]),
      .init_busy_o           (unit_host_init_busy[UNIT_DCPM]),
      .irq_o                 (unit_host_irq[UNIT_DCPM])
  );

  assign prot_valid      = dcpm_prot.valid;
  assign prot_layer      = dcpm_prot.layer;
  assign prot_chan       = dcpm_prot.chan;
  assign prot_sf         = dcpm_prot.sf;
  assign prot_sd         = dcpm_prot.sd;

  // ===========================================================================
  // Overhead byte ports
  // ===========================================================================

  assign aps_valid       = soh_aps.valid;
  assign aps_k1          = soh_aps.k1;
  assign aps_k2          = soh_aps.k2;
  assign aps_fop         = soh_aps.fop;

  assign dcc_drop_strobe = DCC_EN && soh_dcc_drop.strobe;
  assign dcc_drop_index  = soh_dcc_drop.index;
  assign dcc_drop_data   = soh_dcc_drop.data;
  assign ow_drop_strobe  = DCC_EN && soh_ow_drop.strobe;
  assign ow_drop_index   = soh_ow_drop.index[1:0];
  assign ow_drop_data    = soh_ow_drop.data;

  // ===========================================================================
  // Transmit direction
  // ===========================================================================

  assign add_req         = es_tx_req;
  assign add_fs_req      = es_tx_fs_req;

  fzo_tx #(
      .STS_NUM(STS_NUM),
      .LO_EN  (LO_EN),
      .DCC_EN (DCC_EN)
  ) u_tx (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cfg_glob_i            (host_all_cfg_glob),
      .tick_i                (host_all_tick),
      .es_tx_req_i           (es_tx_req),
      .es_tx_fs_req_i        (es_tx_fs_req),
      .add_data_i            (add_data),
      .add_valid_i           (add_valid),
      .add_spe_i             (add_spe),
      .add_j1_i              (add_j1),
      .add_v1_i              (add_v1),
      .dcpm_tx_line_rei_i    (dcpm_tx_line_rei),
      .dcpm_tx_line_rdi_i    (dcpm_tx_line_rdi),
      .tx_dcpm_line_take_o   (tx_dcpm_line_take),
      .tx_dcpm_line_rei_max_o(tx_dcpm_line_rei_max),
      .tx_dcpm_path_req_o    (tx_dcpm_path_req),
      .dcpm_tx_path_rsp_i    (dcpm_tx_path_rsp),
      .tx_dcpm_trib_req_o    (tx_dcpm_trib_req),
      .dcpm_tx_trib_rsp_i    (dcpm_tx_trib_rsp),
      .tx_soh_aps_o          (tx_soh_aps),
      .line_tx_data_o        (line_tx_data),
      .line_tx_valid_o       (line_tx_valid),
      .dcc_add_req_o         (dcc_add_req),
      .dcc_add_index_o       (dcc_add_index),
      .dcc_add_data_i        (dcc_add_data),
      .ow_add_req_o          (ow_add_req),
      .ow_add_index_o        (ow_add_index),
      .ow_add_data_i         (ow_add_data),
      .win_req_i             (host_unit_win_req[UNIT_TX]),
      .win_rsp_o             (unit_host_win_rsp[UNIT_TX]),
      .init_busy_o           (unit_host_init_busy[UNIT_TX]),
      .irq_o                 (unit_host_irq[UNIT_TX])
  );

endmodule
