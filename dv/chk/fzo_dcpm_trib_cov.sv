// =============================================================================
// fzo_dcpm_trib_cov.sv : tributary defect table cover points
// =============================================================================

module fzo_dcpm_trib_cov
  import fzo_pkg::*;
#(
    parameter int unsigned KEEP_W = 14,
    parameter int unsigned STAT_W = 18
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sdh,
    // Record visit, first stage
    input logic                        rec_q1,
    input fzo_trib_type_e              type_q1,
    input logic                        ais_old,
    input logic                        ais_new,
    // Judgement, second stage
    input logic                        valid_q2,
    input fzo_trib_type_e              type_q2,
    input logic           [KEEP_W-1:0] defect_old,
    input logic           [KEEP_W-1:0] defect_new,
    input logic                        exc_old,
    input logic                        exc_new,
    input logic                        deg_old,
    input logic                        deg_new,
    input logic                        sf_old,
    input logic                        sf_new,
    input logic                        sd_old,
    input logic                        sd_new,
    input logic                        sent_sf,
    input logic                        sent_sd,
    input logic                        event_sent,
    input logic                        host_change_read,
    input logic           [STAT_W-1:0] change,
    input logic           [STAT_W-1:0] mask
);

  // A point whose expression requires a record or pointer strobe is clocked
  // only in that strobe's cycles. Its hits are the same, and the simulator
  // skips it in every other cycle.

  localparam int unsigned STAT_SF = KEEP_W;
  localparam int unsigned STAT_SD = KEEP_W + 1;

  logic ais_on;
  logic ais_off;

  assign ais_on  = rec_q1 && ais_new && !ais_old;
  assign ais_off = rec_q1 && !ais_new && ais_old;

  // ===========================================================================
  // AIS-V on the drop bus
  // ===========================================================================

  C45_drop_ais_v_ended :
  cover property (@(posedge clk iff rec_q1) disable iff (!rst_n) ais_off && type_q1 != TRIB_TU3);

  // ===========================================================================
  // TU-3 defects
  // ===========================================================================

  C56_tu3_ais_defect :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && type_q2 == TRIB_TU3 && defect_new[DEF_LP_AIS] && !defect_old[DEF_LP_AIS]);

  C56_tu3_lop_defect :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && type_q2 == TRIB_TU3 && defect_new[DEF_LP_LOP] && !defect_old[DEF_LP_LOP]);

  C56_tu3_ais_action :
  cover property (@(posedge clk iff rec_q1) disable iff (!rst_n) ais_on && type_q1 == TRIB_TU3);

  // ===========================================================================
  // dEXC and dDEG windows
  // ===========================================================================

  C57_exc_vt15 :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && !sdh && type_q2 == TRIB_VT15 && exc_new && !exc_old);

  C57_exc_vt2 :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && !sdh && type_q2 == TRIB_VT2 && exc_new && !exc_old);

  C57_exc_vt6 :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && !sdh && type_q2 == TRIB_VT6 && exc_new && !exc_old);

  C57_deg_vt15 :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && !sdh && type_q2 == TRIB_VT15 && deg_new && !deg_old);

  C57_deg_vt2 :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && !sdh && type_q2 == TRIB_VT2 && deg_new && !deg_old);

  C57_deg_vt6 :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      valid_q2 && !sdh && type_q2 == TRIB_VT6 && deg_new && !deg_old);

  // ===========================================================================
  // SF and SD
  // ===========================================================================

  C58_sf_declared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n) valid_q2 && sf_new && !sf_old);

  C58_sf_cleared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n) valid_q2 && !sf_new && sf_old);

  C58_sd_declared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n) valid_q2 && sd_new && !sd_old);

  C58_sd_cleared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n) valid_q2 && !sd_new && sd_old);

  C58_protection_sf_declared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      event_sent && sf_new && !sent_sf);

  C58_protection_sf_cleared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      event_sent && !sf_new && sent_sf);

  C58_protection_sd_declared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      event_sent && sd_new && !sent_sd);

  C58_protection_sd_cleared :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      event_sent && !sd_new && sent_sd);

  C58_change_read_sf_sd :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      host_change_read && (change[STAT_SF] && mask[STAT_SF] || change[STAT_SD] && mask[STAT_SD]));

  // ===========================================================================
  // Interrupt walk
  // ===========================================================================

  C51_trib_change_read_under_mask :
  cover property (@(posedge clk iff valid_q2) disable iff (!rst_n)
      host_change_read && |(change & mask));

endmodule

bind fzo_dcpm_trib_lane fzo_dcpm_trib_cov #(
    .KEEP_W(KEEP_W),
    .STAT_W(STAT_W)
) u_trib_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .sdh             (sdh_i),
    .rec_q1          (op_valid_q1 && op_rec_q1),
    .type_q1         (word1.lo_type),
    .ais_old         (base1.act_ais && !cleared1),
    .ais_new         (word1.act_ais),
    .valid_q2        (op_valid_q2),
    .type_q2         (update.lo_type),
    .defect_old      (old_defect_q2),
    .defect_new      (update.defect),
    .exc_old         (base2.exc),
    .exc_new         (update.exc),
    .deg_old         (base2.deg),
    .deg_new         (update.deg),
    .sf_old          (base2.sf),
    .sf_new          (update.sf),
    .sd_old          (base2.sd),
    .sd_new          (update.sd),
    .sent_sf         (base2.sent_sf),
    .sent_sd         (base2.sent_sd),
    .event_sent      (op_valid_q2 && event_valid && grant_i),
    .host_change_read(op_valid_q2 && op_host_q2 && !op_write_q2 && op_change_q2),
    .change          (update.change),
    .mask            (mask_i)
);
