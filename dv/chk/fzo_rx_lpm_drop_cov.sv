// =============================================================================
// fzo_rx_lpm_drop_cov.sv : drop-bus AIS-V and lane record cover points
// =============================================================================

module fzo_rx_lpm_drop_cov
  import fzo_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic           [LANE_NUM-1:0] ais_byte,
    // Only the type, pointer state and multiframe fields are read
    // verilator lint_off UNUSEDSIGNAL
    input fzo_lane_mark_t [LANE_NUM-1:0] mark,
    input fzo_event_t     [LANE_NUM-1:0] event_out
    // verilator lint_on UNUSEDSIGNAL
);

  logic [LANE_NUM-1:0] from_ais;
  logic [LANE_NUM-1:0] from_lop;
  logic [LANE_NUM-1:0] from_lom;
  logic [LANE_NUM-1:0] tu3_ais;
  logic [LANE_NUM-1:0] bip_errors;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    logic vt;

    assign vt = ais_byte[l] && mark[l].lo_type != TRIB_TU3;
    assign from_ais[l] = vt && mark[l].mf_valid && mark[l].lo_ptr_state == PTR_AIS;
    assign from_lop[l] = vt && mark[l].mf_valid && mark[l].lo_ptr_state == PTR_LOP;
    assign from_lom[l] = vt && !mark[l].mf_valid;
    assign tu3_ais[l] = ais_byte[l] && mark[l].lo_type == TRIB_TU3;
    assign bip_errors[l] = event_out[l].valid && event_out[l].bip_valid
        && event_out[l].bip_err != '0;
  end

  C45_drop_ais_v_from_ais_v :
  cover property (@(posedge clk) disable iff (!rst_n) |from_ais);

  C45_drop_ais_v_from_lop_v :
  cover property (@(posedge clk) disable iff (!rst_n) |from_lop);

  C45_drop_ais_v_from_lom :
  cover property (@(posedge clk) disable iff (!rst_n) |from_lom);

  C50_every_lane_bip_errors :
  cover property (@(posedge clk) disable iff (!rst_n) &bip_errors);

  C56_tu3_ais_on_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |tu3_ais);

endmodule

bind fzo_rx_lpm fzo_rx_lpm_drop_cov u_lpm_drop_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .ais_byte (ais_byte_q3),
    .mark     (word_q[3].mark),
    .event_out(lpm_dcpm_event_o)
);
