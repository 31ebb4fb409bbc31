// =============================================================================
// fzo_rx_soh.sv : section and line overhead monitor
// =============================================================================

module fzo_rx_soh #(
    parameter int unsigned STS_NUM = 192
) (
    input logic                   clk,
    input logic                   rst_n,
    input fzo_pkg::fzo_cfg_glob_t cfg_glob_i,
    input fzo_pkg::fzo_tick_t     tick_i,

    input fzo_pkg::fzo_rx_word_t frm_soh_word_i,
    input fzo_pkg::fzo_frm_sts_t frm_soh_sts_i,

    // K1 and K2 as transmitted, for the channel mismatch check
    input fzo_pkg::fzo_aps_t tx_soh_aps_i,

    output fzo_pkg::fzo_rx_word_t soh_hpi_word_o,
    output fzo_pkg::fzo_event_t   soh_dcpm_event_o,
    output fzo_pkg::fzo_aps_t     soh_aps_o,
    output fzo_pkg::fzo_oh_byte_t soh_dcc_drop_o,
    output fzo_pkg::fzo_oh_byte_t soh_ow_drop_o,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  init_busy_o,
    output logic                  irq_o
);

  import fzo_pkg::*;

  localparam int unsigned DELAY = 4;
  localparam int unsigned LANE_DEPTH = STS_NUM / LANE_NUM;
  localparam int unsigned LANE_IDX_W = $clog2(LANE_DEPTH);
  // M1 at S(9,6,3) and M0 at S(9,6,2), Z2 column of the third member block
  localparam int unsigned M1_SLOT = 2 * STS_NUM / 3 + 2;
  localparam int unsigned M0_SLOT = 2 * STS_NUM / 3 + 1;
  localparam int unsigned M1_WORD = M1_SLOT / LANE_NUM;
  localparam int unsigned M1_LANE = M1_SLOT % LANE_NUM;
  localparam int unsigned M0_LANE = M0_SLOT % LANE_NUM;
  localparam int unsigned DCC_LINE_BASE = 3;

  // Row and column names of the bytes used
  localparam fzo_row_t ROW_J0 = 4'd0;
  localparam fzo_row_t ROW_B1 = 4'd1;
  localparam fzo_row_t ROW_D1 = 4'd2;
  localparam fzo_row_t ROW_B2 = 4'd4;
  localparam fzo_row_t ROW_D4 = 4'd5;
  localparam fzo_row_t ROW_D10 = 4'd7;
  localparam fzo_row_t ROW_S1 = 4'd8;
  localparam fzo_col_t COL_0 = 7'd0;
  localparam fzo_col_t COL_1 = 7'd1;
  localparam fzo_col_t COL_2 = 7'd2;
  localparam fzo_col_t COL_TOH = 7'd3;

  function automatic fzo_byte_t lane_byte(fzo_data_t data, int unsigned lane);
    return data[DATA_W-1-BYTE_W*lane-:BYTE_W];
  endfunction

  // M0 and M1 are read from one word in both builds
  if (M0_SLOT / LANE_NUM != M1_WORD) begin : g_m0_word_check
    $error("M0 and M1 must share one word");
  end

  // ===========================================================================
  // Input stage and stream delay
  // ===========================================================================

  fzo_rx_word_t [DELAY-1:0] word_q;
  fzo_frm_sts_t             sts_q1;
  logic                     sys_frame_q1;
  fzo_rx_word_t             word_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q       <= '0;
      sts_q1       <= '0;
      sys_frame_q1 <= 1'b0;
    end else begin
      word_q[0]    <= frm_soh_word_i;
      sts_q1       <= frm_soh_sts_i;
      sys_frame_q1 <= tick_i.sys_frame;
      for (int i = 1; i < DELAY; i++) begin
        word_q[i] <= word_q[i-1];
      end
    end
  end

  assign word_q1 = word_q[0];

  // Fields this unit only passes on
  logic unused_fields;

  assign unused_fields = ^{cfg_glob_i.lo_en, cfg_glob_i.sec_ext, tick_i.sec, sts_q1.oof_event,
                           word_q1.fs, word_q1.mark};
  assign soh_hpi_word_o = word_q[DELAY-1];
  assign init_busy_o = 1'b0;

  // ===========================================================================
  // Byte positions
  // ===========================================================================

  logic      slot0;
  logic      oh_in_frame;
  logic      pos_j0;
  logic      pos_b1;
  logic      pos_k1;
  logic      pos_k2;
  logic      pos_s1;
  logic      pos_m1;
  logic      pos_trigger;
  logic      pos_frame0;
  logic      pos_restart;
  logic      pos_include;
  logic      pos_b2;
  fzo_byte_t byte0;

  assign slot0 = word_q1.valid && (word_q1.word_idx == '0);
  assign oh_in_frame = slot0 && sts_q1.in_frame;
  assign byte0 = lane_byte(word_q1.data, 0);

  assign pos_j0 = oh_in_frame && (word_q1.row == ROW_J0) && (word_q1.col == COL_2);
  assign pos_b1 = oh_in_frame && (word_q1.row == ROW_B1) && (word_q1.col == COL_0);
  assign pos_k1 = oh_in_frame && (word_q1.row == ROW_B2) && (word_q1.col == COL_1);
  assign pos_k2 = oh_in_frame && (word_q1.row == ROW_B2) && (word_q1.col == COL_2);
  assign pos_s1 = oh_in_frame && (word_q1.row == ROW_S1) && (word_q1.col == COL_0);
  assign pos_m1      = word_q1.valid && sts_q1.in_frame && (word_q1.row == ROW_S1) &&
                       (word_q1.col == COL_1) && (word_q1.word_idx == fzo_word_idx_t'(M1_WORD));
  // Records start at the last word of row 8, column 2. M1 enters the counts
  // two cycles after its own word, so the trigger must follow it by three
  // words or more, which the first word of the column does not at 12 and 24
  // slots.
  assign pos_trigger = word_q1.valid && (word_q1.word_idx == fzo_word_idx_t'(LANE_DEPTH - 1)) &&
                       (word_q1.row == ROW_S1) && (word_q1.col == COL_2);
  assign pos_frame0 = slot0 && (word_q1.row == ROW_J0) && (word_q1.col == COL_0);
  assign pos_restart = (word_q1.row == ROW_J0) && (word_q1.col == COL_0);
  assign pos_include = (word_q1.row >= 4'd3) || (word_q1.col >= COL_TOH);
  assign pos_b2 = (word_q1.row == ROW_B2) && (word_q1.col == COL_0);

  // ===========================================================================
  // Overhead byte strobes
  // ===========================================================================

  logic      j0_stb_q2;
  logic      b1_stb_q2;
  logic      k1_stb_q2;
  logic      k2_stb_q2;
  logic      s1_stb_q2;
  logic      m1_stb_q2;
  fzo_byte_t byte0_q2;
  fzo_byte_t b1_calc_q2;
  fzo_byte_t m0_byte_q2;
  fzo_byte_t m1_byte_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j0_stb_q2  <= 1'b0;
      b1_stb_q2  <= 1'b0;
      k1_stb_q2  <= 1'b0;
      k2_stb_q2  <= 1'b0;
      s1_stb_q2  <= 1'b0;
      m1_stb_q2  <= 1'b0;
      byte0_q2   <= '0;
      b1_calc_q2 <= '0;
      m0_byte_q2 <= '0;
      m1_byte_q2 <= '0;
    end else begin
      j0_stb_q2  <= pos_j0;
      b1_stb_q2  <= pos_b1 && sts_q1.b1_valid;
      k1_stb_q2  <= pos_k1;
      k2_stb_q2  <= pos_k2;
      s1_stb_q2  <= pos_s1;
      m1_stb_q2  <= pos_m1;
      byte0_q2   <= byte0;
      b1_calc_q2 <= sts_q1.b1_calc;
      m0_byte_q2 <= lane_byte(word_q1.data, M0_LANE);
      m1_byte_q2 <= lane_byte(word_q1.data, M1_LANE);
    end
  end

  // ===========================================================================
  // DCC and order-wire drop
  // ===========================================================================

  fzo_oh_byte_t       dcc_q;
  fzo_oh_byte_t       ow_q;
  logic               dcc_hit;
  logic         [3:0] dcc_index;
  logic               ow_hit;
  logic         [3:0] ow_index;
  logic               drop_en;

  assign drop_en = slot0 && cfg_glob_i.dcc_en && (word_q1.col <= COL_2);

  always_comb begin
    dcc_hit   = 1'b0;
    dcc_index = '0;
    ow_hit    = 1'b0;
    ow_index  = '0;
    if (word_q1.row == ROW_D1) begin
      dcc_hit   = 1'b1;
      dcc_index = 4'(word_q1.col);
    end else if ((word_q1.row >= ROW_D4) && (word_q1.row <= ROW_D10)) begin
      dcc_hit   = 1'b1;
      dcc_index = 4'(DCC_LINE_BASE) + 4'(word_q1.row - ROW_D4) * 4'd3 + 4'(word_q1.col);
    end else if ((word_q1.row == ROW_B1) && (word_q1.col != COL_0)) begin
      ow_hit   = 1'b1;
      ow_index = 4'(word_q1.col - COL_1);
    end else if ((word_q1.row == ROW_S1) && (word_q1.col == COL_2)) begin
      ow_hit   = 1'b1;
      ow_index = 4'd2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcc_q <= '0;
      ow_q  <= '0;
    end else begin
      dcc_q.strobe <= drop_en && dcc_hit;
      ow_q.strobe  <= drop_en && ow_hit;
      if (drop_en && dcc_hit) begin
        dcc_q.index <= dcc_index;
        dcc_q.data  <= byte0;
      end
      if (drop_en && ow_hit) begin
        ow_q.index <= ow_index;
        ow_q.data  <= byte0;
      end
    end
  end

  assign soh_dcc_drop_o = dcc_q;
  assign soh_ow_drop_o  = ow_q;

  // ===========================================================================
  // B2 per slot
  // ===========================================================================

  // READY means in frame since the frame start before last, so the finished
  // parity of every slot covers a whole frame.
  logic b2_clean_q;
  logic b2_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_clean_q <= 1'b0;
      b2_ready_q <= 1'b0;
    end else if (!sts_q1.in_frame) begin
      b2_clean_q <= 1'b0;
      b2_ready_q <= 1'b0;
    end else if (pos_frame0) begin
      b2_clean_q <= 1'b1;
      b2_ready_q <= b2_clean_q;
    end
  end

  logic [  LANE_NUM-1:0]       b2_evt_valid;
  logic [  LANE_NUM-1:0]       b2_evt_last;
  logic [  LANE_NUM-1:0][ 3:0] b2_evt_viol;
  logic [LANE_IDX_W-1:0]       host_b2_idx;
  logic [  LANE_NUM-1:0]       host_b2_clear;
  logic [  LANE_NUM-1:0][15:0] b2_host_count;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    fzo_rx_soh_b2 #(
        .DEPTH(LANE_DEPTH)
    ) u_b2 (
        .clk            (clk),
        .rst_n          (rst_n),
        .word_valid_i   (word_q1.valid),
        .word_idx_i     (LANE_IDX_W'(word_q1.word_idx)),
        .word_byte_i    (lane_byte(word_q1.data, l)),
        .word_restart_i (pos_restart),
        .word_include_i (pos_include),
        .word_b2_i      (pos_b2),
        .word_compare_i (b2_ready_q && sts_q1.in_frame),
        .b2_evt_valid_o (b2_evt_valid[l]),
        .b2_evt_last_o  (b2_evt_last[l]),
        .b2_evt_viol_o  (b2_evt_viol[l]),
        .host_b2_idx_i  (host_b2_idx),
        .host_b2_clear_i(host_b2_clear[l]),
        .b2_host_count_o(b2_host_count[l])
    );
  end

  // ===========================================================================
  // Trace, APS and synchronization status
  // ===========================================================================

  logic      [1:0] cfg_j0_mode;
  logic            cfg_m0m1;
  logic            cfg_tim_en;
  logic            cfg_tim_ais;
  logic            cfg_ring;
  logic            cfg_arch_1n;

  logic            host_exp_write;
  logic      [5:0] host_j0_idx;
  fzo_byte_t       host_exp_wdata;
  fzo_byte_t       j0_host_exp;
  fzo_byte_t       j0_host_acc;
  logic            j0_tim;
  logic            j0_valid;
  fzo_byte_t       j0_acc_byte;
  logic            j0_accept;
  logic            j0_crc_err;

  fzo_rx_soh_j0 u_j0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_mode_i      (cfg_j0_mode),
      .cfg_sdh_i       (cfg_glob_i.sdh),
      .cfg_tim_en_i    (cfg_tim_en),
      .j0_stb_i        (j0_stb_q2),
      .j0_byte_i       (byte0_q2),
      .host_exp_write_i(host_exp_write),
      .host_exp_idx_i  (host_j0_idx),
      .host_exp_wdata_i(host_exp_wdata),
      .host_rd_idx_i   (host_j0_idx),
      .j0_host_exp_o   (j0_host_exp),
      .j0_host_acc_o   (j0_host_acc),
      .j0_tim_o        (j0_tim),
      .j0_valid_o      (j0_valid),
      .j0_acc_byte_o   (j0_acc_byte),
      .j0_accept_o     (j0_accept),
      .j0_crc_err_o    (j0_crc_err)
  );

  fzo_aps_t aps;
  logic     aps_ais;
  logic     aps_rdi;
  logic     aps_fop_incons;
  logic     aps_fop_code;
  logic     aps_fop_mode;
  logic     aps_fop_chan;
  logic     aps_change;

  fzo_rx_soh_aps u_aps (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_sdh_i       (cfg_glob_i.sdh),
      .cfg_ring_i      (cfg_ring),
      .cfg_arch_1n_i   (cfg_arch_1n),
      .tx_aps_i        (tx_soh_aps_i),
      .k1_stb_i        (k1_stb_q2),
      .k2_stb_i        (k2_stb_q2),
      .k_byte_i        (byte0_q2),
      .aps_o           (aps),
      .aps_ais_o       (aps_ais),
      .aps_rdi_o       (aps_rdi),
      .aps_fop_incons_o(aps_fop_incons),
      .aps_fop_code_o  (aps_fop_code),
      .aps_fop_mode_o  (aps_fop_mode),
      .aps_fop_chan_o  (aps_fop_chan),
      .aps_change_o    (aps_change)
  );

  assign soh_aps_o = aps;

  fzo_byte_t       s1_acc;
  logic            s1_valid;
  logic      [3:0] s1_ql;
  logic            s1_change;

  fzo_rx_soh_s1 u_s1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_sdh_i  (cfg_glob_i.sdh),
      .s1_stb_i   (s1_stb_q2),
      .s1_byte_i  (byte0_q2),
      .s1_acc_o   (s1_acc),
      .s1_valid_o (s1_valid),
      .s1_ql_o    (s1_ql),
      .s1_change_o(s1_change)
  );

  // ===========================================================================
  // Parity, REI-L and event records
  // ===========================================================================

  logic        evt_tim;
  logic [ 3:0] evt_b1_viol;
  logic        evt_b1_eb;
  logic [ 5:0] evt_b2_viol;
  logic        evt_b2_eb;
  logic [10:0] evt_rei;
  logic        evt_rei_eb;

  fzo_rx_soh_evt #(
      .STS_NUM(STS_NUM)
  ) u_evt (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_m0m1_i   (cfg_m0m1),
      .cfg_tim_ais_i(cfg_tim_ais),
      .b1_stb_i     (b1_stb_q2),
      .b1_byte_i    (byte0_q2),
      .b1_calc_i    (b1_calc_q2),
      .b2_valid_i   (b2_evt_valid),
      .b2_last_i    (b2_evt_last),
      .b2_viol_i    (b2_evt_viol),
      .m1_stb_i     (m1_stb_q2),
      .m0_byte_i    (m0_byte_q2),
      .m1_byte_i    (m1_byte_q2),
      .trigger_i    (pos_trigger),
      .sys_frame_i  (sys_frame_q1),
      .los_i        (sts_q1.los),
      .oof_i        (sts_q1.oof),
      .lof_i        (sts_q1.lof),
      .tim_i        (j0_tim),
      .ais_i        (aps_ais),
      .rdi_i        (aps_rdi),
      .fop_i        (aps.fop),
      .evt_event_o  (soh_dcpm_event_o),
      .evt_tim_o    (evt_tim),
      .evt_b1_viol_o(evt_b1_viol),
      .evt_b1_eb_o  (evt_b1_eb),
      .evt_b2_viol_o(evt_b2_viol),
      .evt_b2_eb_o  (evt_b2_eb),
      .evt_rei_o    (evt_rei),
      .evt_rei_eb_o (evt_rei_eb)
  );

  // ===========================================================================
  // Host registers
  // ===========================================================================

  fzo_rx_soh_regs #(
      .STS_NUM(STS_NUM)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_req_i       (win_req_i),
      .win_rsp_o       (win_rsp_o),
      .irq_o           (irq_o),
      .cfg_j0_mode_o   (cfg_j0_mode),
      .cfg_m0m1_o      (cfg_m0m1),
      .cfg_tim_en_o    (cfg_tim_en),
      .cfg_tim_ais_o   (cfg_tim_ais),
      .cfg_ring_o      (cfg_ring),
      .cfg_arch_1n_o   (cfg_arch_1n),
      .sts_ais_i       (aps_ais),
      .sts_rdi_i       (aps_rdi),
      .sts_tim_i       (evt_tim),
      .sts_fop_i       (aps.fop),
      .sts_fop_incons_i(aps_fop_incons),
      .sts_fop_code_i  (aps_fop_code),
      .sts_fop_mode_i  (aps_fop_mode),
      .sts_fop_chan_i  (aps_fop_chan),
      .sts_j0_valid_i  (j0_valid),
      .sts_j0_byte_i   (j0_acc_byte),
      .sts_aps_i       (aps),
      .sts_k_change_i  (aps_change),
      .sts_s1_i        (s1_acc),
      .sts_s1_ql_i     (s1_ql),
      .sts_s1_valid_i  (s1_valid),
      .sts_s1_change_i (s1_change),
      .sts_j0_accept_i (j0_accept),
      .inc_b1_viol_i   (evt_b1_viol),
      .inc_b1_eb_i     (evt_b1_eb),
      .inc_b2_viol_i   (evt_b2_viol),
      .inc_b2_eb_i     (evt_b2_eb),
      .inc_rei_i       (evt_rei),
      .inc_rei_eb_i    (evt_rei_eb),
      .inc_j0_crc_i    (j0_crc_err),
      .host_b2_idx_o   (host_b2_idx),
      .host_b2_clear_o (host_b2_clear),
      .host_b2_count_i (b2_host_count),
      .host_exp_write_o(host_exp_write),
      .host_j0_idx_o   (host_j0_idx),
      .host_exp_wdata_o(host_exp_wdata),
      .host_j0_exp_i   (j0_host_exp),
      .host_j0_acc_i   (j0_host_acc)
  );

endmodule
