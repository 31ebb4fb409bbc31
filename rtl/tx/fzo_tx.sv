// =============================================================================
// fzo_tx.sv : transmit overhead generator
// =============================================================================

module fzo_tx
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192,
    parameter bit          LO_EN   = 1'b1,
    parameter bit          DCC_EN  = 1'b1
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,

    // add bus, requests made by the system timing
    input logic            es_tx_req_i,
    input logic            es_tx_fs_req_i,
    input fzo_data_t       add_data_i,
    input logic            add_valid_i,
    input logic      [3:0] add_spe_i,
    input logic      [3:0] add_j1_i,
    input logic      [3:0] add_v1_i,

    // back-reporting
    input  logic          [  REIL_W-1:0] dcpm_tx_line_rei_i,
    input  logic                         dcpm_tx_line_rdi_i,
    output logic                         tx_dcpm_line_take_o,
    output logic          [  REIL_W-1:0] tx_dcpm_line_rei_max_o,
    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_path_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_path_rsp_i,
    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_trib_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_trib_rsp_i,

    // transmitted K bytes, for the receive failure-of-protocol check
    output fzo_aps_t tx_soh_aps_o,

    // line
    output fzo_data_t line_tx_data_o,
    output logic      line_tx_valid_o,

    // DCC and order-wire add
    output logic            dcc_add_req_o,
    output logic      [3:0] dcc_add_index_o,
    input  fzo_byte_t       dcc_add_data_i,
    output logic            ow_add_req_o,
    output logic      [1:0] ow_add_index_o,
    input  fzo_byte_t       ow_add_data_i,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);

  localparam int unsigned HPI_LAT = 5;
  localparam int unsigned LPI_LAT = 6;
  localparam int unsigned SUB_NUM = 6;
  localparam int unsigned SEL_W = 3;
  localparam int unsigned SUB_HPTR = 0;
  localparam int unsigned SUB_HPI = 1;
  localparam int unsigned SUB_LPI = 2;
  localparam int unsigned SUB_HPOH = 3;
  localparam int unsigned SUB_TOH = 4;
  localparam int unsigned SUB_LOG = 5;
  localparam logic [WIN_AW-1:0] LPI_SLOT_BASE = 18'h0_0100;

  typedef fzo_tx_mark_t [LANE_NUM-1:0] tx_marks_t;

  function automatic fzo_tx_word_t tx_view(fzo_rx_word_t rx, tx_marks_t tx);
    fzo_tx_word_t word;
    word.valid    = rx.valid;
    word.fs       = rx.fs;
    word.row      = rx.row;
    word.col      = rx.col;
    word.word_idx = rx.word_idx;
    word.data     = rx.data;
    word.mark     = rx.mark;
    word.tx       = tx;
    return word;
  endfunction

  // ===========================================================================
  // Host window split
  // ===========================================================================

  fzo_win_req_t [SUB_NUM-1:0] sub_req;
  fzo_win_rsp_t [SUB_NUM-1:0] sub_rsp;

  fzo_win_mux #(
      .SUB_NUM(SUB_NUM),
      .SEL_W  (SEL_W)
  ) u_win_mux (
      .win_req_i(win_req_i),
      .win_rsp_o(win_rsp_o),
      .sub_req_o(sub_req),
      .sub_rsp_i(sub_rsp)
  );

  // ===========================================================================
  // Add front
  // ===========================================================================

  fzo_tx_word_t add_hpi_word;
  logic         add_miss;
  logic         add_extra;
  logic         add_sync;

  fzo_tx_add #(
      .STS_NUM(STS_NUM)
  ) u_add (
      .clk           (clk),
      .rst_n         (rst_n),
      .es_tx_req_i   (es_tx_req_i),
      .es_tx_fs_req_i(es_tx_fs_req_i),
      .add_data_i    (add_data_i),
      .add_valid_i   (add_valid_i),
      .add_spe_i     (add_spe_i),
      .add_j1_i      (add_j1_i),
      .add_v1_i      (add_v1_i),
      .add_hpi_word_o(add_hpi_word),
      .add_miss_o    (add_miss),
      .add_extra_o   (add_extra),
      .add_sync_o    (add_sync)
  );

  // ===========================================================================
  // High-order interpreter on the add stream
  // ===========================================================================

  fzo_rx_word_t add_rx_word;
  fzo_rx_word_t hpi_rx_word;
  fzo_clr_t     hpi_clr;
  tx_marks_t    hpi_tx_q      [HPI_LAT];
  fzo_tx_word_t hpi_h4_word;
  logic         hpi_init_busy;
  logic         hpi_irq;

  assign add_rx_word = '{
          valid: add_hpi_word.valid,
          fs: add_hpi_word.fs,
          row: add_hpi_word.row,
          col: add_hpi_word.col,
          word_idx: add_hpi_word.word_idx,
          data: add_hpi_word.data,
          mark: add_hpi_word.mark
      };

  // Loss of signal and frame do not exist on the add bus
  fzo_rx_hpi #(
      .STS_NUM(STS_NUM)
  ) u_hpi (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_glob_i    (cfg_glob_i),
      .tick_i        (tick_i),
      .frm_hpi_sts_i ('0),
      .soh_hpi_word_i(add_rx_word),
      .hpi_lpi_word_o(hpi_rx_word),
      .hpi_all_clr_o (hpi_clr),
      .win_req_i     (sub_req[SUB_HPI]),
      .win_rsp_o     (sub_rsp[SUB_HPI]),
      .init_busy_o   (hpi_init_busy),
      .irq_o         (hpi_irq)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HPI_LAT; i++) begin
        hpi_tx_q[i] <= '0;
      end
    end else begin
      hpi_tx_q[0] <= add_hpi_word.tx;
      for (int i = 1; i < HPI_LAT; i++) begin
        hpi_tx_q[i] <= hpi_tx_q[i-1];
      end
    end
  end

  assign hpi_h4_word = tx_view(hpi_rx_word, hpi_tx_q[HPI_LAT-1]);

  // ===========================================================================
  // H4 regeneration and low-order interpreter
  // ===========================================================================

  fzo_tx_word_t h4_lpi_word;
  fzo_tx_word_t lpi_hptr_word;
  logic         lpi_init_busy;
  logic         lpi_irq;
  logic         lpg_init_busy;
  logic         lpg_irq;
  logic         lo_mode_write;
  fzo_clr_t     lpi_clr;

  // Copy of the SLOT modes written to the low-order instance
  assign lo_mode_write = LO_EN && sub_req[SUB_LPI].req && sub_req[SUB_LPI].write &&
      sub_req[SUB_LPI].wstrb[0] && sub_rsp[SUB_LPI].ack && !sub_rsp[SUB_LPI].err &&
      (sub_req[SUB_LPI].addr >= LPI_SLOT_BASE) &&
      (sub_req[SUB_LPI].addr < LPI_SLOT_BASE + WIN_AW'(STS_NUM));

  fzo_tx_h4 #(
      .STS_NUM(STS_NUM)
  ) u_h4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode_write_i (lo_mode_write),
      .mode_slot_i  (fzo_slot_t'(sub_req[SUB_LPI].addr - LPI_SLOT_BASE)),
      .mode_i       (fzo_tx_pkg::fzo_tx_lo_mode_e'(sub_req[SUB_LPI].wdata[1:0])),
      .hpi_h4_word_i(hpi_h4_word),
      .h4_lpi_word_o(h4_lpi_word)
  );

  if (LO_EN) begin : g_lpi
    fzo_rx_word_t h4_rx_word;
    fzo_rx_word_t lpi_rx_word;
    tx_marks_t    lpi_tx_q    [LPI_LAT];

    assign h4_rx_word = '{
            valid: h4_lpi_word.valid,
            fs: h4_lpi_word.fs,
            row: h4_lpi_word.row,
            col: h4_lpi_word.col,
            word_idx: h4_lpi_word.word_idx,
            data: h4_lpi_word.data,
            mark: h4_lpi_word.mark
        };

    fzo_rx_lpi #(
        .STS_NUM(STS_NUM)
    ) u_lpi (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_glob_i    (cfg_glob_i),
        .tick_i        (tick_i),
        .hpi_lpi_word_i(h4_rx_word),
        .lpi_hpm_word_o(lpi_rx_word),
        .lpi_all_clr_o (lpi_clr),
        .win_req_i     (sub_req[SUB_LPI]),
        .win_rsp_o     (sub_rsp[SUB_LPI]),
        .init_busy_o   (lpi_init_busy),
        .irq_o         (lpi_irq)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < LPI_LAT; i++) begin
          lpi_tx_q[i] <= '0;
        end
      end else begin
        lpi_tx_q[0] <= h4_lpi_word.tx;
        for (int i = 1; i < LPI_LAT; i++) begin
          lpi_tx_q[i] <= lpi_tx_q[i-1];
        end
      end
    end

    fzo_tx_lpg #(
        .STS_NUM(STS_NUM)
    ) u_lpg (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg_glob_i        (cfg_glob_i),
        .tick_i            (tick_i),
        .lpi_clr_i         (lpi_clr),
        .hpi_clr_i         (hpi_clr),
        .lpi_lpg_word_i    (tx_view(lpi_rx_word, lpi_tx_q[LPI_LAT-1])),
        .lpg_hptr_word_o   (lpi_hptr_word),
        .tx_dcpm_trib_req_o(tx_dcpm_trib_req_o),
        .dcpm_tx_trib_rsp_i(dcpm_tx_trib_rsp_i),
        .win_req_i         (sub_req[SUB_LOG]),
        .win_rsp_o         (sub_rsp[SUB_LOG]),
        .init_busy_o       (lpg_init_busy),
        .irq_o             (lpg_irq)
    );
  end else begin : g_no_lpi
    assign lpi_hptr_word      = h4_lpi_word;
    assign lpi_clr            = '0;
    assign lpi_init_busy      = 1'b0;
    assign lpi_irq            = 1'b0;
    assign lpg_init_busy      = 1'b0;
    assign lpg_irq            = 1'b0;
    assign sub_rsp[SUB_LPI]   = '{ack: sub_req[SUB_LPI].req, err: 1'b1, rdata: '0};
    assign sub_rsp[SUB_LOG]   = '{ack: sub_req[SUB_LOG].req, err: 1'b1, rdata: '0};
    assign tx_dcpm_trib_req_o = '0;

    logic unused_trib_rsp;
    assign unused_trib_rsp = ^dcpm_tx_trib_rsp_i;
  end

  // ===========================================================================
  // High-order pointer generator
  // ===========================================================================

  fzo_tx_word_t                                hptr_hpoh_word;
  logic                         [PATH_MAX-1:0] force_ais;
  logic                         [PATH_MAX-1:0] force_uneq;
  fzo_tx_pkg::fzo_tx_pj_t       [LANE_NUM-1:0] hptr_pj;
  fzo_tx_pkg::fzo_tx_mark_err_t [LANE_NUM-1:0] hptr_mark_err;
  fzo_tx_pkg::fzo_tx_slot_t     [ STS_MAX-1:0] hptr_slot;
  logic                                        hptr_init_busy;
  logic                                        hptr_irq;

  fzo_tx_hptr #(
      .STS_NUM(STS_NUM)
  ) u_hptr (
      .clk             (clk),
      .rst_n           (rst_n),
      .hpi_clr_i       (hpi_clr),
      .force_ais_i     (force_ais),
      .force_uneq_i    (force_uneq),
      .lpi_hptr_word_i (lpi_hptr_word),
      .hptr_hpoh_word_o(hptr_hpoh_word),
      .pj_o            (hptr_pj),
      .mark_err_o      (hptr_mark_err),
      .slot_o          (hptr_slot)
  );

  fzo_tx_regs #(
      .STS_NUM(STS_NUM)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .sec_i       (tick_i.sec),
      .add_miss_i  (add_miss),
      .add_extra_i (add_extra),
      .add_sync_i  (add_sync),
      .pj_i        (hptr_pj),
      .mark_err_i  (hptr_mark_err),
      .slot_i      (hptr_slot),
      .force_ais_o (force_ais),
      .force_uneq_o(force_uneq),
      .win_req_i   (sub_req[SUB_HPTR]),
      .win_rsp_o   (sub_rsp[SUB_HPTR]),
      .init_busy_o (hptr_init_busy),
      .irq_o       (hptr_irq)
  );

  // ===========================================================================
  // Path and transport overhead
  // ===========================================================================

  fzo_tx_word_t hpoh_toh_word;
  logic         hpoh_init_busy;
  logic         hpoh_irq;
  logic         toh_init_busy;
  logic         toh_irq;

  fzo_tx_hpoh #(
      .STS_NUM(STS_NUM)
  ) u_hpoh (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_glob_i        (cfg_glob_i),
      .tick_i            (tick_i),
      .hpi_clr_i         (hpi_clr),
      .lpi_clr_i         (lpi_clr),
      .hptr_hpoh_word_i  (hptr_hpoh_word),
      .hpoh_toh_word_o   (hpoh_toh_word),
      .tx_dcpm_path_req_o(tx_dcpm_path_req_o),
      .dcpm_tx_path_rsp_i(dcpm_tx_path_rsp_i),
      .win_req_i         (sub_req[SUB_HPOH]),
      .win_rsp_o         (sub_rsp[SUB_HPOH]),
      .init_busy_o       (hpoh_init_busy),
      .irq_o             (hpoh_irq)
  );

  fzo_tx_toh #(
      .STS_NUM(STS_NUM),
      .DCC_EN (DCC_EN)
  ) u_toh (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_glob_i            (cfg_glob_i),
      .tick_i                (tick_i),
      .es_tx_req_i           (es_tx_req_i),
      .es_tx_fs_req_i        (es_tx_fs_req_i),
      .hpoh_toh_word_i       (hpoh_toh_word),
      .line_tx_data_o        (line_tx_data_o),
      .line_tx_valid_o       (line_tx_valid_o),
      .dcpm_tx_line_rei_i    (dcpm_tx_line_rei_i),
      .dcpm_tx_line_rdi_i    (dcpm_tx_line_rdi_i),
      .tx_dcpm_line_take_o   (tx_dcpm_line_take_o),
      .tx_dcpm_line_rei_max_o(tx_dcpm_line_rei_max_o),
      .tx_soh_aps_o          (tx_soh_aps_o),
      .dcc_add_req_o         (dcc_add_req_o),
      .dcc_add_index_o       (dcc_add_index_o),
      .dcc_add_data_i        (dcc_add_data_i),
      .ow_add_req_o          (ow_add_req_o),
      .ow_add_index_o        (ow_add_index_o),
      .ow_add_data_i         (ow_add_data_i),
      .win_req_i             (sub_req[SUB_TOH]),
      .win_rsp_o             (sub_rsp[SUB_TOH]),
      .init_busy_o           (toh_init_busy),
      .irq_o                 (toh_irq)
  );

  // ===========================================================================
  // Summary
  // ===========================================================================

  assign init_busy_o = hpi_init_busy || lpi_init_busy || lpg_init_busy || hptr_init_busy ||
      hpoh_init_busy || toh_init_busy;
  assign irq_o = hpi_irq || lpi_irq || lpg_irq || hptr_irq || hpoh_irq || toh_irq;

endmodule
