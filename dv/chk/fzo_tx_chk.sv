// =============================================================================
// fzo_tx_chk.sv : transmit front and pointer generator assertions
// =============================================================================

module fzo_tx_chk (
    input logic clk,
    input logic rst_n,

    input logic                  es_tx_req,
    input logic                  es_tx_fs_req,
    input fzo_pkg::fzo_tx_word_t add_hpi_word,
    input fzo_pkg::fzo_tx_word_t lpi_hptr_word,
    input fzo_pkg::fzo_tx_word_t hptr_hpoh_word,
    input fzo_pkg::fzo_win_req_t win_req,
    input fzo_pkg::fzo_win_rsp_t win_rsp,
    input fzo_pkg::fzo_win_req_t hptr_win_req,
    input fzo_pkg::fzo_win_rsp_t hptr_win_rsp
);

  import fzo_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Requests and sweep
  // ===========================================================================

  a_fs_with_req :
  assert property (es_tx_fs_req |-> es_tx_req);

  // A front word exists only for a request three cycles earlier
  a_word_from_req :
  assert property (add_hpi_word.valid |-> $past(es_tx_req, 3));

  a_word_fs :
  assert property (add_hpi_word.valid && add_hpi_word.fs |-> $past(es_tx_fs_req, 3));

  // ===========================================================================
  // Pointer generator
  // ===========================================================================

  a_hptr_latency :
  assert property (hptr_hpoh_word.valid == $past(lpi_hptr_word.valid, 2));

  a_hptr_position :
  assert property (hptr_hpoh_word.valid |-> hptr_hpoh_word.row == $past(
      lpi_hptr_word.row, 2
  ) && hptr_hpoh_word.col == $past(
      lpi_hptr_word.col, 2
  ) && hptr_hpoh_word.word_idx == $past(
      lpi_hptr_word.word_idx, 2
  ));

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    a_one_mode :
    assert property (!(hptr_hpoh_word.tx[l].ho_ais && hptr_hpoh_word.tx[l].ho_uneq));

    a_ais_ones :
    assert property (
        hptr_hpoh_word.tx[l].ho_ais |-> hptr_hpoh_word.data[(LANE_NUM-1-l)*BYTE_W+:BYTE_W] == 8'hFF);

    // Only path bytes carry a generator mark
    a_mark_place :
    assert property (
        (hptr_hpoh_word.tx[l].ho_ais || hptr_hpoh_word.tx[l].ho_uneq) |->
        hptr_hpoh_word.mark[l].hptr || hptr_hpoh_word.col >= fzo_col_t'(TOH_COL_NUM));
  end

  // ===========================================================================
  // Host window
  // ===========================================================================

  a_ack_pulse :
  assert property (win_rsp.ack |=> !win_rsp.ack);

  a_ack_with_req :
  assert property (win_rsp.ack |-> win_req.req);

  a_hptr_ack_time :
  assert property (hptr_win_req.req && !$past(hptr_win_req.req) |-> ##3 hptr_win_rsp.ack);

endmodule

bind fzo_tx fzo_tx_chk u_fzo_tx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .es_tx_req     (es_tx_req_i),
    .es_tx_fs_req  (es_tx_fs_req_i),
    .add_hpi_word  (add_hpi_word),
    .lpi_hptr_word (lpi_hptr_word),
    .hptr_hpoh_word(hptr_hpoh_word),
    .win_req       (win_req_i),
    .win_rsp       (win_rsp_o),
    .hptr_win_req  (sub_req[0]),
    .hptr_win_rsp  (sub_rsp[0])
);
