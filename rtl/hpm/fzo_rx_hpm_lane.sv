// =============================================================================
// fzo_rx_hpm_lane.sv : path records and overhead pipeline of one lane
// =============================================================================

module fzo_rx_hpm_lane
  import fzo_pkg::*;
  import fzo_rx_hpm_pkg::*;
  import fzo_trace_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    parameter  int unsigned LANE      = 0,
    localparam int unsigned WORD_NUM  = STS_NUM / 4,
    localparam int unsigned WORD_IW   = $clog2(WORD_NUM),
    localparam int unsigned ENTRY_NUM = STS_NUM / 3,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    // stream byte of this lane, stage 1
    input logic           top_lane_init_i,
    input logic           top_lane_next_valid_i,
    input fzo_word_idx_t  top_lane_next_word_i,
    input logic           top_lane_valid_q1_i,
    input logic           top_lane_pos0_q1_i,
    input fzo_word_idx_t  top_lane_word_q1_i,
    input fzo_byte_t      top_lane_byte_q1_i,
    input fzo_lane_mark_t top_lane_mark_q1_i,

    // B3 check of this lane, stage 2
    input fzo_byte_t b3_lane_diff_q2_i,
    input logic      b3_lane_ok_q2_i,

    // configuration table
    input  logic                   host_lane_cfg_write_i,
    input  logic     [ENTRY_W-1:0] host_lane_cfg_entry_i,
    input  hpm_cfg_t               host_lane_cfg_wdata_i,
    output hpm_cfg_t               lane_host_cfg_rdata_o,

    // channel clears posted for the entries of this lane
    input logic [ENTRY_NUM-1:0] top_lane_clear_i,

    // trace memory, access in stage 3, store and swap in stage 4
    output logic                        lane_trace_valid_o,
    output logic      [    ENTRY_W-1:0] lane_trace_entry_o,
    output logic      [TRACE_POS_W-1:0] lane_trace_pos_o,
    input  fzo_byte_t                   trace_lane_exp_i,
    input  fzo_byte_t                   trace_lane_acc_i,
    input  fzo_byte_t                   trace_lane_cand_i,
    output logic                        lane_trace_store_o,
    output fzo_byte_t                   lane_trace_byte_o,
    output logic                        lane_trace_swap_o,

    // path record read
    input  logic                   host_lane_rec_req_i,
    input  logic     [ENTRY_W-1:0] host_lane_rec_entry_i,
    output logic                   lane_host_rec_ack_o,
    output hpm_rec_t               lane_host_rec_rdata_o,

    output fzo_event_t               lane_dcpm_event_o,
    output logic       [IRQ_NUM-1:0] lane_irq_change_o,
    output logic                     init_busy_o
);

  localparam int unsigned REC_W = $bits(hpm_rec_t);

  // Record banks, two by entry parity or, with an odd word count, one per
  // word. There an STS-1 entry keeps its word as its bank and a group head
  // entry follows it at the word of its head slot.
  localparam int unsigned BANKS = (WORD_NUM % 2 == 0) ? 2 : WORD_NUM;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned MEM_DEPTH = (BANKS == 2) ? ENTRY_NUM : 2 << WORD_IW;
  localparam int unsigned MEM_AW = $clog2(MEM_DEPTH);

  function automatic logic [MEM_AW-1:0] mem_addr(logic [ENTRY_W-1:0] entry);
    if (BANKS == 2) begin
      return MEM_AW'(entry);
    end
    if (32'(entry) >= WORD_NUM) begin
      return MEM_AW'({1'b1, WORD_IW'(32'(entry) - WORD_NUM)});
    end
    return MEM_AW'(entry);
  endfunction

  function automatic logic [BANK_W-1:0] bank_after(logic [BANK_W-1:0] bank, int unsigned step);
    int unsigned sum;
    sum = 32'(bank) + step;
    return BANK_W'((sum >= BANKS) ? sum - BANKS : sum);
  endfunction

  // ===========================================================================
  // Stage 1: event decode
  // ===========================================================================

  fzo_slot_t                    slot_q1;
  fzo_path_t                    h3_path_q1;
  logic                         poh_hit_q1;
  hpm_ev_e                      ev_q1;
  fzo_path_t                    ev_path_q1;
  logic                         ev_fire_q1;
  logic                         rd_ready;
  hpm_cfg_t                     cfg_q1;
  hpm_cfg_t                     cfg_q       [ENTRY_NUM];
  logic           [ENTRY_W-1:0] entry_q1;
  logic                         wb_valid_q5;
  logic           [ENTRY_W-1:0] wb_entry_q5;

  fzo_lane_mark_t               mark_q1;
  assign mark_q1 = top_lane_mark_q1_i;
  assign slot_q1 = SLOT_W'({top_lane_word_q1_i, LANE_W'(LANE)});

  // H3 and payload position 0 of an STS-1 or of a group head
  logic                head_q1;
  logic                rep_q1;
  logic                h3_q1;
  logic [WORD_NUM-1:0] pj_inc_q;
  logic [WORD_NUM-1:0] pj_dec_q;
  logic [ WORD_IW-1:0] word_q1;

  assign word_q1 = WORD_IW'(top_lane_word_q1_i);

  assign head_q1 = !mark_q1.conc_member
                 && (mark_q1.conc == CONC_1 || slot_q1 < SLOT_W'(STS_NUM / 3));
  assign h3_path_q1 = (mark_q1.conc == CONC_1) ? PATH_W'(slot_q1) : PATH_W'(STS_NUM + slot_q1);
  assign h3_q1 = top_lane_valid_q1_i && mark_q1.hptr && mark_q1.hptr_idx == 2'd2 && head_q1;

  // Justifications wait from H3 for the pointer report at position 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pj_inc_q <= '0;
      pj_dec_q <= '0;
    end else if (h3_q1) begin
      pj_inc_q[word_q1] <= mark_q1.ptr_inc;
      pj_dec_q[word_q1] <= mark_q1.ptr_dec;
    end
  end

  // VC-3 of a TU-3, reported at the TU-3 H3
  logic                tu3_q1;
  logic                lo_poh_q1;
  logic                ho_poh_q1;
  logic                lo_rep_q1;
  logic                ho_rep_q1;
  logic                lo_ev_q1;
  logic                lo_inc_q1;
  logic                lo_dec_q1;
  logic                tu3_h3_q1;
  logic [WORD_NUM-1:0] lo_defer_q;
  logic [WORD_NUM-1:0] ho_defer_q;
  logic [WORD_NUM-1:0] lo_inc_q;
  logic [WORD_NUM-1:0] lo_dec_q;

  assign tu3_q1 = mark_q1.conc == CONC_3C && {1'b0, mark_q1.path} < (PATH_W + 1)'(STS_NUM);
  assign tu3_h3_q1 = top_lane_valid_q1_i && tu3_q1 && mark_q1.vbyte && mark_q1.vbyte_idx == 2'd2;

  assign poh_hit_q1 = top_lane_valid_q1_i && mark_q1.poh_row <= POH_G1
                    && (mark_q1.hopoh || (mark_q1.lopoh && tu3_q1))
                    && mark_q1.path[LANE_W-1:0] == LANE_W'(LANE)
                    && {1'b0, mark_q1.path} < (PATH_W + 1)'(STS_NUM * 4 / 3);
  assign lo_poh_q1 = poh_hit_q1 && mark_q1.lopoh;
  assign ho_poh_q1 = poh_hit_q1 && !mark_q1.lopoh;

  assign ho_rep_q1 = top_lane_valid_q1_i && head_q1 && (top_lane_pos0_q1_i || ho_defer_q[word_q1]);
  assign lo_rep_q1 = top_lane_valid_q1_i && tu3_q1 && (tu3_h3_q1 || lo_defer_q[word_q1]);

  // TUG-3 0 shares the AU-4 head slot, so its H3 or a POH byte can fall on
  // the head's position 0. The TU-3 keeps a POH byte there and the AU-4
  // report moves to the next byte of the slot, which is an AU-4 POH byte or
  // no event. Otherwise the TU-3 report moves to TU-3 position 0.
  assign lo_ev_q1 = lo_poh_q1 || (lo_rep_q1 && !ho_poh_q1 && !ho_rep_q1);
  assign rep_q1 = lo_ev_q1 ? lo_rep_q1 : ho_rep_q1;

  assign lo_inc_q1 = tu3_h3_q1 ? mark_q1.lo_inc : lo_inc_q[word_q1];
  assign lo_dec_q1 = tu3_h3_q1 ? mark_q1.lo_dec : lo_dec_q[word_q1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_defer_q <= '0;
      ho_defer_q <= '0;
      lo_inc_q   <= '0;
      lo_dec_q   <= '0;
    end else if (top_lane_valid_q1_i) begin
      lo_defer_q[word_q1] <= lo_rep_q1 && !lo_ev_q1;
      ho_defer_q[word_q1] <= ho_rep_q1 && lo_ev_q1;
      if (tu3_h3_q1) begin
        lo_inc_q[word_q1] <= mark_q1.lo_inc;
        lo_dec_q[word_q1] <= mark_q1.lo_dec;
      end
    end
  end

  always_comb begin
    ev_q1      = EV_NONE;
    ev_path_q1 = mark_q1.path;
    if (poh_hit_q1) begin
      unique case (mark_q1.poh_row)
        POH_J1:  ev_q1 = EV_J1;
        POH_B3:  ev_q1 = EV_B3;
        POH_C2:  ev_q1 = EV_C2;
        default: ev_q1 = EV_G1;
      endcase
    end else if (rep_q1) begin
      ev_q1      = EV_PTR;
      ev_path_q1 = lo_ev_q1 ? mark_q1.path : h3_path_q1;
    end
  end

  assign entry_q1 = ENTRY_W'(ev_path_q1 >> LANE_W);

  // ===========================================================================
  // Scrub
  // ===========================================================================

  // The scrub reads in idle cycles only, at most once in SCRUB_GAP cycles and
  // never while a host record read waits, so the host still finds quiet bank
  // cycles. Its bank differs from the read accepted in the previous cycle and
  // from the bank of the next word, which may carry an event, so reads of
  // consecutive cycles keep changing banks.
  localparam int unsigned HALF_NUM = (BANKS == 2) ? ENTRY_NUM / 2 : 2;
  localparam int unsigned HALF_W = $clog2(HALF_NUM);
  localparam int unsigned SCRUB_GAP = 4;
  localparam int unsigned GAP_W = $clog2(SCRUB_GAP);

  logic [  GAP_W-1:0]             scrub_gap_q;
  logic [  BANKS-1:0][HALF_W-1:0] scrub_ptr_q;
  logic [ BANK_W-1:0]             scrub_turn_q;
  logic                           rd_fire_prev_q;
  logic [ BANK_W-1:0]             rd_bank_prev_q;
  logic [ BANK_W-1:0]             next_bank;
  logic [  BANKS-1:0]             scrub_allowed;
  logic [  BANKS-1:0][HALF_W-1:0] scrub_last;
  logic                           scrub_req;
  logic [ BANK_W-1:0]             scrub_bank;
  logic [ENTRY_W-1:0]             scrub_entry;
  logic                           scrub_fire_q1;
  logic                           rd_valid;
  logic                           rd_fire;
  logic [ENTRY_W-1:0]             rd_entry;
  logic [ MEM_AW-1:0]             rd_addr;

  assign next_bank = BANK_W'(top_lane_next_word_i);

  // Banks are tried from the turn upwards
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      scrub_allowed[b] = !(rd_fire_prev_q && rd_bank_prev_q == BANK_W'(b))
                       && !(top_lane_next_valid_i && next_bank == BANK_W'(b));
      scrub_last[b] = HALF_W'(HALF_NUM - 1);
      if (BANKS != 2 && b >= int'(ENTRY_NUM - WORD_NUM)) begin
        scrub_last[b] = '0;
      end
    end
    scrub_bank = bank_after(scrub_turn_q, 1);
    for (int i = BANKS - 1; i >= 0; i--) begin
      if (scrub_allowed[bank_after(scrub_turn_q, i)]) begin
        scrub_bank = bank_after(scrub_turn_q, i);
      end
    end
    scrub_req  = !top_lane_init_i && !top_lane_valid_q1_i && |scrub_allowed
               && scrub_gap_q == '0 && !host_lane_rec_req_i;
  end

  if (BANKS == 2) begin : g_scrub_parity
    assign scrub_entry = ENTRY_W'({scrub_ptr_q[scrub_bank], scrub_bank});
  end else begin : g_scrub_word
    assign scrub_entry = (scrub_ptr_q[scrub_bank] != '0) ? ENTRY_W'(WORD_NUM) + ENTRY_W'(scrub_bank)
        : ENTRY_W'(scrub_bank);
  end

  assign ev_fire_q1    = (ev_q1 != EV_NONE) && rd_ready && !top_lane_init_i;
  assign scrub_fire_q1 = scrub_req && rd_ready;
  assign rd_valid      = ((ev_q1 != EV_NONE) || scrub_req) && !top_lane_init_i;
  assign rd_fire       = ev_fire_q1 || scrub_fire_q1;
  assign rd_entry      = top_lane_valid_q1_i ? entry_q1 : scrub_entry;
  assign rd_addr       = mem_addr(rd_entry);
  assign cfg_q1        = cfg_q[rd_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_ptr_q    <= '0;
      scrub_turn_q   <= '0;
      scrub_gap_q    <= '0;
      rd_fire_prev_q <= 1'b0;
      rd_bank_prev_q <= '0;
    end else begin
      rd_fire_prev_q <= rd_fire;
      rd_bank_prev_q <= rd_addr[BANK_W-1:0];
      if (scrub_fire_q1) begin
        scrub_gap_q <= GAP_W'(SCRUB_GAP - 1);
      end else if (scrub_gap_q != '0) begin
        scrub_gap_q <= scrub_gap_q - GAP_W'(1);
      end
      if (scrub_fire_q1) begin
        scrub_turn_q <= bank_after(scrub_bank, 1);
        if (scrub_ptr_q[scrub_bank] == scrub_last[scrub_bank]) begin
          scrub_ptr_q[scrub_bank] <= '0;
        end else begin
          scrub_ptr_q[scrub_bank] <= scrub_ptr_q[scrub_bank] + HALF_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Pending clears
  // ===========================================================================

  // A clear waits in clear_pend_q until the next accepted read of the entry.
  // A scrub that takes it leaves clear_fly_q set until its writeback, so a
  // real read that cancels the scrub applies the clear as well.
  logic [ENTRY_NUM-1:0] clear_pend_q;
  logic [ENTRY_NUM-1:0] clear_fly_q;
  logic                 clear_q1;
  logic                 wb_scrub_q5;

  assign clear_q1 = clear_pend_q[rd_entry] || clear_fly_q[rd_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pend_q <= '0;
      clear_fly_q  <= '0;
    end else begin
      for (int e = 0; e < ENTRY_NUM; e++) begin
        if (top_lane_clear_i[e]) begin
          clear_pend_q[e] <= 1'b1;
        end else if (rd_fire && rd_entry == ENTRY_W'(e)) begin
          clear_pend_q[e] <= 1'b0;
        end
        if (scrub_fire_q1 && clear_q1 && rd_entry == ENTRY_W'(e)) begin
          clear_fly_q[e] <= 1'b1;
        end else if (wb_valid_q5 && wb_scrub_q5 && wb_entry_q5 == ENTRY_W'(e)) begin
          clear_fly_q[e] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Configuration table
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRY_NUM; i++) begin
        cfg_q[i] <= CFG_RESET;
      end
    end else if (host_lane_cfg_write_i) begin
      cfg_q[host_lane_cfg_entry_i] <= host_lane_cfg_wdata_i;
    end
  end

  assign lane_host_cfg_rdata_o = cfg_q[host_lane_cfg_entry_i];

  // ===========================================================================
  // Record memory
  // ===========================================================================

  hpm_rec_t              wb_rec_q5;
  logic     [ REC_W-1:0] rec_rdata;
  logic     [ REC_W-1:0] host_rdata;
  logic                  mem_init_busy;
  logic                  rd_valid_q2;
  logic                  wb_drop;
  logic     [MEM_AW-1:0] wb_drop_entry;

  fzo_lane_mem #(
      .DEPTH     (MEM_DEPTH),
      .WIDTH     (REC_W),
      .INFLIGHT  (8),
      .INIT_VALUE('0),
      .BANKS     (BANKS),
      .FORWARD   (BANKS == 3)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (rd_valid),
      .rd_rmw_i      (1'b1),
      .rd_scrub_i    (!top_lane_valid_q1_i),
      .rd_addr_i     (rd_addr),
      .rd_ready_o    (rd_ready),
      .rd_valid_o    (rd_valid_q2),
      .rd_data_o     (rec_rdata),
      .wb_valid_i    (wb_valid_q5),
      .wb_addr_i     (mem_addr(wb_entry_q5)),
      .wb_data_i     (wb_rec_q5),
      .wb_drop_o     (wb_drop),
      .wb_drop_addr_o(wb_drop_entry),
      .host_req_i    (host_lane_rec_req_i),
      .host_write_i  (1'b0),
      .host_addr_i   (mem_addr(host_lane_rec_entry_i)),
      .host_wdata_i  ('0),
      .host_ack_o    (lane_host_rec_ack_o),
      .host_rdata_o  (host_rdata),
      .init_busy_o   (mem_init_busy)
  );

  assign lane_host_rec_rdata_o = hpm_rec_t'(host_rdata);
  assign init_busy_o           = mem_init_busy;

  // ===========================================================================
  // Stage 2: record read
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    hpm_ev_e            ev;
    logic               clear;
    logic               rep;
    logic [ENTRY_W-1:0] entry;
    fzo_path_t          path;
    fzo_byte_t          data;
    hpm_cfg_t           cfg;
    fzo_conc_e          conc;
    fzo_ptr_state_e     ptr_state;
    logic               srv_fail;
    logic               mf_valid;
    logic               ptr_inc;
    logic               ptr_dec;
  } ev_info_t;

  ev_info_t ev_q2;
  ev_info_t ev_q3;
  ev_info_t ev_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q2 <= '0;
    end else begin
      ev_q2.valid <= rd_fire;
      if (rd_fire) begin
        ev_q2.ev        <= ev_fire_q1 ? ev_q1 : EV_SCRUB;
        ev_q2.clear     <= clear_q1;
        ev_q2.rep       <= ev_fire_q1 && rep_q1;
        ev_q2.entry     <= rd_entry;
        ev_q2.path      <= ev_path_q1;
        ev_q2.data      <= top_lane_byte_q1_i;
        ev_q2.cfg       <= cfg_q1;
        ev_q2.conc      <= mark_q1.conc;
        ev_q2.ptr_state <= lo_ev_q1 ? mark_q1.lo_ptr_state : mark_q1.ptr_state;
        ev_q2.srv_fail  <= lo_ev_q1 ? mark_q1.lo_srv_fail : mark_q1.ho_srv_fail;
        ev_q2.mf_valid  <= mark_q1.mf_valid;
        ev_q2.ptr_inc   <= lo_ev_q1 ? lo_inc_q1 : pj_inc_q[word_q1];
        ev_q2.ptr_dec   <= lo_ev_q1 ? lo_dec_q1 : pj_dec_q[word_q1];
      end
    end
  end

  // ===========================================================================
  // Stage 3: update and trace access
  // ===========================================================================

  hpm_rec_t  rec_q3;
  fzo_byte_t b3_diff_q3;
  logic      b3_ok_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q3 <= '0;
    end else begin
      ev_q3.valid <= ev_q2.valid;
      if (ev_q2.valid) begin
        ev_q3 <= ev_q2;
      end
    end
  end

  // record and B3 data need no reset, each is qualified by ev_q3.valid
  always_ff @(posedge clk) begin
    if (ev_q2.valid) begin
      rec_q3     <= hpm_rec_t'(rec_rdata);
      b3_diff_q3 <= b3_lane_diff_q2_i;
      b3_ok_q3   <= b3_lane_ok_q2_i;
    end
  end

  hpm_rec_t                   rec_upd_q3;
  fzo_cnt_t                   rei_q3;
  logic                       bip_valid_q3;
  fzo_cnt_t                   bip_err_q3;
  logic                       j1_store_q3;
  logic     [TRACE_POS_W-1:0] j1_at_q3;
  logic                       j1_end_q3;
  logic                       j1_crc_bad_q3;

  fzo_rx_hpm_upd u_upd (
      .ev_i        (ev_q3.ev),
      .rec_i       (rec_q3),
      .byte_i      (ev_q3.data),
      .cfg_i       (ev_q3.cfg),
      .sdh_i       (sdh_i),
      .b3_diff_i   (b3_diff_q3),
      .b3_ok_i     (b3_ok_q3),
      .conc_i      (ev_q3.conc),
      .clear_i     (ev_q3.clear),
      .rec_o       (rec_upd_q3),
      .rei_o       (rei_q3),
      .bip_valid_o (bip_valid_q3),
      .bip_err_o   (bip_err_q3),
      .j1_store_o  (j1_store_q3),
      .j1_at_o     (j1_at_q3),
      .j1_end_o    (j1_end_q3),
      .j1_crc_bad_o(j1_crc_bad_q3)
  );

  assign lane_trace_valid_o = ev_q3.valid && j1_store_q3;
  assign lane_trace_entry_o = ev_q3.entry;
  assign lane_trace_pos_o   = j1_at_q3;

  // ===========================================================================
  // Stage 4: trace compare and record
  // ===========================================================================

  hpm_rec_t                    rec_q4;
  fzo_cnt_t                    rei_q4;
  logic                        bip_valid_q4;
  fzo_cnt_t                    bip_err_q4;
  logic                        j1_store_q4;
  logic      [TRACE_POS_W-1:0] j1_at_q4;
  logic                        j1_end_q4;
  logic                        j1_crc_bad_q4;
  hpm_def_t                    def_old_q4;
  fzo_byte_t                   c2_old_q4;
  logic                        c2_valid_old_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q4 <= '0;
    end else begin
      ev_q4.valid <= ev_q3.valid;
      if (ev_q3.valid) begin
        ev_q4 <= ev_q3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ev_q3.valid) begin
      rec_q4          <= rec_upd_q3;
      rei_q4          <= rei_q3;
      bip_valid_q4    <= bip_valid_q3;
      bip_err_q4      <= bip_err_q3;
      j1_store_q4     <= j1_store_q3;
      j1_at_q4        <= j1_at_q3;
      j1_end_q4       <= j1_end_q3;
      j1_crc_bad_q4   <= j1_crc_bad_q3;
      def_old_q4      <= rec_q3.def;
      c2_old_q4       <= rec_q3.c2_acc;
      c2_valid_old_q4 <= rec_q3.c2_valid;
    end
  end

  hpm_rec_t   rec_fin_q4;
  logic       trace_swap_q4;
  logic       trace_change_q4;

  fzo_trace_t j1_fin_q4;
  logic       tim_fin_q4;

  fzo_trace_check u_trace (
      .valid_i  (ev_q4.valid && ev_q4.ev == EV_J1),
      .tim_en_i (ev_q4.cfg.tim_en),
      .tim_i    (rec_q4.def.tim),
      .trc_i    (rec_q4.j1),
      .store_i  (j1_store_q4),
      .at_i     (j1_at_q4),
      .end_i    (j1_end_q4),
      .crc_bad_i(j1_crc_bad_q4),
      .byte_i   (ev_q4.data),
      .exp_i    (trace_lane_exp_i),
      .acc_i    (trace_lane_acc_i),
      .cand_i   (trace_lane_cand_i),
      .trc_o    (j1_fin_q4),
      .tim_o    (tim_fin_q4),
      .swap_o   (trace_swap_q4),
      .change_o (trace_change_q4)
  );

  always_comb begin
    rec_fin_q4         = rec_q4;
    rec_fin_q4.j1      = j1_fin_q4;
    rec_fin_q4.def.tim = tim_fin_q4;
  end

  assign lane_trace_store_o = ev_q4.valid && ev_q4.ev == EV_J1 && j1_store_q4;
  assign lane_trace_byte_o  = ev_q4.data;
  assign lane_trace_swap_o  = ev_q4.valid && trace_swap_q4;

  // ===========================================================================
  // Stage 5: writeback and event record
  // ===========================================================================

  fzo_event_t                event_d;
  fzo_event_t                event_q5;
  logic        [IRQ_NUM-1:0] change_d;
  logic        [IRQ_NUM-1:0] change_q5;
  fzo_defect_t               defect_d;

  always_comb begin
    defect_d               = '0;
    defect_d[DEF_HP_AIS]   = ev_q4.ptr_state inside {PTR_AIS, PTR_AISC};
    defect_d[DEF_HP_LOP]   = ev_q4.ptr_state inside {PTR_LOP, PTR_LOPC};
    defect_d[DEF_HP_INIT]  = ev_q4.ptr_state == PTR_INIT;
    defect_d[DEF_HP_SRV]   = ev_q4.srv_fail;
    defect_d[DEF_HP_LOM]   = ev_q4.cfg.lom_en && !ev_q4.mf_valid;
    defect_d[DEF_HP_UNEQ]  = rec_fin_q4.def.uneq;
    defect_d[DEF_HP_PLM]   = rec_fin_q4.def.plm;
    defect_d[DEF_HP_TIM]   = rec_fin_q4.def.tim;
    defect_d[DEF_HP_VCAIS] = rec_fin_q4.def.vcais;
    defect_d[DEF_HP_PDI]   = rec_fin_q4.def.pdi;
    defect_d[DEF_HP_RDI]   = rec_fin_q4.def.rdi;
    defect_d[DEF_HP_RDIS]  = rec_fin_q4.def.rdis;
    defect_d[DEF_HP_RDIC]  = rec_fin_q4.def.rdic;
    defect_d[DEF_HP_RDIP]  = rec_fin_q4.def.rdip;
  end

  always_comb begin
    event_d = '0;
    if (ev_q4.valid && (ev_q4.rep || ev_q4.ev == EV_G1)) begin
      event_d.valid = 1'b1;
      event_d.layer = LAYER_HP;
      event_d.chan = CHAN_W'(ev_q4.path);
      event_d.prov = '{
          erdi_en: ev_q4.cfg.erdi_en,
          plm_ais: ev_q4.cfg.plm_ais,
          uneq_ais: ev_q4.cfg.uneq_ais,
          tim_ais: ev_q4.cfg.tim_ais,
          nim: ev_q4.cfg.nim
      };
      event_d.defect = defect_d;
      if (ev_q4.rep) begin
        event_d.pj_inc = {1'b0, ev_q4.ptr_inc};
        event_d.pj_dec = {1'b0, ev_q4.ptr_dec};
      end
      if (ev_q4.ev == EV_G1) begin
        event_d.bip_valid = bip_valid_q4;
        event_d.bip_err   = bip_err_q4;
        event_d.rei_valid = 1'b1;
        event_d.rei       = rei_q4;
      end
    end
  end

  always_comb begin
    change_d = '0;
    if (ev_q4.valid) begin
      change_d[IRQ_UNEQ] = rec_fin_q4.def.uneq != def_old_q4.uneq;
      change_d[IRQ_PLM] = rec_fin_q4.def.plm != def_old_q4.plm;
      change_d[IRQ_TIM] = rec_fin_q4.def.tim != def_old_q4.tim;
      change_d[IRQ_VCAIS] = rec_fin_q4.def.vcais != def_old_q4.vcais;
      change_d[IRQ_PDI] = rec_fin_q4.def.pdi != def_old_q4.pdi;
      change_d[IRQ_RDI] = rec_fin_q4.def.rdi != def_old_q4.rdi;
      change_d[IRQ_ERDI]  = {rec_fin_q4.def.rdis, rec_fin_q4.def.rdic, rec_fin_q4.def.rdip}
                         != {def_old_q4.rdis, def_old_q4.rdic, def_old_q4.rdip};
      change_d[IRQ_C2] = rec_fin_q4.c2_acc != c2_old_q4 || rec_fin_q4.c2_valid != c2_valid_old_q4;
      change_d[IRQ_J1] = trace_change_q4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q5 <= 1'b0;
      wb_scrub_q5 <= 1'b0;
      wb_entry_q5 <= '0;
      event_q5    <= '0;
      change_q5   <= '0;
    end else begin
      wb_valid_q5 <= ev_q4.valid;
      event_q5    <= event_d;
      change_q5   <= change_d;
      if (ev_q4.valid) begin
        wb_scrub_q5 <= ev_q4.ev == EV_SCRUB;
        wb_entry_q5 <= ev_q4.entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ev_q4.valid) begin
      wb_rec_q5 <= rec_fin_q4;
    end
  end

  assign lane_dcpm_event_o = event_q5;

  // A dropped scrub writeback needs no action, the next round visits the
  // record again. Most marks are not needed.
  logic unused_mem;
  assign unused_mem = ^{rd_valid_q2, wb_drop, wb_drop_entry, mark_q1, ev_q4.conc, ev_q4.clear,
                       top_lane_next_word_i};

  assign lane_irq_change_o = change_q5;

endmodule
