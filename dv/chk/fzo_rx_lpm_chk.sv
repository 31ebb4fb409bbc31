// =============================================================================
// fzo_rx_lpm_chk.sv : low-order path monitor assertions
// =============================================================================

module fzo_rx_lpm_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input fzo_pkg::fzo_rx_word_t                         hpm_lpm_word_i,
    input fzo_pkg::fzo_rx_word_t                         lpm_es_word_o,
    input fzo_pkg::fzo_event_t   [fzo_pkg::LANE_NUM-1:0] lpm_dcpm_event_o,
    input fzo_pkg::fzo_trib_t    [fzo_pkg::LANE_NUM-1:0] lpm_dcpm_ais_trib_o,
    input fzo_pkg::fzo_win_req_t                         win_req_i,
    input fzo_pkg::fzo_win_rsp_t                         win_rsp_o,
    input logic                                          init_busy_o,
    input logic                                          irq_o,

    // record update of each lane, stage 4
    input logic                     [fzo_pkg::LANE_NUM-1:0] upd_valid_i,
    input logic                                             sdh_i,
    input fzo_rx_lpm_pkg::lpm_ev_t  [fzo_pkg::LANE_NUM-1:0] upd_ev_i,
    input fzo_rx_lpm_pkg::lpm_rec_t [fzo_pkg::LANE_NUM-1:0] upd_old_i,
    input fzo_rx_lpm_pkg::lpm_rec_t [fzo_pkg::LANE_NUM-1:0] upd_new_i,
    input logic                     [fzo_pkg::LANE_NUM-1:0] upd_clear_i,
    input fzo_rx_lpm_pkg::lpm_info_t [fzo_pkg::LANE_NUM-1:0] upd_info_i,
    input fzo_rx_lpm_pkg::lpm_cfg_t  [fzo_pkg::LANE_NUM-1:0] upd_cfg_i,

    // record reads and writebacks of each lane, with the registered clears
    input fzo_pkg::fzo_clr_t                         hpi_clr_i,
    input fzo_pkg::fzo_clr_t                         lpi_clr_i,
    input logic              [fzo_pkg::LANE_NUM-1:0] rd_fire_i,
    input logic              [fzo_pkg::LANE_NUM-1:0] rd_real_i,
    input logic              [fzo_pkg::LANE_NUM-1:0] rd_clear_i,
    input logic [fzo_pkg::LANE_NUM-1:0][15:0]        rd_entry_i,
    input logic              [fzo_pkg::LANE_NUM-1:0] wb_valid_i,
    input logic              [fzo_pkg::LANE_NUM-1:0] wb_scrub_i,
    input logic              [fzo_pkg::LANE_NUM-1:0] wb_drop_i,
    input logic [fzo_pkg::LANE_NUM-1:0][15:0]        wb_entry_i,

    // trace stage of each lane, stage 5
    input logic                     [fzo_pkg::LANE_NUM-1:0] trace_swap_i,
    input logic                     [fzo_pkg::LANE_NUM-1:0] trace_crc_bad_i,
    input fzo_rx_lpm_pkg::lpm_rec_t [fzo_pkg::LANE_NUM-1:0] trace_rec_i,

    // trace memory host port and registered candidate store
    input logic                                             host_trace_req_i,
    input logic                     [                 63:0] host_trace_cmd_i,
    input logic                                             trace_host_ack_i,
    input logic                     [fzo_pkg::LANE_NUM-1:0] trace_read_i,
    input logic [fzo_pkg::LANE_NUM-1:0][15:0]               trace_read_addr_i,
    input logic                     [fzo_pkg::LANE_NUM-1:0] trace_store_i,
    input logic [fzo_pkg::LANE_NUM-1:0][15:0]               trace_store_addr_i
);

  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;

  localparam int unsigned TRIB_NUM = STS_NUM * TRIB_PER_STS;

  logic [2:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 3'h7) begin
      since_reset_q <= since_reset_q + 3'd1;
    end
  end

  // ===========================================================================
  // Host window
  // ===========================================================================

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.ack |=> !win_rsp_o.ack)
  else $error("ack held for more than one cycle");

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.ack |-> win_req_i.req)
  else $error("ack without a request");

  // ===========================================================================
  // Stream, AIS lookup and records
  // ===========================================================================

  // Only the data of tributary bytes may change, and only to all ones
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_stream
    a_marks_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset_q > 3'd4 |-> lpm_es_word_o.valid == $past(
        hpm_lpm_word_i.valid, 4
    ) && (!lpm_es_word_o.valid || lpm_es_word_o.mark[l] == $past(
        hpm_lpm_word_i.mark[l], 4
    )))
    else $error("stream marks changed on lane %0d", l);

    a_data_kept_or_ais :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset_q > 3'd4 && lpm_es_word_o.valid |->
        lpm_es_word_o.data[DATA_W-1-BYTE_W*l-:BYTE_W] == $past(
        hpm_lpm_word_i.data[DATA_W-1-BYTE_W*l-:BYTE_W], 4
    ) || (lpm_es_word_o.data[DATA_W-1-BYTE_W*l-:BYTE_W] == 8'hFF
          && lpm_es_word_o.mark[l].lo_ptr_state != PTR_INIT))
    else $error("stream data changed on lane %0d", l);

    a_lookup_trib :
    assert property (@(posedge clk) disable iff (!rst_n)
        since_reset_q > 3'd1 |-> lpm_dcpm_ais_trib_o[l] == $past(hpm_lpm_word_i.mark[l].trib))
    else $error("AIS lookup of lane %0d is not the tributary of its byte", l);
  end

  a_no_record_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy_o |-> !(lpm_dcpm_event_o[0].valid || lpm_dcpm_event_o[1].valid
      || lpm_dcpm_event_o[2].valid || lpm_dcpm_event_o[3].valid))
  else $error("record during initialization");

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    a_record_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        lpm_dcpm_event_o[l].valid |-> lpm_dcpm_event_o[l].layer == LAYER_LP
        && lpm_dcpm_event_o[l].chan < CHAN_W'(TRIB_NUM))
    else $error("malformed record on lane %0d", l);

    a_record_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        lpm_dcpm_event_o[l].valid |-> (lpm_dcpm_event_o[l].chan / TRIB_PER_STS) % LANE_NUM == l)
    else $error("record on the wrong lane %0d", l);

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        lpm_dcpm_event_o[l].valid |-> lpm_dcpm_event_o[l].bip_err <= CNT_W'(7)
        && lpm_dcpm_event_o[l].rei <= CNT_W'(7)
        && (lpm_dcpm_event_o[l].bip_valid || lpm_dcpm_event_o[l].bip_err == '0))
    else $error("count out of range on lane %0d", l);

    a_scrub_no_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        lpm_dcpm_event_o[l].valid && lpm_dcpm_event_o[l].scrub
        |-> !lpm_dcpm_event_o[l].bip_valid && !lpm_dcpm_event_o[l].rei_valid
        && lpm_dcpm_event_o[l].pj_inc == '0 && lpm_dcpm_event_o[l].pj_dec == '0)
    else $error("scrub record with counts on lane %0d", l);

    a_tu3_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        lpm_dcpm_event_o[l].valid && lpm_dcpm_event_o[l].lo_type == TRIB_TU3
        |-> lpm_dcpm_event_o[l].chan % CHAN_W'(TRIB_PER_STS) == '0
        && !lpm_dcpm_event_o[l].bip_valid && !lpm_dcpm_event_o[l].rei_valid)
    else $error("TU-3 record off its channel or with counts on lane %0d", l);
  end

  // ===========================================================================
  // Persistence machines of every record update
  // ===========================================================================

  logic [RDI_CNT_W-1:0] rdi_persist;
  assign rdi_persist = sdh_i ? RDI_PERSIST_SDH : RDI_PERSIST_SONET;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_upd
    lpm_rec_t rec_old;
    lpm_rec_t rec_new;
    lpm_ev_t  ev;
    logic     valid;

    assign rec_old = upd_clear_i[l] ? '0 : upd_old_i[l];
    assign rec_new = upd_new_i[l];
    assign ev      = upd_ev_i[l];
    assign valid   = upd_valid_i[l];

    a_label_accept_persists :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && (rec_new.label_acc != rec_old.label_acc || rec_new.label_ok != rec_old.label_ok)
        |-> ev.v5 && rec_new.label_cnt == LABEL_PERSIST && rec_new.label_cand == rec_new.label_acc)
    else $error("V5 label accepted without persistence");

    a_ext_accept_persists :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && (rec_new.ext_acc != rec_old.ext_acc || rec_new.ext_ok != rec_old.ext_ok)
        |-> ev.k4 && rec_new.ext_cnt == LABEL_PERSIST && rec_new.ext_align)
    else $error("extended label accepted without persistence or alignment");

    a_rdi_accept_persists :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && rec_new.rdi_acc != rec_old.rdi_acc
        |-> rec_new.rdi_cnt == rdi_persist && rec_new.rdi_cand == rec_new.rdi_acc)
    else $error("RDI code accepted without persistence");

    a_label_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid |-> rec_new.label_cnt <= LABEL_PERSIST && rec_new.ext_cnt <= LABEL_PERSIST
        && rec_new.j2.cnt <= fzo_trace_pkg::MSG_PERSIST)
    else $error("count out of range");

    a_scrub_no_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ev.scrub |-> rec_new == rec_old)
    else $error("scrub changed a record other than by a clear");

    a_report_takes_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ev.rep |-> !rec_new.pend && rec_new.bip_pend == '0 && rec_new.rei_pend == '0)
    else $error("report left pending counts");

    a_trace_swap :
    assert property (@(posedge clk) disable iff (!rst_n)
        trace_swap_i[l] |-> trace_rec_i[l].j2.cnt == fzo_trace_pkg::MSG_PERSIST && trace_rec_i[l].j2.ok
        && trace_rec_i[l].j2.ref_acc && !trace_crc_bad_i[l])
    else $error("trace accepted without persistence or with a CRC error");
  end

  // ===========================================================================
  // Filter steps and counts of every record update
  // ===========================================================================

  function automatic logic [3:0] next_count(logic same, logic [3:0] count, logic [3:0] persist);
    if (!same || count == '0) return 4'd1;
    if (count >= persist) return persist;
    return count + 4'd1;
  endfunction

  // Defects of an accepted RDI code, G.783 and GR-253 ERDI-V
  function automatic logic [3:0] rdi_expect(logic [2:0] code, logic erdi);
    if (!erdi) return {code[2], 3'b000};
    case (code)
      3'b100, 3'b101, 3'b111: return 4'b1100;
      3'b110:                 return 4'b1010;
      3'b010:                 return 4'b0001;
      default:                return 4'b0000;
    endcase
  endfunction

  function automatic logic [2:0] pend_sum(logic [2:0] count, logic [1:0] add);
    logic [3:0] sum;
    sum = 4'(count) + 4'(add);
    return (sum > 4'd7) ? 3'd7 : sum[2:0];
  endfunction

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_step
    lpm_rec_t        rec_old;
    lpm_rec_t        rec_new;
    lpm_rec_t        initial_new;
    lpm_ev_t         ev;
    lpm_info_t       info;
    lpm_cfg_t        cfg;
    logic            valid;
    logic            v5_applied;
    logic            k4_applied;
    logic            erdi;
    logic      [3:0] persist;
    logic      [2:0] label;
    logic      [2:0] rdi_code;
    logic            rdi_take;
    logic            rfi_take;
    logic      [1:0] bip_count;
    logic      [2:0] rei_expect;
    logic      [2:0] bip_expect;
    logic            pend_expect;

    assign rec_old    = upd_clear_i[l] ? '0 : upd_old_i[l];
    assign rec_new    = upd_new_i[l];
    assign ev         = upd_ev_i[l];
    assign info       = upd_info_i[l];
    assign cfg        = upd_cfg_i[l];
    assign valid      = upd_valid_i[l];
    assign v5_applied = ev.v5 && !info.srv_fail;
    assign k4_applied = ev.k4 && !info.srv_fail;
    assign erdi       = !sdh_i && cfg.erdi_en;
    assign persist    = sdh_i ? 4'd5 : 4'd10;
    assign label      = info.data[3:1];
    assign rdi_code   = ev.k4 ? info.data[3:1] : {info.data[0], 2'b00};
    assign rdi_take   = (v5_applied && !erdi) || (k4_applied && erdi);
    assign rfi_take   = v5_applied && info.size == SIZE_VT15;

    // BIP-2 violations of one VC, zero for a VC that was not whole
    always_comb begin
      if (!info.whole) begin
        bip_count = '0;
      end else begin
        bip_count = {1'b0, info.bip_diff[1]} + {1'b0, info.bip_diff[0]};
      end
    end

    assign rei_expect = v5_applied ? pend_sum(
        rec_old.rei_pend, {1'b0, info.data[5]}
    ) : rec_old.rei_pend;
    assign bip_expect = v5_applied ? pend_sum(rec_old.bip_pend, bip_count) : rec_old.bip_pend;
    assign pend_expect = rec_old.pend || v5_applied;

    // The same byte applied to the initial record
    fzo_rx_lpm_upd u_initial_upd (
        .ev_i        (ev),
        .rec_i       ('0),
        .clear_i     (1'b0),
        .byte_i      (info.data),
        .cfg_i       (cfg),
        .sdh_i       (sdh_i),
        .size_i      (info.size),
        .bip_diff_i  (info.bip_diff),
        .whole_i     (info.whole),
        .srv_fail_i  (info.srv_fail),
        .rec_o       (initial_new),
        .pend_o      (),
        .bip_o       (),
        .rei_o       (),
        .j2_store_o  (),
        .j2_at_o     (),
        .j2_end_o    (),
        .j2_crc_bad_o()
    );

    a_clear_from_initial :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && upd_clear_i[l] |-> rec_new == initial_new)
    else $error("cleared record of lane %0d not updated from the initial state", l);

    a_real_byte_live :
    assert property (@(posedge clk) disable iff (!rst_n) valid && !ev.scrub |-> rec_new.live)
    else $error("real byte left a record not live on lane %0d", l);

    a_label_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && v5_applied |-> rec_new.label_cand == label
        && 4'(rec_new.label_cnt) == next_count(
        rec_old.label_cand == label, 4'(rec_old.label_cnt), 4'd5
    ) && rec_new.label_acc == ((rec_new.label_cnt == 3'd5) ? label : rec_old.label_acc) &&
        rec_new.label_ok == (rec_old.label_ok || rec_new.label_cnt == 3'd5))
    else $error("label filter step wrong on lane %0d", l);

    a_label_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !v5_applied |-> rec_new.label_cand == rec_old.label_cand
        && rec_new.label_cnt == rec_old.label_cnt && rec_new.label_acc == rec_old.label_acc
        && rec_new.label_ok == rec_old.label_ok)
    else $error("label filter moved without an applied V5 on lane %0d", l);

    a_rdi_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && rdi_take |-> rec_new.rdi_cand == rdi_code
        && rec_new.rdi_cnt == next_count(
        rec_old.rdi_cand == rdi_code, rec_old.rdi_cnt, persist
    ) && rec_new.rdi_acc == ((rec_new.rdi_cnt == persist) ? rdi_code : rec_old.rdi_acc))
    else $error("RDI filter step wrong on lane %0d", l);

    a_rdi_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !rdi_take |-> rec_new.rdi_cand == rec_old.rdi_cand
        && rec_new.rdi_cnt == rec_old.rdi_cnt && rec_new.rdi_acc == rec_old.rdi_acc)
    else $error("RDI filter moved by a byte that does not carry it on lane %0d", l);

    a_rfi_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && rfi_take |-> rec_new.rfi_cand == info.data[4]
        && rec_new.rfi_cnt == next_count(
        rec_old.rfi_cand == info.data[4], rec_old.rfi_cnt, persist
    ) && rec_new.rfi_acc == ((rec_new.rfi_cnt == persist) ? info.data[4] : rec_old.rfi_acc) &&
        rec_new.def.rfi == rec_new.rfi_acc)
    else $error("RFI filter step wrong on lane %0d", l);

    a_rfi_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !rfi_take |-> rec_new.rfi_cand == rec_old.rfi_cand
        && rec_new.rfi_cnt == rec_old.rfi_cnt && rec_new.rfi_acc == rec_old.rfi_acc
        && rec_new.def.rfi == rec_old.def.rfi)
    else $error("RFI filter moved without a VT1.5 V5 on lane %0d", l);

    a_rdi_defects :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && (v5_applied || k4_applied)
        |-> {rec_new.def.rdi, rec_new.def.rdis, rec_new.def.rdic, rec_new.def.rdip}
        == rdi_expect(
        rec_new.rdi_acc, erdi
    ))
    else $error("RDI defects differ from the accepted code on lane %0d", l);

    a_path_defects_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !v5_applied && !k4_applied
        |-> {rec_new.def.rdi, rec_new.def.rdis, rec_new.def.rdic, rec_new.def.rdip,
             rec_new.def.uneq, rec_new.def.plm, rec_new.def.vcais}
        == {rec_old.def.rdi, rec_old.def.rdis, rec_old.def.rdic, rec_old.def.rdip,
            rec_old.def.uneq, rec_old.def.plm, rec_old.def.vcais})
    else $error("label or RDI defects moved without a V5 or K4 on lane %0d", l);

    a_pending_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !ev.rep && !ev.scrub |-> rec_new.pend == pend_expect
        && rec_new.rei_pend == rei_expect && rec_new.bip_pend == bip_expect)
    else $error("pending counts wrong on lane %0d", l);

    // Report and scrub of stage 4, two cycles before their event record
    logic [1:0]      rep_q;
    logic [1:0]      scrub_q;
    logic [1:0]      live_q;
    logic [1:0]      pend_q;
    logic [1:0][2:0] rei_q;
    logic [1:0][2:0] bip_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rep_q   <= '0;
        scrub_q <= '0;
        live_q  <= '0;
        pend_q  <= '0;
        rei_q   <= '0;
        bip_q   <= '0;
      end else begin
        rep_q   <= {rep_q[0], valid && ev.rep};
        scrub_q <= {scrub_q[0], valid && ev.scrub};
        live_q  <= {live_q[0], rec_old.live};
        pend_q  <= {pend_q[0], pend_expect};
        rei_q   <= {rei_q[0], rei_expect};
        bip_q   <= {bip_q[0], bip_expect};
      end
    end

    a_report_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        rep_q[1] |-> lpm_dcpm_event_o[l].valid && !lpm_dcpm_event_o[l].scrub
        && lpm_dcpm_event_o[l].rei_valid == pend_q[1]
        && lpm_dcpm_event_o[l].bip_valid == pend_q[1]
        && lpm_dcpm_event_o[l].rei == (pend_q[1] ? CNT_W'(rei_q[1]) : '0)
        && lpm_dcpm_event_o[l].bip_err == (pend_q[1] ? CNT_W'(bip_q[1]) : '0))
    else $error("report counts wrong on lane %0d", l);

    a_scrub_record_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        scrub_q[1] |-> lpm_dcpm_event_o[l].valid == live_q[1])
    else $error("scrub record of lane %0d not sent exactly for a live record", l);
  end

  // ===========================================================================
  // Channel clears of every record read
  // ===========================================================================

  // A clear is owed to the next read of each record it marks, from the cycle
  // after it is on the lane's clear input. A scrub that takes it hands it to
  // every real read of the record until the scrub's writeback, and that
  // writeback is dropped when such a read came before it.
  // An odd word count leaves a two-bit word field in the entry number
  localparam int unsigned WORD_NUM = STS_NUM / LANE_NUM;
  localparam int unsigned WORD_SPAN = (WORD_NUM % 2 == 0) ? WORD_NUM : 2 ** $clog2(WORD_NUM);
  localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_SPAN;
  localparam int unsigned CLR_GROUP_NUM = STS_NUM / 3;

  function automatic logic clear_marks(fzo_clr_t hpi, fzo_clr_t lpi, int unsigned lane,
                                       int unsigned entry);
    int unsigned k;
    int unsigned slot;
    logic        hit;
    k    = entry / WORD_SPAN;
    slot = LANE_NUM * (entry % WORD_SPAN) + lane;
    hit  = 1'b0;
    if (entry % WORD_SPAN >= WORD_NUM) return 1'b0;
    if (lpi.valid && 32'(lpi.slot) == slot) begin
      hit = (lpi.kind == CLR_TUG3) || (lpi.kind == CLR_VTG && lpi.group < 3'd7
                                      && 32'(lpi.group) == k / 4);
    end
    if (hpi.valid && hpi.kind == CLR_STS3 && 32'(hpi.slot) < CLR_GROUP_NUM) begin
      hit = hit || slot == 32'(hpi.slot) || slot == 32'(hpi.slot) + CLR_GROUP_NUM
          || slot == 32'(hpi.slot) + 2 * CLR_GROUP_NUM;
    end
    return hit;
  endfunction

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_clear
    logic [ENTRY_NUM-1:0]       owed_q;
    logic [          3:0]       hist_scrub_clear_q;
    logic [          3:0]       hist_real_q;
    logic [          3:0][15:0] hist_entry_q;
    logic                       handed;
    logic                       expect_clear;
    logic                       real_before_wb;

    always_comb begin
      handed         = 1'b0;
      real_before_wb = 1'b0;
      for (int i = 0; i < 4; i++) begin
        handed = handed || (hist_scrub_clear_q[i] && hist_entry_q[i] == rd_entry_i[l]);
        if (i < 3) begin
          real_before_wb = real_before_wb || (hist_real_q[i] && hist_entry_q[i] == wb_entry_i[l]);
        end
      end
      expect_clear = owed_q[rd_entry_i[l]] || handed;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q             <= '0;
        hist_scrub_clear_q <= '0;
        hist_real_q        <= '0;
        hist_entry_q       <= '0;
      end else begin
        if (rd_fire_i[l]) begin
          owed_q[rd_entry_i[l]] <= 1'b0;
        end
        if (hpi_clr_i.valid || lpi_clr_i.valid) begin
          for (int unsigned e = 0; e < ENTRY_NUM; e++) begin
            if (clear_marks(hpi_clr_i, lpi_clr_i, l, e)) begin
              owed_q[e] <= 1'b1;
            end
          end
        end
        hist_scrub_clear_q <= {
          hist_scrub_clear_q[2:0], rd_fire_i[l] && !rd_real_i[l] && expect_clear
        };
        hist_real_q <= {hist_real_q[2:0], rd_fire_i[l] && rd_real_i[l]};
        hist_entry_q <= {hist_entry_q[2:0], rd_entry_i[l]};
      end
    end

    a_read_takes_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_fire_i[l] |-> rd_clear_i[l] == expect_clear)
    else $error("record read on lane %0d does not carry exactly its owed clear", l);

    a_scrub_writeback_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_valid_i[l] |-> wb_drop_i[l] == (wb_scrub_i[l] && real_before_wb))
    else $error("writeback on lane %0d dropped or kept against the scrub rule", l);
  end

  // ===========================================================================
  // Trace memory
  // ===========================================================================

  // The trace memory takes the request into its lane before the read and
  // merges the write word after it, so the command must hold until the ack
  a_trace_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_trace_req_i && !trace_host_ack_i |=> host_trace_req_i && $stable(host_trace_cmd_i))
  else $error("trace request changed before its acknowledge");

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_trace_lane
    a_trace_store_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(trace_store_i[l] && trace_read_i[l] && trace_read_addr_i[l] == trace_store_addr_i[l]))
    else $error("lane %0d reads the trace row of its own pending store", l);
  end

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq_o))
  else $error("irq unknown");

endmodule

bind fzo_rx_lpm fzo_rx_lpm_chk #(
    .STS_NUM(STS_NUM)
) u_lpm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hpm_lpm_word_i(hpm_lpm_word_i),
    .lpm_es_word_o(lpm_es_word_o),
    .lpm_dcpm_event_o(lpm_dcpm_event_o),
    .lpm_dcpm_ais_trib_o(lpm_dcpm_ais_trib_o),
    .win_req_i(win_req_i),
    .win_rsp_o(win_rsp_o),
    .init_busy_o(init_busy_o),
    .irq_o(irq_o),
    .upd_valid_i({
      g_lane[3].u_lane.u_record.ev_q4.valid,
      g_lane[2].u_lane.u_record.ev_q4.valid,
      g_lane[1].u_lane.u_record.ev_q4.valid,
      g_lane[0].u_lane.u_record.ev_q4.valid
    }),
    .sdh_i(sdh_q),
    .upd_ev_i({
      g_lane[3].u_lane.u_record.ev_q4.ev,
      g_lane[2].u_lane.u_record.ev_q4.ev,
      g_lane[1].u_lane.u_record.ev_q4.ev,
      g_lane[0].u_lane.u_record.ev_q4.ev
    }),
    .upd_old_i({
      g_lane[3].u_lane.u_record.rec_q4,
      g_lane[2].u_lane.u_record.rec_q4,
      g_lane[1].u_lane.u_record.rec_q4,
      g_lane[0].u_lane.u_record.rec_q4
    }),
    .upd_new_i({
      g_lane[3].u_lane.u_record.rec_upd_q4,
      g_lane[2].u_lane.u_record.rec_upd_q4,
      g_lane[1].u_lane.u_record.rec_upd_q4,
      g_lane[0].u_lane.u_record.rec_upd_q4
    }),
    .upd_clear_i({
      g_lane[3].u_lane.u_record.ev_q4.clear,
      g_lane[2].u_lane.u_record.ev_q4.clear,
      g_lane[1].u_lane.u_record.ev_q4.clear,
      g_lane[0].u_lane.u_record.ev_q4.clear
    }),
    .upd_info_i({
      g_lane[3].u_lane.u_record.ev_q4.info,
      g_lane[2].u_lane.u_record.ev_q4.info,
      g_lane[1].u_lane.u_record.ev_q4.info,
      g_lane[0].u_lane.u_record.ev_q4.info
    }),
    .upd_cfg_i({
      g_lane[3].u_lane.u_record.cfg_q4,
      g_lane[2].u_lane.u_record.cfg_q4,
      g_lane[1].u_lane.u_record.cfg_q4,
      g_lane[0].u_lane.u_record.cfg_q4
    }),
    .hpi_clr_i(hpi_clr_q),
    .lpi_clr_i(lpi_clr_q),
    .rd_fire_i({
      g_lane[3].u_lane.rd_fire,
      g_lane[2].u_lane.rd_fire,
      g_lane[1].u_lane.rd_fire,
      g_lane[0].u_lane.rd_fire
    }),
    .rd_real_i({
      g_lane[3].u_lane.ev_any_q2,
      g_lane[2].u_lane.ev_any_q2,
      g_lane[1].u_lane.ev_any_q2,
      g_lane[0].u_lane.ev_any_q2
    }),
    .rd_clear_i({
      g_lane[3].u_lane.clear_q2,
      g_lane[2].u_lane.clear_q2,
      g_lane[1].u_lane.clear_q2,
      g_lane[0].u_lane.clear_q2
    }),
    .rd_entry_i({
      16'(g_lane[3].u_lane.rd_entry),
      16'(g_lane[2].u_lane.rd_entry),
      16'(g_lane[1].u_lane.rd_entry),
      16'(g_lane[0].u_lane.rd_entry)
    }),
    .wb_valid_i({
      g_lane[3].u_lane.wb_valid_q6,
      g_lane[2].u_lane.wb_valid_q6,
      g_lane[1].u_lane.wb_valid_q6,
      g_lane[0].u_lane.wb_valid_q6
    }),
    .wb_scrub_i({
      g_lane[3].u_lane.wb_scrub_q6,
      g_lane[2].u_lane.wb_scrub_q6,
      g_lane[1].u_lane.wb_scrub_q6,
      g_lane[0].u_lane.wb_scrub_q6
    }),
    .wb_drop_i({
      g_lane[3].u_lane.wb_drop,
      g_lane[2].u_lane.wb_drop,
      g_lane[1].u_lane.wb_drop,
      g_lane[0].u_lane.wb_drop
    }),
    .wb_entry_i({
      16'(g_lane[3].u_lane.wb_entry_q6),
      16'(g_lane[2].u_lane.wb_entry_q6),
      16'(g_lane[1].u_lane.wb_entry_q6),
      16'(g_lane[0].u_lane.wb_entry_q6)
    }),
    .trace_swap_i({
      g_lane[3].u_lane.lane_trace_swap_o,
      g_lane[2].u_lane.lane_trace_swap_o,
      g_lane[1].u_lane.lane_trace_swap_o,
      g_lane[0].u_lane.lane_trace_swap_o
    }),
    .trace_crc_bad_i({
      g_lane[3].u_lane.u_record.j2_crc_bad_q5,
      g_lane[2].u_lane.u_record.j2_crc_bad_q5,
      g_lane[1].u_lane.u_record.j2_crc_bad_q5,
      g_lane[0].u_lane.u_record.j2_crc_bad_q5
    }),
    .trace_rec_i({
      g_lane[3].u_lane.u_record.rec_fin_q5,
      g_lane[2].u_lane.u_record.rec_fin_q5,
      g_lane[1].u_lane.u_record.rec_fin_q5,
      g_lane[0].u_lane.u_record.rec_fin_q5
    }),
    .host_trace_req_i(host_trace_req),
    .host_trace_cmd_i(64'({
      host_trace_write,
      host_trace_acc,
      host_trace_lane,
      host_trace_entry,
      host_trace_word,
      host_trace_wdata
    })),
    .trace_host_ack_i(trace_host_ack),
    .trace_read_i(lane_trace_valid),
    .trace_read_addr_i({
      16'(u_trace.g_lane[3].rd_addr),
      16'(u_trace.g_lane[2].rd_addr),
      16'(u_trace.g_lane[1].rd_addr),
      16'(u_trace.g_lane[0].rd_addr)
    }),
    .trace_store_i({
      u_trace.g_lane[3].store,
      u_trace.g_lane[2].store,
      u_trace.g_lane[1].store,
      u_trace.g_lane[0].store
    }),
    .trace_store_addr_i({
      16'(u_trace.g_lane[3].store_addr),
      16'(u_trace.g_lane[2].store_addr),
      16'(u_trace.g_lane[1].store_addr),
      16'(u_trace.g_lane[0].store_addr)
    })
);
