// =============================================================================
// fzo_tx_toh_chk.sv : transport overhead stage assertions
// =============================================================================

module fzo_tx_toh_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic                  clk,
    input logic                  rst_n,
    input fzo_pkg::fzo_tx_word_t hpoh_toh_word_i,
    input logic                  line_tx_valid_o,
    input logic                  tx_dcpm_line_take_o,
    input fzo_pkg::fzo_aps_t     tx_soh_aps_o,
    input logic                  es_tx_req_i,
    input logic                  dcc_add_req_o,
    input logic                  ow_add_req_o,
    input fzo_pkg::fzo_win_req_t win_req_i,
    input fzo_pkg::fzo_win_rsp_t win_rsp_o
);

  localparam int unsigned LATENCY = 3;

  // Cycles since reset, saturating, for properties that look back
  logic [3:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 4'hF) begin
      since_reset_q <= since_reset_q + 4'd1;
    end
  end

  // ===========================================================================
  // Stream
  // ===========================================================================

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q > 4'(LATENCY) |-> line_tx_valid_o == $past(
      hpoh_toh_word_i.valid, LATENCY
  ))
  else $error("line word not exactly %0d cycles after its input", LATENCY);

  a_no_early_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset_q < 4'(LATENCY) |-> !line_tx_valid_o)
  else $error("line word before the pipeline filled after reset");

  a_take_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_dcpm_line_take_o |-> hpoh_toh_word_i.valid && hpoh_toh_word_i.row == 4'd8
      && hpoh_toh_word_i.col == 7'd1)
  else $error("take outside the M1 word");

  a_aps_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tx_soh_aps_o.valid |=> !tx_soh_aps_o.valid)
  else $error("APS pulse longer than one cycle");

  a_aps_no_fop :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_soh_aps_o.fop)
  else $error("transmit APS report with fop set");

  // ===========================================================================
  // Add requests
  // ===========================================================================

  a_dcc_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) dcc_add_req_o |-> es_tx_req_i)
  else $error("DCC request outside an add request");

  a_ow_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) ow_add_req_o |-> es_tx_req_i)
  else $error("order-wire request outside an add request");

  a_one_add_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(dcc_add_req_o && ow_add_req_o))
  else $error("DCC and order-wire requests in one cycle");

  // ===========================================================================
  // Host window
  // ===========================================================================

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.ack |=> !win_rsp_o.ack)
  else $error("ack held for more than one cycle");

  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_req_i.req && !win_rsp_o.ack |=> win_rsp_o.ack)
  else $error("request not answered in the next cycle");

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.err |-> win_rsp_o.ack)
  else $error("err without ack");

endmodule

bind fzo_tx_toh fzo_tx_toh_chk #(
    .STS_NUM(STS_NUM)
) u_fzo_tx_toh_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .hpoh_toh_word_i    (hpoh_toh_word_i),
    .line_tx_valid_o    (line_tx_valid_o),
    .tx_dcpm_line_take_o(tx_dcpm_line_take_o),
    .tx_soh_aps_o       (tx_soh_aps_o),
    .es_tx_req_i        (es_tx_req_i),
    .dcc_add_req_o      (dcc_add_req_o),
    .ow_add_req_o       (ow_add_req_o),
    .win_req_i          (win_req_i),
    .win_rsp_o          (win_rsp_o)
);
