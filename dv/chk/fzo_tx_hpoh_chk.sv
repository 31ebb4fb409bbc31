// =============================================================================
// fzo_tx_hpoh_chk.sv : transmit path overhead stage assertions
// =============================================================================

module fzo_tx_hpoh_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input fzo_pkg::fzo_tx_word_t                          hptr_hpoh_word_i,
    input fzo_pkg::fzo_tx_word_t                          hpoh_toh_word_o,
    input fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] tx_dcpm_path_req_o,
    input fzo_pkg::fzo_win_req_t                          win_req_i,
    input fzo_pkg::fzo_win_rsp_t                          win_rsp_o,
    input logic                                           init_busy_o,
    input logic                                           irq_o
);

  import fzo_pkg::*;

  localparam int unsigned LATENCY = 5;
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

  a_no_irq :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_o)
  else $error("interrupt from a stage without sources");

  // ===========================================================================
  // Stream
  // ===========================================================================

  // Only data bytes may change, and the word keeps its cycle
  a_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q > 3'(LATENCY) |-> hpoh_toh_word_o.valid == $past(
      hptr_hpoh_word_i.valid, LATENCY
  ) && (!hpoh_toh_word_o.valid || (hpoh_toh_word_o.mark == $past(
      hptr_hpoh_word_i.mark, LATENCY
  ) && hpoh_toh_word_o.tx == $past(
      hptr_hpoh_word_i.tx, LATENCY
  ) && hpoh_toh_word_o.fs == $past(
      hptr_hpoh_word_i.fs, LATENCY
  ) && hpoh_toh_word_o.row == $past(
      hptr_hpoh_word_i.row, LATENCY
  ) && hpoh_toh_word_o.col == $past(
      hptr_hpoh_word_i.col, LATENCY
  ))))
  else $error("stream word lost or changed outside its data");

  // ===========================================================================
  // Back-reporting requests
  // ===========================================================================

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    a_take_only_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_dcpm_path_req_o[l].valid |-> tx_dcpm_path_req_o[l].take
        && 32'(tx_dcpm_path_req_o[l].chan) < PATH_NUM && !init_busy_o)
    else $error("request without take, out of range or during the sweep");

    a_req_is_g1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_dcpm_path_req_o[l].valid |-> ##3 hpoh_toh_word_o.valid
        && (hpoh_toh_word_o.mark[l].hopoh || hpoh_toh_word_o.mark[l].lopoh)
        && hpoh_toh_word_o.mark[l].poh_row == 4'd3
        && CHAN_W'(hpoh_toh_word_o.mark[l].path) == $past(
        tx_dcpm_path_req_o[l].chan, 3
    ) && !hpoh_toh_word_o.tx[l].ho_ais && !hpoh_toh_word_o.tx[l].ho_uneq &&
        !hpoh_toh_word_o.tx[l].lo_uneq)
    else $error("request whose answer does not leave in a G1");

    a_take_not_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_dcpm_path_req_o[l].take |-> tx_dcpm_path_req_o[l].valid)
    else $error("take without a request");
  end

endmodule

bind fzo_tx_hpoh fzo_tx_hpoh_chk #(
    .STS_NUM(STS_NUM)
) u_fzo_tx_hpoh_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .hptr_hpoh_word_i  (hptr_hpoh_word_i),
    .hpoh_toh_word_o   (hpoh_toh_word_o),
    .tx_dcpm_path_req_o(tx_dcpm_path_req_o),
    .win_req_i         (win_req_i),
    .win_rsp_o         (win_rsp_o),
    .init_busy_o       (init_busy_o),
    .irq_o             (irq_o)
);
