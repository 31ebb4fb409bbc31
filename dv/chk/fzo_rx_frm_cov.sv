// =============================================================================
// fzo_rx_frm_cov.sv : receive framer cover points
// =============================================================================

module fzo_rx_frm_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_sdh,
    input logic       sys_frame,
    input logic [1:0] fsm_state,
    input logic [4:0] fsm_offset,
    input logic [2:0] fsm_err_count,
    input logic       oof,
    input logic       lof,
    input logic       los,
    input logic [4:0] oof_time
);

  localparam logic [1:0] STATE_SEARCH = 2'd0;
  localparam logic [1:0] STATE_VERIFY = 2'd1;
  localparam logic [1:0] STATE_SYNC = 2'd2;
  localparam logic [2:0] OOF_SONET = 3'd4;
  localparam logic [2:0] OOF_SDH = 3'd5;

  logic [2:0] oof_limit;

  assign oof_limit = cfg_sdh ? OOF_SDH : OOF_SONET;

  // ===========================================================================
  // History flags
  // ===========================================================================

  // SDH keeps the OOF time over a short in-frame gap; the flag marks a gap
  // that the integration has carried and is dropped once the time restarts.
  logic gap_seen_q;
  logic los_lof_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen_q <= 1'b0;
    end else if (oof_time == '0) begin
      gap_seen_q <= 1'b0;
    end else if (cfg_sdh && sys_frame && !oof && !lof) begin
      gap_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_lof_q <= 1'b0;
    end else if (los && lof) begin
      los_lof_q <= 1'b1;
    end else if (!lof) begin
      los_lof_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  C1_acquire_nonzero_offset :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      fsm_state
  ) == STATE_VERIFY && fsm_state == STATE_SYNC && fsm_offset != '0);

  C2_oof_one_short :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      fsm_state
  ) == STATE_SYNC && fsm_state == STATE_SYNC && $past(
      fsm_err_count
  ) == oof_limit - 3'd1 && fsm_err_count == '0);

  C3_oof_threshold_sonet :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_sdh && $past(
      fsm_state
  ) == STATE_SYNC && fsm_state == STATE_SEARCH && $past(
      fsm_err_count
  ) == OOF_SONET - 3'd1);

  C3_oof_threshold_sdh :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_sdh && $past(
      fsm_state
  ) == STATE_SYNC && fsm_state == STATE_SEARCH && $past(
      fsm_err_count
  ) == OOF_SDH - 3'd1);

  C4_lof_declared :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lof) && $past(sys_frame));

  C4_lof_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(lof) && $past(sys_frame));

  C5_sdh_integration_gap :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_sdh && $rose(lof) && gap_seen_q);

  C6_los_lof_recovered :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(lof) && $past(los_lof_q) && !los);

endmodule

bind fzo_rx_frm fzo_rx_frm_cov u_frm_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_sdh      (cfg_glob_i.sdh),
    .sys_frame    (tick_i.sys_frame),
    .fsm_state    (fsm_state),
    .fsm_offset   (fsm_offset),
    .fsm_err_count(fsm_err_count),
    .oof          (descr_oof),
    .lof          (lof_q),
    .los          (los_q),
    .oof_time     (oof_time_q)
);
