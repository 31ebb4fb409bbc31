// =============================================================================
// fzo_dcpm.sv : defect correlator and performance monitor
// =============================================================================

module fzo_dcpm
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic                   clk,
    input logic                   rst_n,
    input fzo_pkg::fzo_cfg_glob_t cfg_glob_i,
    input fzo_pkg::fzo_tick_t     tick_i,

    input fzo_pkg::fzo_clr_t                           hpi_all_clr_i,
    input fzo_pkg::fzo_clr_t                           lpi_all_clr_i,
    input fzo_pkg::fzo_event_t                         soh_dcpm_event_i,
    input fzo_pkg::fzo_event_t [fzo_pkg::LANE_NUM-1:0] hpm_dcpm_event_i,
    input fzo_pkg::fzo_event_t [fzo_pkg::LANE_NUM-1:0] lpm_dcpm_event_i,

    output logic [fzo_pkg::STS_MAX-1:0] dcpm_es_ais_o,

    // low-order AIS actions, read by the low-order path monitor
    input  fzo_pkg::fzo_trib_t [fzo_pkg::LANE_NUM-1:0] lpm_dcpm_ais_trib_i,
    output logic               [fzo_pkg::LANE_NUM-1:0] dcpm_lpm_ais_o,
    output logic               [ fzo_pkg::STS_MAX-1:0] dcpm_lpm_tu3_ais_o,

    // back-reporting to the transmit generators
    output logic                   [  fzo_pkg::REIL_W-1:0] dcpm_tx_line_rei_o,
    output logic                                           dcpm_tx_line_rdi_o,
    input  logic                                           tx_dcpm_line_take_i,
    input  logic                   [  fzo_pkg::REIL_W-1:0] tx_dcpm_line_rei_max_i,
    input  fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] tx_dcpm_path_req_i,
    output fzo_pkg::fzo_back_rsp_t [fzo_pkg::LANE_NUM-1:0] dcpm_tx_path_rsp_o,
    input  fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] tx_dcpm_trib_req_i,
    output fzo_pkg::fzo_back_rsp_t [fzo_pkg::LANE_NUM-1:0] dcpm_tx_trib_rsp_o,

    output fzo_pkg::fzo_prot_t dcpm_prot_o,
    output logic               dcpm_line_sf_o,
    output logic               dcpm_line_sd_o,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  init_busy_o,
    output logic                  irq_o
);

  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned LEAF_NUM = (PATH_NUM + 31) / 32;
  localparam int unsigned ENTRY_W = $clog2(PATH_NUM / LANE_NUM);
  localparam int unsigned IDX_W = $clog2(PATH_NUM);
  localparam int unsigned STAT_W = 18;
  localparam int unsigned PM_W = 16;
  localparam int unsigned BER_W = 8;
  localparam int unsigned DEG_W = 20;

  logic sdh;
  logic swap_q;

  assign sdh = cfg_glob_i.sdh;

  // The counters swap one cycle after the tick, together with the records
  // that were on the input in the tick cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= tick_i.sec;
    end
  end

  // The other global bits have no use here
  logic unused_inputs;
  assign unused_inputs = ^{cfg_glob_i.sec_ext, cfg_glob_i.lo_en, cfg_glob_i.dcc_en};

  // ===========================================================================
  // Host window
  // ===========================================================================

  logic      [  STAT_W-1:0]           mask_rs;
  logic      [  STAT_W-1:0]           mask_ms;
  logic      [  STAT_W-1:0]           mask_hp;
  logic      [  STAT_W-1:0]           mask_lp;
  logic      [   BER_W-1:0]           ber_ms;
  logic      [   BER_W-1:0]           ber_hp;
  logic      [   BER_W-1:0]           ber_lp;
  logic      [   DEG_W-1:0]           deg_ms;
  logic      [   DEG_W-1:0]           deg_hp;
  logic      [   DEG_W-1:0]           deg_lp;
  logic      [        31:0]           summary_q;
  logic      [  STAT_W-1:0]           rs_status;
  logic      [  STAT_W-1:0]           ms_status;
  logic      [  STAT_W-1:0]           rs_change;
  logic      [  STAT_W-1:0]           ms_change;
  logic                               line_ais;
  logic      [LEAF_NUM-1:0][    31:0] path_leaf;
  logic                               trib_next_valid;
  fzo_trib_t                          trib_next;
  logic                               host_rs_clear;
  logic                               host_ms_clear;
  logic                               host_path_clear;
  logic      [  STAT_W-1:0]           host_clear_mask;
  logic                               host_table_rd;
  logic      [   IDX_W-1:0]           table_idx;
  logic      [        31:0]           path_status;
  logic      [  STAT_W-1:0]           path_change;
  logic                               host_path_pm_rd;
  logic      [   IDX_W-1:0]           pm_idx;
  logic      [         3:0][PM_W-1:0] path_count;
  logic      [         1:0]           path_ds;
  logic                               host_line_pm_rd;
  logic                               host_line_idx;
  logic      [         1:0][PM_W-1:0] line_count;
  logic      [         2:0]           line_ds;
  logic                               host_trib_take;
  fzo_trib_t                          host_trib;
  logic                               host_trib_pm_rd;
  logic      [         3:0][PM_W-1:0] trib_count;
  logic      [         1:0]           trib_ds;
  logic                               host_trib_op;
  logic                               host_trib_write;
  logic                               host_trib_change;
  fzo_trib_t                          host_trib_op_trib;
  logic                               trib_done;
  fzo_data_t                          trib_rdata;

  fzo_dcpm_win #(
      .STS_NUM(STS_NUM)
  ) u_win (
      .clk                (clk),
      .rst_n              (rst_n),
      .win_req_i          (win_req_i),
      .win_rsp_o          (win_rsp_o),
      .mask_rs_o          (mask_rs),
      .mask_ms_o          (mask_ms),
      .mask_hp_o          (mask_hp),
      .mask_lp_o          (mask_lp),
      .ber_ms_o           (ber_ms),
      .ber_hp_o           (ber_hp),
      .ber_lp_o           (ber_lp),
      .deg_ms_o           (deg_ms),
      .deg_hp_o           (deg_hp),
      .deg_lp_o           (deg_lp),
      .summary_i          (summary_q),
      .rs_status_i        (rs_status),
      .ms_status_i        (ms_status),
      .rs_change_i        (rs_change),
      .ms_change_i        (ms_change),
      .line_ais_i         (line_ais),
      .path_leaf_i        (path_leaf),
      .trib_next_valid_i  (trib_next_valid),
      .trib_next_i        (trib_next),
      .host_rs_clear_o    (host_rs_clear),
      .host_ms_clear_o    (host_ms_clear),
      .host_path_clear_o  (host_path_clear),
      .host_clear_mask_o  (host_clear_mask),
      .host_table_rd_o    (host_table_rd),
      .host_table_idx_o   (table_idx),
      .path_status_i      (path_status),
      .path_change_i      (path_change),
      .host_path_pm_rd_o  (host_path_pm_rd),
      .host_pm_idx_o      (pm_idx),
      .path_count_i       (path_count),
      .path_ds_i          (path_ds),
      .host_line_pm_rd_o  (host_line_pm_rd),
      .host_line_idx_o    (host_line_idx),
      .line_count_i       (line_count),
      .line_ds_i          (line_ds),
      .host_trib_take_o   (host_trib_take),
      .host_trib_o        (host_trib),
      .host_trib_pm_rd_o  (host_trib_pm_rd),
      .trib_count_i       (trib_count),
      .trib_ds_i          (trib_ds),
      .host_trib_op_o     (host_trib_op),
      .host_trib_write_o  (host_trib_write),
      .host_trib_change_o (host_trib_change),
      .host_trib_op_trib_o(host_trib_op_trib),
      .trib_done_i        (trib_done),
      .trib_rdata_i       (trib_rdata)
  );

  // ===========================================================================
  // Section and line
  // ===========================================================================

  logic                 line_live;
  logic                 ms_exc;
  logic                 ms_deg;
  logic                 rs_sf;
  logic                 rs_sd;
  logic                 ms_sf;
  logic                 ms_sd;
  logic                 line_inc_valid;
  logic                 line_inc_entry;
  logic [1:0][PM_W-1:0] line_inc_amount;
  logic [2:0]           line_ds_amount;

  fzo_dcpm_line u_line (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sdh_i                (sdh),
      .soh_dcpm_event_i     (soh_dcpm_event_i),
      .ms_exc_i             (ms_exc),
      .ms_deg_i             (ms_deg),
      .host_rs_clear_i      (host_rs_clear),
      .host_ms_clear_i      (host_ms_clear),
      .host_clear_mask_i    (host_clear_mask),
      .line_host_rs_status_o(rs_status),
      .line_host_ms_status_o(ms_status),
      .line_host_rs_change_o(rs_change),
      .line_host_ms_change_o(ms_change),
      .line_live_o          (line_live),
      .line_ais_o           (line_ais),
      .rs_sf_o              (rs_sf),
      .rs_sd_o              (rs_sd),
      .ms_sf_o              (ms_sf),
      .ms_sd_o              (ms_sd),
      .pm_inc_valid_o       (line_inc_valid),
      .pm_inc_entry_o       (line_inc_entry),
      .pm_inc_amount_o      (line_inc_amount),
      .ds_inc_amount_o      (line_ds_amount)
  );

  assign dcpm_line_sf_o = ms_sf;
  assign dcpm_line_sd_o = ms_sd;

  // ===========================================================================
  // Paths
  // ===========================================================================

  logic [PATH_NUM-1:0]                        path_sf;
  logic [PATH_NUM-1:0]                        path_exc;
  logic [PATH_NUM-1:0]                        path_deg;
  logic [LANE_NUM-1:0]                        second_valid;
  logic [LANE_NUM-1:0][  IDX_W-1:0]           second_chan;
  logic [LANE_NUM-1:0][   PM_W-1:0]           second_count;
  logic [PATH_NUM-1:0]                        path_sd;
  logic [PATH_NUM-1:0]                        path_clear;
  logic [PATH_NUM-1:0]                        path_ais;
  logic [PATH_NUM-1:0][        1:0]           path_class;
  logic [LANE_NUM-1:0]                        path_inc_valid;
  logic [LANE_NUM-1:0][ENTRY_W-1:0]           path_inc_entry;
  logic [LANE_NUM-1:0][        3:0][PM_W-1:0] path_inc_amount;
  logic [LANE_NUM-1:0][  CNT_W-1:0]           path_inc_bip;
  logic [LANE_NUM-1:0]                        ds_inc_valid;
  logic [LANE_NUM-1:0][ENTRY_W-1:0]           ds_inc_entry;
  logic [LANE_NUM-1:0][        1:0]           ds_inc_amount;

  fzo_dcpm_path #(
      .STS_NUM(STS_NUM)
  ) u_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .sdh_i             (sdh),
      .sys_frame_i       (tick_i.sys_frame),
      .hpm_dcpm_event_i  (hpm_dcpm_event_i),
      .hpi_all_clr_i     (hpi_all_clr_i),
      .lpi_all_clr_i     (lpi_all_clr_i),
      .line_live_i       (line_live),
      .line_ais_i        (line_ais),
      .exc_i             (path_exc),
      .deg_i             (path_deg),
      .host_rd_en_i      (host_table_rd),
      .host_idx_i        (table_idx),
      .host_clear_i      (host_path_clear),
      .host_clear_mask_i (host_clear_mask),
      .host_mask_i       (mask_hp),
      .path_host_status_o(path_status),
      .path_host_change_o(path_change),
      .path_es_ais_o     (dcpm_es_ais_o),
      .path_sf_o         (path_sf),
      .path_sd_o         (path_sd),
      .path_clear_o      (path_clear),
      .path_ais_o        (path_ais),
      .path_class_o      (path_class),
      .path_leaf_o       (path_leaf),
      .pm_inc_valid_o    (path_inc_valid),
      .pm_inc_entry_o    (path_inc_entry),
      .pm_inc_amount_o   (path_inc_amount),
      .ber_inc_amount_o  (path_inc_bip),
      .ds_inc_valid_o    (ds_inc_valid),
      .ds_inc_entry_o    (ds_inc_entry),
      .ds_inc_amount_o   (ds_inc_amount)
  );

  // ===========================================================================
  // Low-order actions and back-reporting
  // ===========================================================================

  logic [ STS_NUM-1:0]      trib_tu3_ais;
  logic [ STS_NUM-1:0]      trib_tu3_server;
  logic [PATH_NUM-1:0][1:0] back_class;

  always_comb begin
    dcpm_lpm_tu3_ais_o              = '0;
    dcpm_lpm_tu3_ais_o[STS_NUM-1:0] = path_ais[STS_NUM-1:0] | trib_tu3_ais;
  end

  // A TU-3 pointer defect is a server defect of the VC-3 in its slot's path
  localparam logic [1:0] CLASS_SERVER = 2'd2;

  always_comb begin
    back_class = path_class;
    for (int unsigned p = 0; p < STS_NUM; p++) begin
      if (trib_tu3_server[p]) begin
        back_class[p] = CLASS_SERVER;
      end
    end
  end

  logic unused_group_ais;
  assign unused_group_ais = ^path_ais[PATH_NUM-1:STS_NUM];

  fzo_dcpm_back #(
      .STS_NUM(STS_NUM)
  ) u_back (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sdh_i                 (sdh),
      .soh_dcpm_event_i      (soh_dcpm_event_i),
      .hpm_dcpm_event_i      (hpm_dcpm_event_i),
      .path_clear_i          (path_clear),
      .path_class_i          (back_class),
      .line_ais_i            (line_ais),
      .dcpm_tx_line_rei_o    (dcpm_tx_line_rei_o),
      .dcpm_tx_line_rdi_o    (dcpm_tx_line_rdi_o),
      .tx_dcpm_line_take_i   (tx_dcpm_line_take_i),
      .tx_dcpm_line_rei_max_i(tx_dcpm_line_rei_max_i),
      .tx_dcpm_path_req_i    (tx_dcpm_path_req_i),
      .dcpm_tx_path_rsp_o    (dcpm_tx_path_rsp_o)
  );

  logic      trib_init;
  logic      path_init;
  logic      path_prot_busy;
  fzo_prot_t trib_event;

  fzo_dcpm_trib #(
      .STS_NUM(STS_NUM)
  ) u_trib (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sdh_i               (sdh),
      .swap_i              (swap_q),
      .host_take_i         (host_trib_take),
      .host_trib_i         (host_trib),
      .host_rd_i           (host_trib_pm_rd),
      .trib_host_count_o   (trib_count),
      .trib_host_ds_o      (trib_ds),
      .init_busy_o         (trib_init),
      .tu3_ais_o           (trib_tu3_ais),
      .tu3_server_o        (trib_tu3_server),
      .sys_frame_i         (tick_i.sys_frame),
      .line_live_i         (line_live),
      .ber_lp_i            (ber_lp),
      .deg_lp_i            (deg_lp),
      .mask_lp_i           (mask_lp),
      .host_op_i           (host_trib_op),
      .host_op_write_i     (host_trib_write),
      .host_op_change_i    (host_trib_change),
      .host_op_trib_i      (host_trib_op_trib),
      .host_op_clear_mask_i(host_clear_mask),
      .host_op_done_o      (trib_done),
      .host_op_rdata_o     (trib_rdata),
      .path_busy_i         (path_prot_busy),
      .trib_event_o        (trib_event),
      .trib_next_valid_o   (trib_next_valid),
      .trib_next_o         (trib_next),
      .lpm_dcpm_event_i    (lpm_dcpm_event_i),
      .hpi_all_clr_i       (hpi_all_clr_i),
      .lpi_all_clr_i       (lpi_all_clr_i),
      .lpm_dcpm_ais_trib_i (lpm_dcpm_ais_trib_i),
      .dcpm_lpm_ais_o      (dcpm_lpm_ais_o),
      .tx_dcpm_trib_req_i  (tx_dcpm_trib_req_i),
      .dcpm_tx_trib_rsp_o  (dcpm_tx_trib_rsp_o)
  );

  // ===========================================================================
  // Protection events
  // ===========================================================================

  fzo_dcpm_prot #(
      .STS_NUM(STS_NUM)
  ) u_prot (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_sf_i     (rs_sf),
      .rs_sd_i     (rs_sd),
      .ms_sf_i     (ms_sf),
      .ms_sd_i     (ms_sd),
      .path_sf_i   (path_sf),
      .path_sd_i   (path_sd),
      .trib_event_i(trib_event),
      .path_busy_o (path_prot_busy),
      .dcpm_prot_o (dcpm_prot_o)
  );

  // ===========================================================================
  // One-second counts
  // ===========================================================================

  fzo_dcpm_pm #(
      .STS_NUM(STS_NUM)
  ) u_pm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .swap_i              (swap_q),
      .path_inc_valid_i    (path_inc_valid),
      .path_inc_entry_i    (path_inc_entry),
      .path_inc_amount_i   (path_inc_amount),
      .ds_inc_valid_i      (ds_inc_valid),
      .ds_inc_entry_i      (ds_inc_entry),
      .ds_inc_amount_i     (ds_inc_amount),
      .line_inc_valid_i    (line_inc_valid),
      .line_inc_entry_i    (line_inc_entry),
      .line_inc_amount_i   (line_inc_amount),
      .line_ds_amount_i    (line_ds_amount),
      .host_path_rd_i      (host_path_pm_rd),
      .host_path_idx_i     (pm_idx),
      .pm_host_path_count_o(path_count),
      .pm_host_path_ds_o   (path_ds),
      .host_line_rd_i      (host_line_pm_rd),
      .host_line_idx_i     (host_line_idx),
      .pm_host_line_count_o(line_count),
      .pm_host_line_ds_o   (line_ds),
      .second_valid_o      (second_valid),
      .second_chan_o       (second_chan),
      .second_count_o      (second_count),
      .init_busy_o         (path_init)
  );

  assign init_busy_o = path_init || trib_init;

  // ===========================================================================
  // Degradation
  // ===========================================================================

  // SONET window detectors see every near-end count, SDH dDEG the seconds
  logic [LANE_NUM-1:0][IDX_W-1:0] path_inc_chan;
  logic [PATH_NUM-1:0]            path_ber_exc;
  logic [PATH_NUM-1:0]            path_ber_deg;
  logic [PATH_NUM-1:0]            path_sdh_deg;
  logic                           ms_inc;
  logic                           ms_ber_exc;
  logic                           ms_ber_deg;
  logic                           ms_sdh_deg;
  logic [      PM_W:0]            ms_second_sum;
  logic [    PM_W-1:0]            ms_second_q;
  logic                           ms_result_q;
  logic [    PM_W-1:0]            ms_result_count_q;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane_inc
    assign path_inc_chan[l] = {path_inc_entry[l], LANE_W'(l)};
  end

  fzo_dcpm_ber #(
      .STS_NUM (STS_NUM),
      .CHAN_NUM(PATH_NUM),
      .PORT_NUM(LANE_NUM),
      .LINE    (1'b0)
  ) u_path_ber (
      .clk         (clk),
      .rst_n       (rst_n),
      .sys_frame_i (tick_i.sys_frame),
      .exc_x_i     (ber_hp[3:0]),
      .deg_x_i     (ber_hp[7:4]),
      .inc_valid_i (path_inc_valid),
      .inc_chan_i  (path_inc_chan),
      .inc_amount_i(path_inc_bip),
      .clear_i     (path_clear),
      .exc_o       (path_ber_exc),
      .deg_o       (path_ber_deg)
  );

  fzo_dcpm_degm #(
      .CHAN_NUM(PATH_NUM),
      .PORT_NUM(LANE_NUM),
      .PM_W    (PM_W)
  ) u_path_degm (
      .clk           (clk),
      .rst_n         (rst_n),
      .degthr_i      (deg_hp[PM_W-1:0]),
      .degm_i        (deg_hp[DEG_W-1:PM_W]),
      .second_valid_i(second_valid),
      .second_chan_i (second_chan),
      .second_count_i(second_count),
      .clear_i       (path_clear),
      .deg_o         (path_sdh_deg)
  );

  assign ms_inc = line_inc_valid && line_inc_entry;

  fzo_dcpm_ber #(
      .STS_NUM (STS_NUM),
      .CHAN_NUM(1),
      .PORT_NUM(1),
      .LINE    (1'b1)
  ) u_ms_ber (
      .clk         (clk),
      .rst_n       (rst_n),
      .sys_frame_i (tick_i.sys_frame),
      .exc_x_i     (ber_ms[3:0]),
      .deg_x_i     (ber_ms[7:4]),
      .inc_valid_i (ms_inc),
      .inc_chan_i  (1'b0),
      .inc_amount_i(line_inc_amount[0][CNT_W-1:0]),
      .clear_i     (1'b0),
      .exc_o       (ms_ber_exc),
      .deg_o       (ms_ber_deg)
  );

  // The MS channel keeps its own second count, with the swap-cycle record
  // still in the ending second as in the banks.
  assign ms_second_sum = {1'b0, ms_second_q} + {1'b0, (ms_inc ? line_inc_amount[0] : '0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_second_q       <= '0;
      ms_result_q       <= 1'b0;
      ms_result_count_q <= '0;
    end else begin
      ms_second_q       <= swap_q ? '0 : (ms_second_sum[PM_W] ? '1 : ms_second_sum[PM_W-1:0]);
      ms_result_q       <= swap_q;
      ms_result_count_q <= ms_second_sum[PM_W] ? '1 : ms_second_sum[PM_W-1:0];
    end
  end

  fzo_dcpm_degm #(
      .CHAN_NUM(1),
      .PORT_NUM(1),
      .PM_W    (PM_W)
  ) u_ms_degm (
      .clk           (clk),
      .rst_n         (rst_n),
      .degthr_i      (deg_ms[PM_W-1:0]),
      .degm_i        (deg_ms[DEG_W-1:PM_W]),
      .second_valid_i(ms_result_q),
      .second_chan_i (1'b0),
      .second_count_i(ms_result_count_q),
      .clear_i       (1'b0),
      .deg_o         (ms_sdh_deg)
  );

  // SONET rules use the window detectors and SDH rules the second counts
  assign path_exc = sdh ? '0 : path_ber_exc;
  assign path_deg = sdh ? path_sdh_deg : path_ber_deg;
  assign ms_exc   = !sdh && ms_ber_exc;
  assign ms_deg   = sdh ? ms_sdh_deg : ms_ber_deg;

  // ===========================================================================
  // Interrupt summary
  // ===========================================================================

  logic        rs_leaf_q;
  logic        ms_leaf_q;
  logic [31:0] summary_d;

  always_comb begin
    summary_d    = '0;
    summary_d[0] = rs_leaf_q;
    summary_d[1] = ms_leaf_q;
    summary_d[2] = trib_next_valid;
    for (int unsigned g = 0; g < LEAF_NUM; g++) begin
      summary_d[8+g] = |path_leaf[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_leaf_q <= 1'b0;
      ms_leaf_q <= 1'b0;
      summary_q <= '0;
      irq_o     <= 1'b0;
    end else begin
      rs_leaf_q <= |(rs_change & mask_rs);
      ms_leaf_q <= |(ms_change & mask_ms);
      summary_q <= summary_d;
      irq_o     <= |summary_q;
    end
  end

endmodule
