// =============================================================================
// fzo_rx_hpi_cov.sv : high-order pointer interpreter cover points
// =============================================================================

module fzo_rx_hpi_cov
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
#(
    parameter  int unsigned SLOT_NUM = 48,
    localparam int unsigned IDX_W    = $clog2(SLOT_NUM)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sdh,
    input logic                       vote,
    input logic                       hold,
    // Classification
    input logic                       h2_q2,
    input logic                       member_q2,
    input logic                       member_old_q2,
    input fzo_ptr_state_e             state_q2,
    input fzo_ptr_ind_e               class_ind,
    input logic                       class_ndf_on,
    input logic                       class_in_range,
    input logic                       class_ais_seen,
    input logic           [      3:0] class_inc_match,
    input logic           [      3:0] class_dec_match,
    // Decision
    input logic                       h2_q3,
    input logic           [IDX_W-1:0] idx_q3,
    input fzo_conc_e                  level_q3,
    input fzo_ptr_ind_e               ind_q3,
    input fzo_ptr_state_e             state_old,
    input fzo_ptr_state_e             state_new,
    input logic           [      1:0] ais_count,
    input logic           [      3:0] inv_count,
    input logic                       inc,
    input logic                       dec,
    input logic                       ndf
);

  // A point whose expression requires a record or pointer strobe is clocked
  // only in that strobe's cycles. Its hits are the same, and the simulator
  // skips it in every other cycle.

  localparam logic [3:0] VOTE_TWO_ERRORS = 4'd8;

  logic head_q2;
  logic step_q3;

  assign head_q2 = h2_q2 && !member_q2;
  assign step_q3 = h2_q3 && !hold;

  // Slots in an LOP that eight invalid pointers declared
  logic [SLOT_NUM-1:0] lop_invalid_q;
  logic                lop_by_invalid;

  assign lop_by_invalid = state_old == PTR_NORM && state_new == PTR_LOP
      && inv_count == 4'(LOP_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lop_invalid_q <= '0;
    end else if (step_q3 && lop_by_invalid) begin
      lop_invalid_q[idx_q3] <= 1'b1;
    end else if (step_q3 && state_new != PTR_LOP) begin
      lop_invalid_q[idx_q3] <= 1'b0;
    end
  end

  // ===========================================================================
  // Justifications and NDF
  // ===========================================================================

  C14_pointer_increment :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n) step_q3 && inc);

  C14_pointer_decrement :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n) step_q3 && dec);

  C14_pointer_ndf :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && ndf && state_old == PTR_NORM);

  C17_ndf_offset_out_of_range :
  cover property (@(posedge clk iff h2_q2) disable iff (!rst_n)
      head_q2 && class_ndf_on && !class_in_range && !class_ais_seen && class_ind == IND_INV);

  C19_two_errors_increment_majority :
  cover property (@(posedge clk iff h2_q2) disable iff (!rst_n)
      head_q2 && !vote && class_ind == IND_INC && class_inc_match == VOTE_TWO_ERRORS);

  C19_two_errors_decrement_majority :
  cover property (@(posedge clk iff h2_q2) disable iff (!rst_n)
      head_q2 && !vote && class_ind == IND_DEC && class_dec_match == VOTE_TWO_ERRORS);

  C19_two_errors_increment_8of10 :
  cover property (@(posedge clk iff h2_q2) disable iff (!rst_n)
      head_q2 && vote && class_ind == IND_INC && class_inc_match == VOTE_TWO_ERRORS);

  C19_two_errors_decrement_8of10 :
  cover property (@(posedge clk iff h2_q2) disable iff (!rst_n)
      head_q2 && vote && class_ind == IND_DEC && class_dec_match == VOTE_TWO_ERRORS);

  // ===========================================================================
  // AIS and LOP
  // ===========================================================================

  C15_ais_entered :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && state_old == PTR_NORM && state_new == PTR_AIS);

  C15_ais_left_by_ndf :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && state_old == PTR_AIS && state_new == PTR_NORM && ndf);

  C16_lop_invalid_pointers :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n) step_q3 && lop_by_invalid);

  C16_lop_left_by_new_pointers :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && state_old == PTR_LOP && state_new == PTR_NORM && ind_q3 == IND_NEW
          && lop_invalid_q[idx_q3]);

  // SONET reaches LOP through the eight-frame window. SDH keeps the pointer,
  // so its point is a normal pointer that follows a single AIS pointer.
  C18_alternating_ais_lop_sonet :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && !sdh && state_old == PTR_NORM && state_new == PTR_LOP
          && (ind_q3 == IND_AIS || ind_q3 == IND_NORM));

  C18_alternating_ais_sdh :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && sdh && state_old == PTR_NORM && state_new == PTR_NORM
          && ind_q3 == IND_NORM && ais_count == 2'd1);

  // A slot that changes role restarts in its loss state
  C31_pointer_record_restart_on_role_change :
  cover property (@(posedge clk iff h2_q2) disable iff (!rst_n)
      h2_q2 && member_q2 != member_old_q2 && state_q2 != PTR_INIT);

  // ===========================================================================
  // Concatenation members
  // ===========================================================================

  C20_member_lopc_48c :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && level_q3 == CONC_48C && state_old == PTR_CONC && state_new == PTR_LOPC);

  C20_member_aisc_48c :
  cover property (@(posedge clk iff h2_q3) disable iff (!rst_n)
      step_q3 && level_q3 == CONC_48C && state_old == PTR_CONC && state_new == PTR_AISC);

endmodule

bind fzo_rx_hpi_lane fzo_rx_hpi_cov #(
    .SLOT_NUM(SLOT_NUM)
) u_hpi_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .sdh            (sdh_i),
    .vote           (vote_i),
    .hold           (hold_i),
    .h2_q2          (h2_q2),
    .member_q2      (role_q2.member),
    .member_old_q2  (rec_q2.member),
    .state_q2       (rec_q2.state),
    .class_ind      (ind_q2),
    .class_ndf_on   (u_class.ndf_on),
    .class_in_range (u_class.in_range),
    .class_ais_seen (u_class.ais_seen),
    .class_inc_match(u_class.inc_match),
    .class_dec_match(u_class.dec_match),
    .h2_q3          (h2_q3),
    .idx_q3         (idx_q3),
    .level_q3       (role_q3.level),
    .ind_q3         (ind_q3),
    .state_old      (rec_q3.state),
    .state_new      (rec_done_q3.state),
    .ais_count      (rec_q3.ais_cnt),
    .inv_count      (rec_next_q3.inv_cnt),
    .inc            (inc_q3),
    .dec            (dec_q3),
    .ndf            (ndf_q3)
);
