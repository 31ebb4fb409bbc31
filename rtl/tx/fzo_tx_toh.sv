// =============================================================================
// fzo_tx_toh.sv : transmit transport overhead and scrambler
// =============================================================================

module fzo_tx_toh
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192,
    parameter bit          DCC_EN  = 1'b1
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,

    // request timing, for the DCC and order-wire add requests
    input logic es_tx_req_i,
    input logic es_tx_fs_req_i,

    input  fzo_tx_word_t hpoh_toh_word_i,
    output fzo_data_t    line_tx_data_o,
    output logic         line_tx_valid_o,

    input  logic     [REIL_W-1:0] dcpm_tx_line_rei_i,
    input  logic                  dcpm_tx_line_rdi_i,
    output logic                  tx_dcpm_line_take_o,
    output logic     [REIL_W-1:0] tx_dcpm_line_rei_max_o,
    output fzo_aps_t              tx_soh_aps_o,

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

  localparam int unsigned IDX_W = $clog2(STS_NUM / LANE_NUM);
  localparam int unsigned DCC_NUM = 12;
  localparam int unsigned OW_NUM = 3;
  localparam int unsigned M1_SLOT = 2 * STS_NUM / 3 + 2;
  localparam int unsigned M0_SLOT = M1_SLOT - 1;
  localparam int unsigned M1_WORD = M1_SLOT / LANE_NUM;
  localparam int unsigned M1_LANE = M1_SLOT % LANE_NUM;
  localparam int unsigned M0_LANE = M0_SLOT % LANE_NUM;
  localparam bit M0M1_BUILD = (STS_NUM == STS_MAX);
  localparam logic [REIL_W-1:0] REI_MAX_M1 = (STS_NUM == 12) ? REIL_W'(96) : REIL_W'(255);
  localparam logic [REIL_W-1:0] REI_MAX_M0M1 = REIL_W'(1536);
  localparam int unsigned RDI_CNT_W = 5;
  localparam logic [RDI_CNT_W-1:0] RDI_MIN_SDH = 5'd1;
  localparam logic [RDI_CNT_W-1:0] RDI_MIN_SONET = 5'd20;
  localparam logic [2:0] K2_RDI = 3'b110;
  localparam fzo_byte_t A1_BYTE = 8'hF6;
  localparam fzo_byte_t A2_BYTE = 8'h28;
  localparam int unsigned ROW_SOH_LAST = 2;
  localparam int unsigned ROW_LOH_DCC = 5;
  localparam int unsigned ROW_LAST = 8;
  localparam int unsigned LOH_DCC_BASE = 3;
  localparam int unsigned OW_E1 = 0;
  localparam int unsigned OW_F1 = 1;
  localparam int unsigned OW_E2 = 2;

  // Byte source of one overhead word
  typedef enum logic [3:0] {
    SRC_PASS = 4'd0,
    SRC_A1   = 4'd1,
    SRC_A2   = 4'd2,
    SRC_J0   = 4'd3,
    SRC_B1   = 4'd4,
    SRC_E1   = 4'd5,
    SRC_F1   = 4'd6,
    SRC_DCC  = 4'd7,
    SRC_B2   = 4'd8,
    SRC_K1   = 4'd9,
    SRC_K2   = 4'd10,
    SRC_S1   = 4'd11,
    SRC_M1   = 4'd12,
    SRC_E2   = 4'd13
  } src_e;

  // ===========================================================================
  // Registers and trace
  // ===========================================================================

  logic                   cfg_scr_off;
  logic                   cfg_ais_force;
  logic                   cfg_rdi_force;
  logic                   cfg_m0m1;
  logic      [       1:0] cfg_j0_mode;
  fzo_byte_t              cfg_z0;
  fzo_byte_t              cfg_k1;
  fzo_byte_t              cfg_k2;
  fzo_byte_t              cfg_s1;
  logic                   host_j0_write;
  logic      [       5:0] host_j0_idx;
  fzo_byte_t              host_j0_wdata;
  fzo_byte_t              host_j0_rdata;
  logic                   ais_frame_q;
  logic                   rdi_sent_q;
  logic      [       5:0] j0_index;
  logic      [REIL_W-1:0] rei_q;
  logic                   j0_stb;
  fzo_byte_t              j0_byte;

  fzo_tx_toh_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_req_i      (win_req_i),
      .win_rsp_o      (win_rsp_o),
      .cfg_scr_off_o  (cfg_scr_off),
      .cfg_ais_force_o(cfg_ais_force),
      .cfg_rdi_force_o(cfg_rdi_force),
      .cfg_m0m1_o     (cfg_m0m1),
      .cfg_j0_mode_o  (cfg_j0_mode),
      .cfg_z0_o       (cfg_z0),
      .cfg_k1_o       (cfg_k1),
      .cfg_k2_o       (cfg_k2),
      .cfg_s1_o       (cfg_s1),
      .sts_ais_i      (ais_frame_q),
      .sts_rdi_i      (rdi_sent_q),
      .sts_j0_index_i (j0_index),
      .sts_rei_i      (rei_q),
      .host_j0_write_o(host_j0_write),
      .host_j0_idx_o  (host_j0_idx),
      .host_j0_wdata_o(host_j0_wdata),
      .host_j0_rdata_i(host_j0_rdata)
  );

  fzo_tx_toh_j0 u_j0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_j0_mode_i(cfg_j0_mode),
      .host_write_i (host_j0_write),
      .host_idx_i   (host_j0_idx),
      .host_wdata_i (host_j0_wdata),
      .host_rdata_o (host_j0_rdata),
      .j0_stb_i     (j0_stb),
      .j0_byte_o    (j0_byte),
      .j0_index_o   (j0_index)
  );

  // ===========================================================================
  // DCC and order-wire add
  // ===========================================================================

  logic                    add_enable;
  fzo_byte_t [DCC_NUM-1:0] dcc_byte;
  fzo_byte_t [ OW_NUM-1:0] ow_byte;

  assign add_enable = DCC_EN && cfg_glob_i.dcc_en;

  fzo_tx_toh_add #(
      .STS_NUM(STS_NUM),
      .DCC_NUM(DCC_NUM),
      .OW_NUM (OW_NUM)
  ) u_add (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable_i       (add_enable),
      .es_tx_req_i    (es_tx_req_i),
      .es_tx_fs_req_i (es_tx_fs_req_i),
      .dcc_add_req_o  (dcc_add_req_o),
      .dcc_add_index_o(dcc_add_index_o),
      .dcc_add_data_i (dcc_add_data_i),
      .ow_add_req_o   (ow_add_req_o),
      .ow_add_index_o (ow_add_index_o),
      .ow_add_data_i  (ow_add_data_i),
      .dcc_byte_o     (dcc_byte),
      .ow_byte_o      (ow_byte)
  );

  // ===========================================================================
  // Position decode
  // ===========================================================================

  // Low in reset and in the first cycle after it, so no take pulse leaves
  // while the stage is in reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  fzo_tx_word_t       in;
  logic               toh_col;
  logic               head;
  logic               fs_word;
  logic               k2_word;
  logic               m1_word;
  src_e               src_d;
  logic         [3:0] dcc_index_d;

  assign in = hpoh_toh_word_i;
  assign toh_col = in.col < COL_W'(TOH_COL_NUM);
  assign head = in.valid && in.word_idx == '0;
  assign fs_word = head && in.row == '0 && in.col == '0;
  assign j0_stb = head && in.row == '0 && in.col == COL_W'(2);
  assign k2_word = head && in.row == ROW_W'(4) && in.col == COL_W'(2);
  assign m1_word = live_q && in.valid && in.row == ROW_W'(ROW_LAST) && in.col == COL_W'(1) &&
      in.word_idx == WORD_W'(M1_WORD);

  always_comb begin
    src_d       = SRC_PASS;
    dcc_index_d = '0;
    if (toh_col) begin
      case (32'(in.row))
        0:       src_d = (in.col == '0) ? SRC_A1 : (in.col == COL_W'(1)) ? SRC_A2 : SRC_J0;
        1:       src_d = (in.col == '0) ? SRC_B1 : (in.col == COL_W'(1)) ? SRC_E1 : SRC_F1;
        2: begin
          src_d       = SRC_DCC;
          dcc_index_d = 4'(in.col);
        end
        4:       src_d = (in.col == '0) ? SRC_B2 : (in.col == COL_W'(1)) ? SRC_K1 : SRC_K2;
        5, 6, 7: begin
          src_d       = SRC_DCC;
          dcc_index_d = 4'(LOH_DCC_BASE) + 4'(in.row - ROW_W'(ROW_LOH_DCC)) * 4'd3 + 4'(in.col);
        end
        8:       src_d = (in.col == '0) ? SRC_S1 : (in.col == COL_W'(1)) ? SRC_M1 : SRC_E2;
        default: src_d = SRC_PASS;
      endcase
    end
  end

  // ===========================================================================
  // Frame decisions: AIS-L, RDI-L, REI-L
  // ===========================================================================

  logic      [RDI_CNT_W-1:0] rdi_count_q;
  logic      [RDI_CNT_W-1:0] rdi_min;
  logic                      rdi_request;
  logic                      rdi_send;
  logic                      m0m1_on;
  logic      [   REIL_W-1:0] rei_max;
  fzo_byte_t                 k2_q;

  assign rdi_min     = cfg_glob_i.sdh ? RDI_MIN_SDH : RDI_MIN_SONET;
  assign rdi_request = dcpm_tx_line_rdi_i || cfg_rdi_force;
  assign rdi_send    = rdi_request || (rdi_count_q != '0 && rdi_count_q < rdi_min);
  assign m0m1_on     = M0M1_BUILD && cfg_m0m1;
  assign rei_max     = m0m1_on ? REI_MAX_M0M1 : REI_MAX_M1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ais_frame_q <= 1'b0;
      rdi_count_q <= '0;
      rdi_sent_q  <= 1'b0;
      k2_q        <= '0;
      rei_q       <= '0;
    end else begin
      if (fs_word) begin
        ais_frame_q <= cfg_ais_force;
      end
      if (k2_word) begin
        rdi_sent_q <= rdi_send;
        k2_q       <= {cfg_k2[7:3], rdi_send ? K2_RDI : cfg_k2[2:0]};
        if (!rdi_send) begin
          rdi_count_q <= '0;
        end else if (rdi_count_q != RDI_MIN_SONET) begin
          rdi_count_q <= rdi_count_q + RDI_CNT_W'(1);
        end
      end
      if (m1_word) begin
        rei_q <= (dcpm_tx_line_rei_i > rei_max) ? rei_max : dcpm_tx_line_rei_i;
      end
    end
  end

  assign tx_dcpm_line_take_o    = m1_word;
  assign tx_dcpm_line_rei_max_o = rei_max;

  // ===========================================================================
  // Stage 1: overhead insertion
  // ===========================================================================

  logic                  valid_q1;
  logic                  fs_q1;
  logic                  head_q1;
  logic                  m1_word_q1;
  logic                  ais_q1;
  logic                  scr_start_q1;
  logic                  clear_text_q1;
  logic                  b2_clear_q1;
  logic                  b2_use_q1;
  src_e                  src_q1;
  logic      [      3:0] dcc_index_q1;
  logic      [IDX_W-1:0] word_q1;
  fzo_data_t             data_q1;
  logic                  soh_area;

  assign soh_area = toh_col && in.row <= ROW_W'(ROW_SOH_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1      <= 1'b0;
      fs_q1         <= 1'b0;
      head_q1       <= 1'b0;
      m1_word_q1    <= 1'b0;
      ais_q1        <= 1'b0;
      scr_start_q1  <= 1'b0;
      clear_text_q1 <= 1'b0;
      b2_clear_q1   <= 1'b0;
      b2_use_q1     <= 1'b0;
      src_q1        <= SRC_PASS;
      dcc_index_q1  <= '0;
      word_q1       <= '0;
    end else begin
      valid_q1 <= in.valid;
      if (in.valid) begin
        fs_q1         <= fs_word;
        head_q1       <= head;
        m1_word_q1    <= m1_word;
        ais_q1        <= ais_frame_q && !soh_area;
        scr_start_q1  <= head && in.row == '0 && in.col == COL_W'(TOH_COL_NUM);
        clear_text_q1 <= toh_col && in.row == '0;
        b2_clear_q1   <= in.row == '0 && in.col == '0;
        b2_use_q1     <= !soh_area;
        src_q1        <= src_d;
        dcc_index_q1  <= dcc_index_d;
        word_q1       <= IDX_W'(in.word_idx);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid) begin
      data_q1 <= in.data;
    end
  end

  // Overhead byte of each lane
  fzo_data_t b2_parity;
  fzo_byte_t b1_byte;
  fzo_byte_t k1_sent_q;
  fzo_data_t data_d2;
  fzo_byte_t dcc_now;
  fzo_byte_t ow_e1;
  fzo_byte_t ow_f1;
  fzo_byte_t ow_e2;

  assign dcc_now = add_enable ? dcc_byte[dcc_index_q1] : '1;
  assign ow_e1   = add_enable ? ow_byte[OW_E1] : '1;
  assign ow_f1   = add_enable ? ow_byte[OW_F1] : '1;
  assign ow_e2   = add_enable ? ow_byte[OW_E2] : '1;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      logic      first;
      fzo_byte_t in_byte;
      fzo_byte_t out_byte;
      first    = head_q1 && l == 0;
      in_byte  = data_q1[DATA_W-1-BYTE_W*l-:BYTE_W];
      out_byte = '0;
      case (src_q1)
        SRC_PASS: out_byte = in_byte;
        SRC_A1:   out_byte = A1_BYTE;
        SRC_A2:   out_byte = A2_BYTE;
        SRC_J0:   out_byte = first ? j0_byte : cfg_z0;
        SRC_B1:   out_byte = first ? b1_byte : '0;
        SRC_E1:   out_byte = first ? ow_e1 : '0;
        SRC_F1:   out_byte = first ? ow_f1 : '0;
        SRC_DCC:  out_byte = first ? dcc_now : '0;
        SRC_B2:   out_byte = b2_parity[DATA_W-1-BYTE_W*l-:BYTE_W];
        SRC_K1:   out_byte = first ? cfg_k1 : '0;
        SRC_K2:   out_byte = first ? k2_q : '0;
        SRC_S1:   out_byte = first ? cfg_s1 : '0;
        SRC_M1: begin
          if (m1_word_q1 && l == M1_LANE) begin
            out_byte = rei_q[BYTE_W-1:0];
          end else if (m1_word_q1 && l == M0_LANE && m0m1_on) begin
            out_byte = BYTE_W'(rei_q[REIL_W-1:BYTE_W]);
          end
        end
        SRC_E2:   out_byte = first ? ow_e2 : '0;
        default:  out_byte = in_byte;
      endcase
      if (ais_q1) begin
        out_byte = '1;
      end
      data_d2[DATA_W-1-BYTE_W*l-:BYTE_W] = out_byte;
    end
  end

  // ===========================================================================
  // Stage 2: B2 and APS report
  // ===========================================================================

  logic                  valid_q2;
  logic                  fs_q2;
  logic                  scr_start_q2;
  logic                  clear_text_q2;
  logic                  b2_clear_q2;
  logic                  b2_use_q2;
  logic      [IDX_W-1:0] word_q2;
  fzo_data_t             data_q2;
  fzo_aps_t              aps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2      <= 1'b0;
      fs_q2         <= 1'b0;
      scr_start_q2  <= 1'b0;
      clear_text_q2 <= 1'b0;
      b2_clear_q2   <= 1'b0;
      b2_use_q2     <= 1'b0;
      word_q2       <= '0;
      k1_sent_q     <= '0;
      aps_q         <= '0;
    end else begin
      valid_q2    <= valid_q1;
      aps_q.valid <= 1'b0;
      if (valid_q1) begin
        fs_q2         <= fs_q1;
        scr_start_q2  <= scr_start_q1;
        clear_text_q2 <= clear_text_q1;
        b2_clear_q2   <= b2_clear_q1;
        b2_use_q2     <= b2_use_q1;
        word_q2       <= word_q1;
        if (src_q1 == SRC_K1 && head_q1) begin
          k1_sent_q <= data_d2[DATA_W-1-:BYTE_W];
        end
        if (src_q1 == SRC_K2 && head_q1) begin
          aps_q <= '{valid: 1'b1, k1: k1_sent_q, k2: data_d2[DATA_W-1-:BYTE_W], fop: 1'b0};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      data_q2 <= data_d2;
    end
  end

  assign tx_soh_aps_o = aps_q;

  fzo_tx_toh_b2 #(
      .STS_NUM(STS_NUM)
  ) u_b2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_idx_i   (word_q1),
      .rd_parity_o(b2_parity),
      .acc_valid_i(valid_q2),
      .acc_clear_i(b2_clear_q2),
      .acc_use_i  (b2_use_q2),
      .acc_idx_i  (word_q2),
      .acc_data_i (data_q2)
  );

  // ===========================================================================
  // Stage 3: scrambler and B1
  // ===========================================================================

  fzo_tx_scr u_scr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_scr_off_i  (cfg_scr_off),
      .valid_i        (valid_q2),
      .fs_i           (fs_q2),
      .scr_start_i    (scr_start_q2),
      .clear_text_i   (clear_text_q2),
      .data_i         (data_q2),
      .line_tx_valid_o(line_tx_valid_o),
      .line_tx_data_o (line_tx_data_o),
      .b1_o           (b1_byte)
  );

  assign init_busy_o = 1'b0;
  assign irq_o       = 1'b0;

  logic unused_inputs;

  assign unused_inputs = ^{tick_i, cfg_glob_i.sec_ext, cfg_glob_i.lo_en, in.fs, in.mark, in.tx};

endmodule
