// =============================================================================
// fzo_rx_hpm_chk.sv : high-order path monitor assertions
// =============================================================================

module fzo_rx_hpm_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input fzo_pkg::fzo_rx_word_t                         lpi_hpm_word_i,
    input fzo_pkg::fzo_rx_word_t                         hpm_lpm_word_o,
    input fzo_pkg::fzo_event_t   [fzo_pkg::LANE_NUM-1:0] hpm_dcpm_event_o,
    input fzo_pkg::fzo_win_req_t                         win_req_i,
    input fzo_pkg::fzo_win_rsp_t                         win_rsp_o,
    input logic                                          init_busy_o,
    input logic                                          irq_o,

    // record update of each lane, stage 3
    input logic                     [fzo_pkg::LANE_NUM-1:0] upd_valid_i,
    input logic                                             sdh_i,
    input fzo_rx_hpm_pkg::hpm_ev_e  [fzo_pkg::LANE_NUM-1:0] upd_ev_i,
    input fzo_rx_hpm_pkg::hpm_rec_t [fzo_pkg::LANE_NUM-1:0] upd_old_i,
    input fzo_rx_hpm_pkg::hpm_rec_t [fzo_pkg::LANE_NUM-1:0] upd_new_i,
    input logic                     [fzo_pkg::LANE_NUM-1:0] upd_clear_i,

    // trace stage of each lane, stage 4
    input logic                     [fzo_pkg::LANE_NUM-1:0] trace_swap_i,
    input logic                     [fzo_pkg::LANE_NUM-1:0] trace_crc_bad_i,
    input fzo_rx_hpm_pkg::hpm_rec_t [fzo_pkg::LANE_NUM-1:0] trace_rec_i
);

  import fzo_pkg::*;
  import fzo_rx_hpm_pkg::*;

  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;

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
  // Stream and records
  // ===========================================================================

  a_word_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q > 3'd2 |-> hpm_lpm_word_o.valid == $past(
      lpi_hpm_word_i.valid, 2
  ) && (!hpm_lpm_word_o.valid || hpm_lpm_word_o == $past(
      lpi_hpm_word_i, 2
  )))
  else $error("stream word changed");

  a_no_record_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy_o |-> !(hpm_dcpm_event_o[0].valid || hpm_dcpm_event_o[1].valid
      || hpm_dcpm_event_o[2].valid || hpm_dcpm_event_o[3].valid))
  else $error("record during initialization");

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    a_record_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        hpm_dcpm_event_o[l].valid |-> hpm_dcpm_event_o[l].layer == LAYER_HP
        && hpm_dcpm_event_o[l].chan < CHAN_W'(PATH_NUM) && !hpm_dcpm_event_o[l].scrub)
    else $error("malformed record on lane %0d", l);

    a_record_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        hpm_dcpm_event_o[l].valid |-> hpm_dcpm_event_o[l].chan[LANE_W-1:0] == LANE_W'(l))
    else $error("record on the wrong lane %0d", l);

    a_bip_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        hpm_dcpm_event_o[l].valid |-> hpm_dcpm_event_o[l].bip_err <= CNT_W'(8)
        && hpm_dcpm_event_o[l].rei <= CNT_W'(8))
    else $error("count out of range on lane %0d", l);
  end

  // ===========================================================================
  // Persistence machines of every record update
  // ===========================================================================

  logic [G1_CNT_W-1:0] g1_persist;
  assign g1_persist = sdh_i ? RDI_PERSIST_SDH : RDI_PERSIST_SONET;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_upd
    hpm_rec_t rec_old;
    hpm_rec_t rec_new;
    hpm_ev_e  ev;
    logic     valid;

    assign rec_old = upd_old_i[l];
    assign rec_new = upd_new_i[l];
    assign ev      = upd_ev_i[l];
    assign valid   = upd_valid_i[l];

    a_c2_accept_persists :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ev == EV_C2 && rec_new.conc == rec_old.conc && !upd_clear_i[l]
        && (rec_new.c2_acc != rec_old.c2_acc || rec_new.c2_valid != rec_old.c2_valid)
        |-> rec_new.c2_cnt == C2_PERSIST && rec_new.c2_cand == rec_new.c2_acc)
    else $error("C2 accepted without persistence");

    a_c2_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> rec_new.c2_cnt <= C2_PERSIST)
    else $error("C2 count out of range");

    a_g1_accept_persists :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ev == EV_G1 && rec_new.conc == rec_old.conc && !upd_clear_i[l]
        && rec_new.g1_acc != rec_old.g1_acc
        |-> rec_new.g1_cnt == g1_persist && rec_new.g1_cand == rec_new.g1_acc)
    else $error("RDI code accepted without persistence");

    a_g1_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ev == EV_G1 |-> rec_new.g1_cnt <= g1_persist)
    else $error("RDI count out of range");

    a_j1_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> rec_new.j1.cnt <= fzo_trace_pkg::MSG_PERSIST)
    else $error("trace count out of range");

    a_scrub_no_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && ev == EV_SCRUB |-> rec_new == (upd_clear_i[l] ? '0 : rec_old))
    else $error("scrub changed a record other than by a clear");

    a_trace_swap :
    assert property (@(posedge clk) disable iff (!rst_n)
        trace_swap_i[l] |-> trace_rec_i[l].j1.cnt == fzo_trace_pkg::MSG_PERSIST && trace_rec_i[l].j1.ok
        && trace_rec_i[l].j1.ref_acc && !trace_crc_bad_i[l])
    else $error("trace accepted without persistence or with a CRC error");
  end

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq_o))
  else $error("irq unknown");

endmodule

bind fzo_rx_hpm fzo_rx_hpm_chk #(
    .STS_NUM(STS_NUM)
) u_hpm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lpi_hpm_word_i(lpi_hpm_word_i),
    .hpm_lpm_word_o(hpm_lpm_word_o),
    .hpm_dcpm_event_o(hpm_dcpm_event_o),
    .win_req_i(win_req_i),
    .win_rsp_o(win_rsp_o),
    .init_busy_o(init_busy_o),
    .irq_o(irq_o),
    .upd_valid_i({
      g_lane[3].u_lane.ev_q3.valid,
      g_lane[2].u_lane.ev_q3.valid,
      g_lane[1].u_lane.ev_q3.valid,
      g_lane[0].u_lane.ev_q3.valid
    }),
    .sdh_i(sdh_q),
    .upd_ev_i({
      g_lane[3].u_lane.ev_q3.ev,
      g_lane[2].u_lane.ev_q3.ev,
      g_lane[1].u_lane.ev_q3.ev,
      g_lane[0].u_lane.ev_q3.ev
    }),
    .upd_old_i({
      g_lane[3].u_lane.rec_q3,
      g_lane[2].u_lane.rec_q3,
      g_lane[1].u_lane.rec_q3,
      g_lane[0].u_lane.rec_q3
    }),
    .upd_new_i({
      g_lane[3].u_lane.rec_upd_q3,
      g_lane[2].u_lane.rec_upd_q3,
      g_lane[1].u_lane.rec_upd_q3,
      g_lane[0].u_lane.rec_upd_q3
    }),
    .upd_clear_i({
      g_lane[3].u_lane.ev_q3.clear,
      g_lane[2].u_lane.ev_q3.clear,
      g_lane[1].u_lane.ev_q3.clear,
      g_lane[0].u_lane.ev_q3.clear
    }),
    .trace_swap_i(lane_trace_swap),
    .trace_crc_bad_i({
      g_lane[3].u_lane.j1_crc_bad_q4,
      g_lane[2].u_lane.j1_crc_bad_q4,
      g_lane[1].u_lane.j1_crc_bad_q4,
      g_lane[0].u_lane.j1_crc_bad_q4
    }),
    .trace_rec_i({
      g_lane[3].u_lane.rec_fin_q4,
      g_lane[2].u_lane.rec_fin_q4,
      g_lane[1].u_lane.rec_fin_q4,
      g_lane[0].u_lane.rec_fin_q4
    })
);
