// =============================================================================
// fzo_rx_lpm.sv : low-order path overhead monitor
// =============================================================================

module fzo_rx_lpm
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,
    input fzo_clr_t      hpi_all_clr_i,
    input fzo_clr_t      lpi_all_clr_i,

    input  fzo_rx_word_t hpm_lpm_word_i,
    output fzo_rx_word_t lpm_es_word_o,

    output fzo_event_t   [LANE_NUM-1:0] lpm_dcpm_event_o,
    output fzo_trib_t    [LANE_NUM-1:0] lpm_dcpm_ais_trib_o,
    input  logic         [LANE_NUM-1:0] dcpm_lpm_ais_i,
    input  logic         [ STS_MAX-1:0] dcpm_lpm_tu3_ais_i,
    input  fzo_win_req_t                win_req_i,
    output fzo_win_rsp_t                win_rsp_o,
    output logic                        init_busy_o,
    output logic                        irq_o
);

  import fzo_rx_lpm_pkg::*;

  localparam int unsigned WORD_NUM = STS_NUM / 4;
  localparam int unsigned WORD_SPAN = (WORD_NUM % 2 == 0) ? WORD_NUM : 2 ** $clog2(WORD_NUM);
  localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_SPAN;
  localparam int unsigned ENTRY_W = $clog2(ENTRY_NUM);
  localparam int unsigned STAGE_NUM = 4;

  // ===========================================================================
  // Stream stages
  // ===========================================================================

  fzo_rx_word_t [STAGE_NUM:1] word_data_q;
  fzo_rx_word_t [STAGE_NUM:1] word_q;
  logic         [STAGE_NUM:1] valid_q;
  logic                       sdh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      sdh_q   <= 1'b0;
    end else begin
      valid_q <= {valid_q[STAGE_NUM-1:1], hpm_lpm_word_i.valid};
      sdh_q   <= cfg_glob_i.sdh;
    end
  end

  // Word data is not reset, the valid bit qualifies it
  fzo_rx_word_t word_ais_q3;

  always_ff @(posedge clk) begin
    word_data_q[1] <= hpm_lpm_word_i;
    word_data_q[2] <= word_data_q[1];
    word_data_q[3] <= word_data_q[2];
    word_data_q[4] <= word_ais_q3;
  end

  always_comb begin
    for (int s = 1; s <= STAGE_NUM; s++) begin
      word_q[s]       = word_data_q[s];
      word_q[s].valid = valid_q[s];
    end
  end

  assign lpm_es_word_o = word_q[STAGE_NUM];

  // Global fields and ticks this unit does not use
  logic unused_glob;
  assign unused_glob = ^{cfg_glob_i.sec_ext, cfg_glob_i.lo_en, cfg_glob_i.dcc_en, tick_i};

  // ===========================================================================
  // AIS-V and TU-3 AIS
  // ===========================================================================

  // The lookup leaves from stage 1 and its answer meets the byte in stage 3
  logic [LANE_NUM-1:0] ais_byte_q3;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      lpm_dcpm_ais_trib_o[l] = word_q[1].mark[l].trib;
    end
  end

  always_comb begin
    word_ais_q3 = word_q[3];
    for (int l = 0; l < LANE_NUM; l++) begin
      ais_byte_q3[l] = word_q[3].valid && word_q[3].mark[l].lo_ptr_state != PTR_INIT
                     && (dcpm_lpm_ais_i[l]
                         || dcpm_lpm_tu3_ais_i[{word_q[3].word_idx, LANE_W'(l)}]);
      if (ais_byte_q3[l]) begin
        word_ais_q3.data[DATA_W-1-BYTE_W*l-:BYTE_W] = '1;
      end
    end
  end

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  fzo_clr_t hpi_clr_q;
  fzo_clr_t lpi_clr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hpi_clr_q <= '0;
      lpi_clr_q <= '0;
    end else begin
      hpi_clr_q <= hpi_all_clr_i;
      lpi_clr_q <= lpi_all_clr_i;
    end
  end

  // ===========================================================================
  // Trace memory
  // ===========================================================================

  logic      [    LANE_NUM-1:0]                  lane_trace_valid;
  logic      [    LANE_NUM-1:0][    ENTRY_W-1:0] lane_trace_entry;
  logic      [    LANE_NUM-1:0][TRACE_POS_W-1:0] lane_trace_pos;
  fzo_byte_t [    LANE_NUM-1:0]                  trace_lane_exp;
  fzo_byte_t [    LANE_NUM-1:0]                  trace_lane_acc;
  fzo_byte_t [    LANE_NUM-1:0]                  trace_lane_cand;
  logic      [    LANE_NUM-1:0]                  lane_trace_store;
  fzo_byte_t [    LANE_NUM-1:0]                  lane_trace_byte;
  logic      [    LANE_NUM-1:0]                  lane_trace_swap;
  logic                                          host_trace_req;
  logic                                          host_trace_write;
  logic                                          host_trace_acc;
  logic      [      LANE_W-1:0]                  host_trace_lane;
  logic      [     ENTRY_W-1:0]                  host_trace_entry;
  logic      [TRACE_WORD_W-1:0]                  host_trace_word;
  fzo_data_t                                     host_trace_wdata;
  logic                                          trace_host_ack;
  fzo_data_t                                     trace_host_rdata;
  logic                                          trace_init_busy;

  fzo_trace_mem #(
      .ENTRY_NUM(ENTRY_NUM),
      .MSG_LEN  (TRACE_LEN),
      .LANES    (LANE_NUM),
      .ROW_BYTES(TRACE_ROW_BYTES),
      .PIPE     (1'b1)
  ) u_trace (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_valid_i  (lane_trace_valid),
      .dp_entry_i  (lane_trace_entry),
      .dp_pos_i    (lane_trace_pos),
      .dp_exp_o    (trace_lane_exp),
      .dp_acc_o    (trace_lane_acc),
      .dp_cand_o   (trace_lane_cand),
      .dp_store_i  (lane_trace_store),
      .dp_byte_i   (lane_trace_byte),
      .dp_swap_i   (lane_trace_swap),
      .host_req_i  (host_trace_req),
      .host_write_i(host_trace_write),
      .host_acc_i  (host_trace_acc),
      .host_lane_i (host_trace_lane),
      .host_entry_i(host_trace_entry),
      .host_word_i (host_trace_word),
      .host_wdata_i(host_trace_wdata),
      .host_ack_o  (trace_host_ack),
      .host_rdata_o(trace_host_rdata),
      .init_busy_o (trace_init_busy)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic     [LANE_NUM-1:0]              host_lane_cfg_req;
  logic                                 host_lane_cfg_write;
  logic     [LANE_NUM-1:0][ENTRY_W-1:0] host_lane_entry;
  lpm_cfg_t                             host_lane_cfg_wdata;
  logic     [LANE_NUM-1:0]              lane_host_cfg_ack;
  lpm_cfg_t [LANE_NUM-1:0]              lane_host_cfg_rdata;
  logic     [LANE_NUM-1:0]              host_lane_rec_req;
  logic     [LANE_NUM-1:0]              lane_host_rec_ack;
  lpm_rec_t [LANE_NUM-1:0]              lane_host_rec_rdata;
  logic     [LANE_NUM-1:0][IRQ_NUM-1:0] lane_irq_change;
  logic     [LANE_NUM-1:0]              lane_init_busy;
  logic     [ IRQ_NUM-1:0]              lane_host_irq_change;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    fzo_rx_lpm_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .sdh_i                (sdh_q),
        .top_lane_init_i      (init_busy_o),
        .top_lane_valid_q1_i  (word_q[1].valid),
        .top_lane_word_q1_i   (word_q[1].word_idx),
        .top_lane_byte_q1_i   (word_q[1].data[DATA_W-1-BYTE_W*l-:BYTE_W]),
        .top_lane_mark_q1_i   (word_q[1].mark[l]),
        .top_lane_hpi_clr_i   (hpi_clr_q),
        .top_lane_lpi_clr_i   (lpi_clr_q),
        .host_lane_cfg_req_i  (host_lane_cfg_req[l]),
        .host_lane_cfg_write_i(host_lane_cfg_write),
        .host_lane_entry_i    (host_lane_entry[l]),
        .host_lane_cfg_wdata_i(host_lane_cfg_wdata),
        .lane_host_cfg_ack_o  (lane_host_cfg_ack[l]),
        .lane_host_cfg_rdata_o(lane_host_cfg_rdata[l]),
        .lane_trace_valid_o   (lane_trace_valid[l]),
        .lane_trace_entry_o   (lane_trace_entry[l]),
        .lane_trace_pos_o     (lane_trace_pos[l]),
        .trace_lane_exp_i     (trace_lane_exp[l]),
        .trace_lane_acc_i     (trace_lane_acc[l]),
        .trace_lane_cand_i    (trace_lane_cand[l]),
        .lane_trace_store_o   (lane_trace_store[l]),
        .lane_trace_byte_o    (lane_trace_byte[l]),
        .lane_trace_swap_o    (lane_trace_swap[l]),
        .host_lane_rec_req_i  (host_lane_rec_req[l]),
        .lane_host_rec_ack_o  (lane_host_rec_ack[l]),
        .lane_host_rec_rdata_o(lane_host_rec_rdata[l]),
        .lane_dcpm_event_o    (lpm_dcpm_event_o[l]),
        .lane_irq_change_o    (lane_irq_change[l]),
        .init_busy_o          (lane_init_busy[l])
    );
  end

  always_comb begin
    lane_host_irq_change = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      lane_host_irq_change = lane_host_irq_change | lane_irq_change[l];
    end
  end

  assign init_busy_o = |lane_init_busy || trace_init_busy;

  // ===========================================================================
  // Host window
  // ===========================================================================

  fzo_rx_lpm_host #(
      .STS_NUM(STS_NUM)
  ) u_host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .win_req_i             (win_req_i),
      .win_rsp_o             (win_rsp_o),
      .init_busy_i           (init_busy_o),
      .host_lane_cfg_req_o   (host_lane_cfg_req),
      .host_lane_cfg_write_o (host_lane_cfg_write),
      .host_lane_entry_o     (host_lane_entry),
      .host_lane_cfg_wdata_o (host_lane_cfg_wdata),
      .lane_host_cfg_ack_i   (lane_host_cfg_ack),
      .lane_host_cfg_rdata_i (lane_host_cfg_rdata),
      .host_lane_rec_req_o   (host_lane_rec_req),
      .lane_host_rec_ack_i   (lane_host_rec_ack),
      .lane_host_rec_rdata_i (lane_host_rec_rdata),
      .host_trace_req_o      (host_trace_req),
      .host_trace_write_o    (host_trace_write),
      .host_trace_acc_o      (host_trace_acc),
      .host_trace_lane_o     (host_trace_lane),
      .host_trace_entry_o    (host_trace_entry),
      .host_trace_word_o     (host_trace_word),
      .host_trace_wdata_o    (host_trace_wdata),
      .trace_host_ack_i      (trace_host_ack),
      .trace_host_rdata_i    (trace_host_rdata),
      .lane_host_irq_change_i(lane_host_irq_change),
      .irq_o                 (irq_o)
  );

endmodule
