// =============================================================================
// fzo_rx_hpm.sv : high-order path overhead monitor
// =============================================================================

module fzo_rx_hpm #(
    parameter int unsigned STS_NUM = 192
) (
    input logic                   clk,
    input logic                   rst_n,
    input fzo_pkg::fzo_cfg_glob_t cfg_glob_i,
    input fzo_pkg::fzo_tick_t     tick_i,

    input  fzo_pkg::fzo_clr_t                             hpi_all_clr_i,
    input  fzo_pkg::fzo_clr_t                             lpi_all_clr_i,
    input  fzo_pkg::fzo_rx_word_t                         lpi_hpm_word_i,
    output fzo_pkg::fzo_rx_word_t                         hpm_lpm_word_o,
    output fzo_pkg::fzo_event_t   [fzo_pkg::LANE_NUM-1:0] hpm_dcpm_event_o,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  init_busy_o,
    output logic                  irq_o
);

  import fzo_pkg::*;
  import fzo_rx_hpm_pkg::*;

  localparam int unsigned ENTRY_NUM = STS_NUM / 3;
  localparam int unsigned ENTRY_W = $clog2(ENTRY_NUM);
  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned GROUP_NUM = STS_NUM / 3;
  localparam int unsigned TRACE_WORD_W = $clog2(TRACE_LEN / 4);

  // ===========================================================================
  // Stream stages
  // ===========================================================================

  fzo_rx_word_t word_q1;
  fzo_rx_word_t word_q2;
  fzo_rx_word_t word_data_q1;
  fzo_rx_word_t word_data_q2;
  logic         valid_q1;
  logic         valid_q2;
  logic         sdh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      sdh_q    <= 1'b0;
    end else begin
      valid_q1 <= lpi_hpm_word_i.valid;
      valid_q2 <= valid_q1;
      sdh_q    <= cfg_glob_i.sdh;
    end
  end

  // Word data is not reset, the valid bit qualifies it
  always_ff @(posedge clk) begin
    word_data_q1 <= lpi_hpm_word_i;
    word_data_q2 <= word_data_q1;
  end

  always_comb begin
    word_q1       = word_data_q1;
    word_q1.valid = valid_q1;
    word_q2       = word_data_q2;
    word_q2.valid = valid_q2;
  end

  assign hpm_lpm_word_o = word_q2;

  // Global fields and ticks this unit does not use
  logic unused_glob;
  assign unused_glob = ^{cfg_glob_i.sec_ext, cfg_glob_i.lo_en, cfg_glob_i.dcc_en, tick_i};

  // ===========================================================================
  // B3 sums
  // ===========================================================================

  fzo_byte_t [LANE_NUM-1:0] b3_lane_diff_q2;
  logic      [LANE_NUM-1:0] b3_lane_ok_q2;

  fzo_rx_hpm_b3 #(
      .STS_NUM(STS_NUM)
  ) u_b3 (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_b3_word_q1_i (word_q1),
      .b3_lane_diff_q2_o(b3_lane_diff_q2),
      .b3_lane_ok_q2_o  (b3_lane_ok_q2)
  );

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  // CLR_STS3 clears the three own VC-3 records of the group and the record
  // of a concatenation headed by it. CLR_TUG3 clears the slot's own record.
  // CLR_VTG concerns tributaries only.
  fzo_clr_t                               hpi_clr_q;
  fzo_clr_t                               lpi_clr_q;
  logic     [PATH_NUM-1:0]                clear_path;
  logic     [LANE_NUM-1:0][ENTRY_NUM-1:0] clear_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hpi_clr_q <= '0;
      lpi_clr_q <= '0;
    end else begin
      hpi_clr_q <= hpi_all_clr_i;
      lpi_clr_q <= lpi_all_clr_i;
    end
  end

  logic hpi_clr_hit;
  logic lpi_clr_hit;

  assign hpi_clr_hit = hpi_clr_q.valid && hpi_clr_q.kind == CLR_STS3
                     && hpi_clr_q.slot < SLOT_W'(GROUP_NUM);
  assign lpi_clr_hit = lpi_clr_q.valid && lpi_clr_q.kind == CLR_TUG3
                     && lpi_clr_q.slot < SLOT_W'(STS_NUM);

  always_comb begin
    for (int p = 0; p < PATH_NUM; p++) begin
      clear_path[p] = (hpi_clr_hit && (int'(hpi_clr_q.slot) == p % GROUP_NUM && p < STS_NUM
                                       || int'(hpi_clr_q.slot) + STS_NUM == p))
                    || (lpi_clr_hit && int'(lpi_clr_q.slot) == p);
      clear_lane[p%LANE_NUM][p/LANE_NUM] = clear_path[p];
    end
  end

  logic unused_clr;
  assign unused_clr = ^{hpi_clr_q.group, lpi_clr_q.group};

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
      .ROW_BYTES(TRACE_ROW_BYTES)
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

  logic     [LANE_NUM-1:0]              host_lane_cfg_write;
  logic     [LANE_NUM-1:0][ENTRY_W-1:0] host_lane_entry;
  hpm_cfg_t                             host_lane_cfg_wdata;
  hpm_cfg_t [LANE_NUM-1:0]              lane_host_cfg_rdata;
  logic     [LANE_NUM-1:0]              host_lane_rec_req;
  logic     [LANE_NUM-1:0]              lane_host_rec_ack;
  hpm_rec_t [LANE_NUM-1:0]              lane_host_rec_rdata;
  logic     [LANE_NUM-1:0][IRQ_NUM-1:0] lane_irq_change;
  logic     [LANE_NUM-1:0]              lane_init_busy;
  logic     [LANE_NUM-1:0]              lane_mem_busy;
  logic     [ IRQ_NUM-1:0]              lane_host_irq_change;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    fzo_rx_hpm_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .sdh_i                (sdh_q),
        .top_lane_init_i      (init_busy_o),
        .top_lane_next_valid_i(lpi_hpm_word_i.valid),
        .top_lane_next_word_i (lpi_hpm_word_i.word_idx),
        .top_lane_valid_q1_i  (word_q1.valid),
        .top_lane_pos0_q1_i   (word_q1.row == ROW_W'(3) && word_q1.col == COL_W'(3)),
        .top_lane_word_q1_i   (word_q1.word_idx),
        .top_lane_byte_q1_i   (word_q1.data[DATA_W-1-BYTE_W*l-:BYTE_W]),
        .top_lane_mark_q1_i   (word_q1.mark[l]),
        .b3_lane_diff_q2_i    (b3_lane_diff_q2[l]),
        .b3_lane_ok_q2_i      (b3_lane_ok_q2[l]),
        .host_lane_cfg_write_i(host_lane_cfg_write[l]),
        .host_lane_cfg_entry_i(host_lane_entry[l]),
        .host_lane_cfg_wdata_i(host_lane_cfg_wdata),
        .lane_host_cfg_rdata_o(lane_host_cfg_rdata[l]),
        .top_lane_clear_i     (clear_lane[l]),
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
        .host_lane_rec_entry_i(host_lane_entry[l]),
        .lane_host_rec_ack_o  (lane_host_rec_ack[l]),
        .lane_host_rec_rdata_o(lane_host_rec_rdata[l]),
        .lane_dcpm_event_o    (hpm_dcpm_event_o[l]),
        .lane_irq_change_o    (lane_irq_change[l]),
        .init_busy_o          (lane_mem_busy[l])
    );
  end

  // A lane is busy while its records or the trace memory are swept
  always_comb begin
    lane_init_busy = lane_mem_busy | {LANE_NUM{trace_init_busy}};
  end

  always_comb begin
    lane_host_irq_change = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      lane_host_irq_change = lane_host_irq_change | lane_irq_change[l];
    end
  end

  assign init_busy_o = |lane_init_busy;

  // ===========================================================================
  // Host window
  // ===========================================================================

  fzo_rx_hpm_host #(
      .STS_NUM(STS_NUM)
  ) u_host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .win_req_i             (win_req_i),
      .win_rsp_o             (win_rsp_o),
      .init_busy_i           (init_busy_o),
      .host_lane_cfg_write_o (host_lane_cfg_write),
      .host_lane_entry_o     (host_lane_entry),
      .host_lane_cfg_wdata_o (host_lane_cfg_wdata),
      .lane_host_cfg_rdata_i (lane_host_cfg_rdata),
      .host_trace_req_o      (host_trace_req),
      .host_trace_write_o    (host_trace_write),
      .host_trace_acc_o      (host_trace_acc),
      .host_trace_lane_o     (host_trace_lane),
      .host_trace_entry_o    (host_trace_entry),
      .host_trace_word_o     (host_trace_word),
      .host_trace_wdata_o    (host_trace_wdata),
      .trace_host_ack_i      (trace_host_ack),
      .trace_host_rdata_i    (trace_host_rdata),
      .host_lane_rec_req_o   (host_lane_rec_req),
      .lane_host_rec_ack_i   (lane_host_rec_ack),
      .lane_host_rec_rdata_i (lane_host_rec_rdata),
      .lane_host_irq_change_i(lane_host_irq_change),
      .irq_o                 (irq_o)
  );

endmodule
