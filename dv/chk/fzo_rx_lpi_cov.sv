// =============================================================================
// fzo_rx_lpi_cov.sv : low-order pointer interpreter lane cover points
// =============================================================================

module fzo_rx_lpi_cov
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
  import fzo_rx_lpi_pkg::*;
#(
    parameter  int unsigned AW        = 8,
    localparam int unsigned ENTRY_NUM = 2 ** AW
) (
    input logic                    clk,
    input logic                    rst_n,
    // Active structure of the incoming byte
    input logic                    byte_valid,
    input lpi_struct_t             byte_struct,
    // Pointer bytes, stage 4
    input logic                    fired_q4,
    input logic                    pend_q4,
    input fzo_ptr_state_e          mark_state_q4,
    input logic                    vt_trib_q4,
    input logic                    lom_q4,
    input fzo_ptr_ind_e            ind_q4,
    // Decision, stage 5
    input logic                    fired_q5,
    input logic                    pend_q5,
    input logic           [AW-1:0] addr_q5,
    input logic                    interpret_q5,
    input logic                    vt_q5,
    input fzo_ptr_ind_e            ind_q5,
    input fzo_ptr_state_e          state_old,
    input lpi_off_t                off_old,
    input fzo_ptr_state_e          state_new,
    input lpi_off_t                off_new,
    input logic           [   3:0] inv_old,
    input logic           [   3:0] inv_count,
    input logic                    inc,
    input logic                    dec,
    input logic                    ndf
);

  // A point whose expression requires a record or pointer strobe is clocked
  // only in that strobe's cycles. Its hits are the same, and the simulator
  // skips it in every other cycle.

  logic step;
  logic vt_step;
  logic tu3_step;
  logic has_vt15;
  logic has_vt2;
  logic has_vt6;

  assign step     = fired_q5 && interpret_q5;
  assign vt_step  = step && vt_q5;
  assign tu3_step = step && !vt_q5;

  always_comb begin
    has_vt15 = 1'b0;
    has_vt2  = 1'b0;
    has_vt6  = 1'b0;
    for (int g = 0; g < VT_GRP_NUM; g++) begin
      has_vt15 |= byte_struct.grp[g] == GRP_VT15;
      has_vt2 |= byte_struct.grp[g] == GRP_VT2;
      has_vt6 |= byte_struct.grp[g] == GRP_VT6;
    end
  end

  // Records in an LOP that eight invalid pointers declared
  logic [ENTRY_NUM-1:0] lop_invalid_q;
  logic                 lop_by_invalid;

  assign lop_by_invalid = state_old == PTR_NORM && state_new == PTR_LOP
      && inv_count == 4'(LOP_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lop_invalid_q <= '0;
    end else if (fired_q5 && pend_q5) begin
      lop_invalid_q[addr_q5] <= 1'b0;
    end else if (step && lop_by_invalid) begin
      lop_invalid_q[addr_q5] <= 1'b1;
    end else if (step && state_new != PTR_LOP) begin
      lop_invalid_q[addr_q5] <= 1'b0;
    end
  end

  // LOM seen on a VT pointer byte of this lane since reset
  logic lom_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lom_seen_q <= 1'b0;
    end else if (fired_q4 && vt_trib_q4 && lom_q4) begin
      lom_seen_q <= 1'b1;
    end
  end

  // ===========================================================================
  // VT pointers
  // ===========================================================================

  C37_vt_pointer_increment :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n) vt_step && inc);

  C37_vt_pointer_decrement :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n) vt_step && dec);

  C38_vt15_vt2_vt6_in_one_sts :
  cover property (@(posedge clk) disable iff (!rst_n)
      byte_valid && byte_struct.mode == MODE_VT && has_vt15 && has_vt2 && has_vt6);

  C39_ais_v_entered :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      vt_step && state_old == PTR_NORM && state_new == PTR_AIS);

  C39_ais_v_left_by_ndf :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      vt_step && state_old == PTR_AIS && state_new == PTR_NORM && ndf);

  C40_lop_v_invalid_pointers :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n) vt_step && lop_by_invalid);

  C40_lop_v_left_by_new_pointers :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      vt_step && state_old == PTR_LOP && state_new == PTR_NORM && ind_q5 == IND_NEW
          && lop_invalid_q[addr_q5]);

  C41_lom_with_moving_pointer :
  cover property (@(posedge clk iff fired_q4) disable iff (!rst_n)
      fired_q4 && vt_trib_q4 && lom_q4 && (ind_q4 == IND_INC || ind_q4 == IND_DEC));

  C41_pointer_moves_after_lom :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      vt_step && (inc || dec) && lom_seen_q);

  // The pointer word is the same one C41 sees, here taken with the AIS-V
  // state that the marks carry to the drop bus
  C46_drop_ais_v_lom_moving_pointer :
  cover property (@(posedge clk iff fired_q4) disable iff (!rst_n)
      fired_q4 && vt_trib_q4 && lom_q4 && !pend_q4 && mark_state_q4 == PTR_AIS
          && (ind_q4 == IND_INC || ind_q4 == IND_DEC));

  C42_new_vt_pointer_without_ndf :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      vt_step && state_old == PTR_NORM && state_new == PTR_NORM && ind_q5 == IND_NEW
          && off_new != off_old);

  // A member in LOP-V has met eight invalid pointers, after acquisition or
  // since reset, unlike a record still in its reset state
  C49_lop_v_member_cleared :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      fired_q5 && pend_q5 && vt_q5 && state_old == PTR_LOP
          && (lop_invalid_q[addr_q5] || inv_old == 4'(LOP_LIMIT)));

  // ===========================================================================
  // TU-3 pointers
  // ===========================================================================

  C53_tu3_increment :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n) tu3_step && inc);

  C53_tu3_decrement :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n) tu3_step && dec);

  C53_tu3_ndf :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      tu3_step && ndf && state_old == PTR_NORM);

  C53_tu3_new_pointer :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      tu3_step && state_old == PTR_NORM && state_new == PTR_NORM && ind_q5 == IND_NEW
          && off_new != off_old);

  C54_tu3_ais_left_by_ndf :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      tu3_step && state_old == PTR_AIS && state_new == PTR_NORM && ndf);

  C54_tu3_lop_left_by_new_pointers :
  cover property (@(posedge clk iff fired_q5) disable iff (!rst_n)
      tu3_step && state_old == PTR_LOP && state_new == PTR_NORM && ind_q5 == IND_NEW
          && lop_invalid_q[addr_q5]);

endmodule

bind fzo_rx_lpi_lane fzo_rx_lpi_cov #(
    .AW(AW)
) u_lpi_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .byte_valid   (pos_lane_byte_q2_i.valid),
    .byte_struct  (pos_lane_byte_q2_i.act),
    .fired_q4     (s4_q.fired),
    .pend_q4      (s4_q.pend),
    .mark_state_q4(mark4.lo_ptr_state),
    .vt_trib_q4   (c4.vt_trib),
    .lom_q4       (c4.lom),
    .ind_q4       (ind),
    .fired_q5     (s5_q.fired),
    .pend_q5      (s5_q.pend),
    .addr_q5      (s5_q.addr),
    .interpret_q5 (s5_q.interpret),
    .vt_q5        (s5_q.vt),
    .ind_q5       (s5_q.ind),
    .state_old    (s5_q.rec.state),
    .off_old      (s5_q.rec.off),
    .state_new    (fsm_rec.state),
    .off_new      (fsm_rec.off),
    .inv_old      (s5_q.rec.inv_cnt),
    .inv_count    (fsm_rec.inv_cnt),
    .inc          (fsm_inc),
    .dec          (fsm_dec),
    .ndf          (fsm_ndf)
);
