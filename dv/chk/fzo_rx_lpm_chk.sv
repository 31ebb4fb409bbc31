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
