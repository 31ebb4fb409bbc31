// =============================================================================
// fzo_rx_lpi.sv : low-order pointer interpreter
// =============================================================================

module fzo_rx_lpi
  import fzo_pkg::*;
  import fzo_rx_lpi_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic          clk,
    input logic          rst_n,
    // The unit reads only the standard bit and counts no time.
    // verilator lint_off UNUSEDSIGNAL
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,
    // verilator lint_on UNUSEDSIGNAL

    input  fzo_rx_word_t hpi_lpi_word_i,
    output fzo_rx_word_t lpi_hpm_word_o,
    output fzo_clr_t     lpi_all_clr_o,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);

  localparam int unsigned WORD_NUM = STS_NUM / 4;
  localparam int unsigned WORD_IW = $clog2(WORD_NUM);
  localparam int unsigned DELAY = 5;

  // ===========================================================================
  // Stream delay
  // ===========================================================================

  fzo_rx_word_t word_q1;
  fzo_rx_word_t word_q  [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q1 <= '0;
      for (int i = 0; i < DELAY; i++) begin
        word_q[i] <= '0;
      end
    end else begin
      word_q1   <= hpi_lpi_word_i;
      word_q[0] <= word_q1;
      for (int i = 1; i < DELAY; i++) begin
        word_q[i] <= word_q[i-1];
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                       vote;
  logic                       ss_check;
  lpi_struct_t [ STS_NUM-1:0] slot_cfg;
  fzo_slot_t                  host_slot;
  lpi_struct_t [LANE_NUM-1:0] host_act;
  lpi_mf_t     [LANE_NUM-1:0] host_mf;
  logic        [LANE_NUM-1:0] host_lane_req;
  logic        [ WORD_IW-1:0] host_lane_word;
  lpi_tslot_t                 host_lane_tslot;
  logic        [LANE_NUM-1:0] lane_host_ack;
  lpi_rec_t    [LANE_NUM-1:0] lane_host_rec;
  logic        [LANE_NUM-1:0] lane_host_pend;
  logic        [LANE_NUM-1:0] lop_change;
  logic        [LANE_NUM-1:0] ais_change;
  logic        [LANE_NUM-1:0] lom_change;
  logic        [LANE_NUM-1:0] any_lom;
  logic        [LANE_NUM-1:0] lane_init_busy;

  fzo_rx_lpi_regs #(
      .STS_NUM(STS_NUM)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .win_req_i        (win_req_i),
      .win_rsp_o        (win_rsp_o),
      .vote_o           (vote),
      .ss_check_o       (ss_check),
      .slot_cfg_o       (slot_cfg),
      .host_slot_o      (host_slot),
      .host_act_i       (host_act[host_slot[LANE_W-1:0]]),
      .host_mf_i        (host_mf[host_slot[LANE_W-1:0]]),
      .host_lane_req_o  (host_lane_req),
      .host_lane_word_o (host_lane_word),
      .host_lane_tslot_o(host_lane_tslot),
      .lane_host_ack_i  (lane_host_ack),
      .lane_host_rec_i  (lane_host_rec),
      .lane_host_pend_i (lane_host_pend),
      .lop_change_i     (|lop_change),
      .ais_change_i     (|ais_change),
      .lom_change_i     (|lom_change),
      .any_lom_i        (|any_lom),
      .init_busy_i      (init_busy_o),
      .irq_o            (irq_o)
  );

  assign init_busy_o = |lane_init_busy;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic      [LANE_NUM-1:0]                 clr_change;
  fzo_slot_t [LANE_NUM-1:0]                 clr_slot;
  logic      [LANE_NUM-1:0][CLR_MASK_W-1:0] clr_mask;
  lpi_mark_t [LANE_NUM-1:0]                 lane_mark;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    fzo_slot_t                    cfg_slot;
    fzo_slot_t                    cfg_head;
    lpi_pos_t                     byte_q2;
    logic      [TRIB_PER_STS-1:0] pend_mask;

    fzo_rx_lpi_pos #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_pos (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .top_lane_valid_q1_i    (word_q1.valid),
        .top_lane_row_q1_i      (word_q1.row),
        .top_lane_col_q1_i      (word_q1.col),
        .top_lane_word_q1_i     (word_q1.word_idx),
        .top_lane_byte_q1_i     (word_q1.data[DATA_W-1-BYTE_W*l-:BYTE_W]),
        .top_lane_mark_q1_i     (word_q1.mark[l]),
        .pos_regs_slot_q1_o     (cfg_slot),
        .pos_regs_head_q1_o     (cfg_head),
        .regs_pos_slot_cfg_q1_i (slot_cfg[cfg_slot]),
        .regs_pos_head_cfg_q1_i (slot_cfg[cfg_head]),
        .pos_lane_byte_q2_o     (byte_q2),
        .pos_all_change_q2_o    (clr_change[l]),
        .pos_all_slot_q2_o      (clr_slot[l]),
        .pos_all_clr_mask_q2_o  (clr_mask[l]),
        .pos_lane_pend_mask_q2_o(pend_mask),
        .pos_regs_lom_change_o  (lom_change[l]),
        .host_word_i            (WORD_IW'(host_slot >> LANE_W)),
        .pos_host_act_o         (host_act[l]),
        .pos_host_mf_o          (host_mf[l]),
        .pos_host_any_lom_o     (any_lom[l])
    );

    fzo_rx_lpi_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .sdh_i                  (cfg_glob_i.sdh),
        .vote_i                 (vote),
        .ss_check_i             (ss_check),
        .pos_lane_byte_q2_i     (byte_q2),
        .pos_lane_change_q2_i   (clr_change[l]),
        .pos_lane_pend_mask_q2_i(pend_mask),
        .lane_top_mark_q6_o     (lane_mark[l]),
        .host_lane_req_i        (host_lane_req[l]),
        .host_lane_word_i       (host_lane_word),
        .host_lane_tslot_i      (host_lane_tslot),
        .lane_host_ack_o        (lane_host_ack[l]),
        .lane_host_rec_o        (lane_host_rec[l]),
        .lane_host_pend_o       (lane_host_pend[l]),
        .lane_regs_lop_change_o (lop_change[l]),
        .lane_regs_ais_change_o (ais_change[l]),
        .init_busy_o            (lane_init_busy[l])
    );
  end

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  fzo_rx_lpi_clr #(
      .STS_NUM(STS_NUM)
  ) u_clr (
      .clk             (clk),
      .rst_n           (rst_n),
      .pos_clr_change_i(clr_change),
      .pos_clr_slot_i  (clr_slot),
      .pos_clr_mask_i  (clr_mask),
      .lpi_all_clr_o   (lpi_all_clr_o)
  );

  // ===========================================================================
  // Output word
  // ===========================================================================

  always_comb begin
    lpi_hpm_word_o = word_q[DELAY-1];
    for (int l = 0; l < LANE_NUM; l++) begin
      if (lane_mark[l].drive) begin
        lpi_hpm_word_o.mark[l].mf_phase     = lane_mark[l].mf_phase;
        lpi_hpm_word_o.mark[l].mf_valid     = lane_mark[l].mf_valid;
        lpi_hpm_word_o.mark[l].vbyte        = lane_mark[l].vbyte;
        lpi_hpm_word_o.mark[l].vbyte_idx    = lane_mark[l].vbyte_idx;
        lpi_hpm_word_o.mark[l].vt_spe       = lane_mark[l].vt_spe;
        lpi_hpm_word_o.mark[l].lo_start     = lane_mark[l].lo_start;
        lpi_hpm_word_o.mark[l].lo_type      = lane_mark[l].lo_type;
        lpi_hpm_word_o.mark[l].trib         = lane_mark[l].trib;
        lpi_hpm_word_o.mark[l].lo_ptr_state = lane_mark[l].lo_ptr_state;
        lpi_hpm_word_o.mark[l].lo_inc       = lane_mark[l].lo_inc;
        lpi_hpm_word_o.mark[l].lo_dec       = lane_mark[l].lo_dec;
        lpi_hpm_word_o.mark[l].lo_ndf       = lane_mark[l].lo_ndf;
        lpi_hpm_word_o.mark[l].lo_srv_fail  = lane_mark[l].lo_srv_fail;
        lpi_hpm_word_o.mark[l].lopoh        = lane_mark[l].lopoh;
        if (lane_mark[l].lopoh) begin
          lpi_hpm_word_o.mark[l].poh_row = lane_mark[l].poh_row;
        end
        if (lane_mark[l].own_path) begin
          lpi_hpm_word_o.mark[l].path = PATH_W'({word_q[DELAY-1].word_idx, LANE_W'(l)});
        end
      end
    end
  end

endmodule
