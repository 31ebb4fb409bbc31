// =============================================================================
// fzo_tx_lpg_chk.sv : low-order generator assertions
// =============================================================================

module fzo_tx_lpg_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input logic                                           init_busy,
    input fzo_pkg::fzo_tx_word_t                          in_word,
    input fzo_pkg::fzo_tx_word_t                          out_word,
    input fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] trib_req,
    input fzo_pkg::fzo_win_req_t                          win_req,
    input fzo_pkg::fzo_win_rsp_t                          win_rsp
);

  import fzo_pkg::*;

  localparam int unsigned LAT = 5;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Stream
  // ===========================================================================

  a_valid_delay :
  assert property (##LAT out_word.valid == $past(in_word.valid, LAT));

  // The sweep owns the configuration memory, so no word may arrive
  a_no_word_in_sweep :
  assert property (init_busy |-> !in_word.valid);

  a_fs_delay :
  assert property (##LAT out_word.fs == $past(in_word.fs, LAT));

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    // Bytes outside every tributary leave unchanged
    a_other_bytes :
    assert property (##LAT($past(
        in_word.mark[l].lo_ptr_state, LAT
    ) == PTR_INIT) |-> (out_word.data[DATA_W-1-8*l-:8] == $past(
        in_word.data[DATA_W-1-8*l-:8], LAT
    )));

    a_take_only :
    assert property (trib_req[l].valid == trib_req[l].take);

    // A TU-3 span is sent either as AIS or unequipped
    a_lo_marks_exclusive :
    assert property (!(out_word.tx[l].lo_ais && out_word.tx[l].lo_uneq));

    a_req_lane :
    assert property (trib_req[l].valid |->
        ((32'(trib_req[l].chan) / TRIB_PER_STS) % LANE_NUM == l));

    a_no_req_in_sweep :
    assert property (init_busy |-> !trib_req[l].valid);
  end

  // ===========================================================================
  // Host window
  // ===========================================================================

  a_ack_with_req :
  assert property (win_rsp.ack |-> win_req.req);

  a_ack_single :
  assert property (win_rsp.ack |=> !win_rsp.ack);

  a_sweep_err :
  assert property (win_rsp.ack && init_busy |-> win_rsp.err);

  // A request starts in the first cycle it is seen after the last acknowledge
  logic host_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= 1'b0;
    end else if (win_rsp.ack) begin
      host_busy_q <= 1'b0;
    end else if (win_req.req) begin
      host_busy_q <= 1'b1;
    end
  end

  logic host_start;
  logic commit_start;
  logic reg_start;

  assign host_start = win_req.req && !host_busy_q && !win_rsp.ack && !init_busy;
  assign commit_start = host_start && win_req.write && (win_req.addr[14:0] == 15'h0008) &&
      (32'(win_req.wdata[12:5]) < STS_NUM) && (32'(win_req.wdata[4:0]) < TRIB_PER_STS);
  assign reg_start = host_start && (win_req.addr[14:0] < 15'h0008);

  // A J2 commit takes 6 cycles and waits only for J2 bytes of its lane, at
  // most one for each tributary of the lane
  localparam int unsigned COMMIT_MIN = 6;
  localparam int unsigned COMMIT_MAX = COMMIT_MIN + 2 * (STS_NUM / LANE_NUM) * TRIB_PER_STS;

  logic        commit_busy_q;
  int unsigned commit_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_busy_q <= 1'b0;
      commit_wait_q <= 0;
    end else if (commit_start) begin
      commit_busy_q <= 1'b1;
      commit_wait_q <= 1;
    end else if (win_rsp.ack) begin
      commit_busy_q <= 1'b0;
    end else if (commit_busy_q) begin
      commit_wait_q <= commit_wait_q + 1;
    end
  end

  a_commit_min :
  assert property (commit_busy_q && win_rsp.ack |-> (commit_wait_q >= COMMIT_MIN) && !win_rsp.err);

  a_commit_max :
  assert property (commit_busy_q |-> commit_wait_q <= COMMIT_MAX);

  a_reg_latency :
  assert property (reg_start |-> ##3 (win_rsp.ack && !win_rsp.err));

endmodule

bind fzo_tx_lpg fzo_tx_lpg_chk #(
    .STS_NUM(STS_NUM)
) u_fzo_tx_lpg_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_busy(init_busy_o),
    .in_word  (lpi_lpg_word_i),
    .out_word (lpg_hptr_word_o),
    .trib_req (tx_dcpm_trib_req_o),
    .win_req  (win_req_i),
    .win_rsp  (win_rsp_o)
);
