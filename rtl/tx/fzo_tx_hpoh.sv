// =============================================================================
// fzo_tx_hpoh.sv : transmit high-order path overhead
// =============================================================================

module fzo_tx_hpoh
  import fzo_pkg::*;
  import fzo_tx_hpoh_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic          clk,
    input logic          rst_n,
    // Only the standard bit and the STS-3 clears are read, and no time is
    // counted
    // verilator lint_off UNUSEDSIGNAL
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,
    input fzo_clr_t      hpi_clr_i,
    input fzo_clr_t      lpi_clr_i,
    // verilator lint_on UNUSEDSIGNAL

    input  fzo_tx_word_t hptr_hpoh_word_i,
    output fzo_tx_word_t hpoh_toh_word_o,

    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_path_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_path_rsp_i,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);

  localparam int unsigned ENTRY_NUM = STS_NUM / 3;
  localparam int unsigned ENTRY_W = $clog2(ENTRY_NUM);
  localparam int unsigned TRACE_AW = $clog2(ENTRY_NUM * TRACE_WORDS);
  localparam int unsigned STS3_NUM = STS_NUM / 3;
  localparam int unsigned MEMBER_STEP = STS3_NUM / LANE_NUM;
  localparam int unsigned GROUP_BASE = STS_NUM / LANE_NUM;

  // ===========================================================================
  // Stream pipeline
  // ===========================================================================

  fzo_tx_word_t                word_q1;
  fzo_tx_word_t                word_q2;
  fzo_tx_word_t                word_q3;
  fzo_tx_word_t                word_q4;
  fzo_tx_word_t                word_q5;
  fzo_tx_word_t                word_d5;

  logic         [LANE_NUM-1:0] sub_q4;
  fzo_byte_t    [LANE_NUM-1:0] sub_byte_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q1 <= '0;
      word_q2 <= '0;
      word_q3 <= '0;
      word_q4 <= '0;
      word_q5 <= '0;
    end else begin
      word_q1 <= hptr_hpoh_word_i;
      word_q2 <= word_q1;
      word_q3 <= word_q2;
      word_q4 <= word_q3;
      word_q5 <= word_d5;
    end
  end

  always_comb begin
    word_d5 = word_q4;
    for (int l = 0; l < LANE_NUM; l++) begin
      if (word_q4.valid && sub_q4[l]) begin
        word_d5.data[DATA_W-1-8*l-:BYTE_W] = sub_byte_q4[l];
      end
    end
  end

  assign hpoh_toh_word_o = word_q5;

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  logic [LANE_NUM-1:0][ENTRY_NUM-1:0] clr_entry;
  logic [  LANE_W-1:0]                clr_lane;
  logic [ ENTRY_W-1:0]                clr_base;
  logic [  LANE_W-1:0]                tug3_lane;
  logic [ ENTRY_W-1:0]                tug3_entry;

  assign clr_lane   = hpi_clr_i.slot[LANE_W-1:0];
  assign clr_base   = ENTRY_W'(hpi_clr_i.slot >> LANE_W);
  assign tug3_lane  = lpi_clr_i.slot[LANE_W-1:0];
  assign tug3_entry = ENTRY_W'(lpi_clr_i.slot >> LANE_W);

  // CLR_STS3 g: the member slots' own records and the group record
  // CLR_TUG3 s: the record of the VC-3 in the TU-3 of slot s
  always_comb begin
    clr_entry = '0;
    if (hpi_clr_i.valid && hpi_clr_i.kind == CLR_STS3 && 32'(hpi_clr_i.slot) < STS3_NUM) begin
      clr_entry[clr_lane][clr_base]                         = 1'b1;
      clr_entry[clr_lane][clr_base+ENTRY_W'(MEMBER_STEP)]   = 1'b1;
      clr_entry[clr_lane][clr_base+ENTRY_W'(2*MEMBER_STEP)] = 1'b1;
      clr_entry[clr_lane][clr_base+ENTRY_W'(GROUP_BASE)]    = 1'b1;
    end
    if (lpi_clr_i.valid && lpi_clr_i.kind == CLR_TUG3 && 32'(lpi_clr_i.slot) < STS_NUM) begin
      clr_entry[tug3_lane][tug3_entry] = 1'b1;
    end
  end

  // ===========================================================================
  // Configuration, trace memory and window
  // ===========================================================================

  hpoh_cfg_t [LANE_NUM-1:0][ENTRY_NUM-1:0]            cfg;
  logic      [LANE_NUM-1:0][ENTRY_NUM-1:0][CRC_W-1:0] crc;
  logic      [LANE_NUM-1:0]                           rd_en;
  logic      [LANE_NUM-1:0]                           rd_next;
  logic      [LANE_NUM-1:0][ TRACE_AW-1:0]            rd_addr;
  fzo_data_t [LANE_NUM-1:0]                           rd_data;
  logic                                               init_busy;

  fzo_tx_hpoh_host #(
      .STS_NUM(STS_NUM)
  ) u_host (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_o      (cfg),
      .crc_o      (crc),
      .rd_en_i    (rd_en),
      .rd_next_i  (rd_next),
      .rd_addr_i  (rd_addr),
      .rd_data_o  (rd_data),
      .win_req_i  (win_req_i),
      .win_rsp_o  (win_rsp_o),
      .init_busy_o(init_busy)
  );

  // J1 bytes about to enter stage 1, so a trace write can keep the port for
  // two cycles
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_next
    assign rd_next[l] = hptr_hpoh_word_i.valid && hptr_hpoh_word_i.mark[l].hopoh
                      && hptr_hpoh_word_i.mark[l].poh_row == ROW_J1;
  end

  assign init_busy_o = init_busy;
  assign irq_o       = 1'b0;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic      [LANE_NUM-1:0][ENTRY_W-1:0] b3_entry_q4;
  logic      [LANE_NUM-1:0]              b3_all_q4;
  fzo_byte_t [LANE_NUM-1:0]              b3_q4;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    fzo_tx_hpoh_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .sdh_i        (cfg_glob_i.sdh),
        .init_busy_i  (init_busy),
        .clr_entry_i  (clr_entry[l]),
        .valid_q1_i   (word_q1.valid),
        .mark_q1_i    (word_q1.mark[l]),
        .tx_q1_i      (word_q1.tx[l]),
        .cfg_i        (cfg[l]),
        .crc_i        (crc[l]),
        .rd_en_o      (rd_en[l]),
        .rd_addr_o    (rd_addr[l]),
        .rd_data_i    (rd_data[l]),
        .req_o        (tx_dcpm_path_req_o[l]),
        .rsp_i        (dcpm_tx_path_rsp_i[l]),
        .b3_entry_q4_o(b3_entry_q4[l]),
        .b3_all_q4_o  (b3_all_q4[l]),
        .b3_i         (b3_q4[l]),
        .sub_q4_o     (sub_q4[l]),
        .sub_byte_q4_o(sub_byte_q4[l])
    );
  end

  // ===========================================================================
  // B3 over the bytes as sent
  // ===========================================================================

  fzo_tx_hpoh_b3 #(
      .STS_NUM(STS_NUM)
  ) u_b3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_i    (word_q5),
      .rd_entry_i(b3_entry_q4),
      .rd_all_i  (b3_all_q4),
      .rd_b3_o   (b3_q4)
  );

endmodule
