// =============================================================================
// fzo_rx_hpm_cov.sv : high-order path monitor cover points
// =============================================================================

module fzo_rx_hpm_cov
  import fzo_pkg::*;
  import fzo_rx_hpm_pkg::*;
#(
    parameter  int unsigned ENTRY_NUM = 64,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sdh,
    // Host configuration write
    input logic                        cfg_write,
    input logic      [    ENTRY_W-1:0] cfg_entry,
    input logic                        cfg_new_nim,
    input logic                        cfg_old_nim,
    // Low-order event flag, stages 1 and 2
    input logic                        rd_fire,
    input logic                        lo_fire_q1,
    input logic                        valid_q2,
    // G1 filter, stage 3
    input logic                        valid_q3,
    input hpm_ev_e                     ev_q3,
    input logic      [            2:0] g1_code,
    input logic      [            2:0] g1_cand,
    input logic      [   G1_CNT_W-1:0] g1_count,
    input logic      [            2:0] g1_acc,
    input logic      [   G1_CNT_W-1:0] g1_persist,
    input logic                        g1_accept,
    input logic                        clear_q3,
    input logic                        conc_change,
    input hpm_def_t                    def_before,
    // Record result, stage 4
    input logic                        valid_q4,
    input hpm_ev_e                     ev_q4,
    input logic      [    ENTRY_W-1:0] entry_q4,
    input hpm_cfg_t                    cfg_q4,
    input hpm_def_t                    def_old,
    input hpm_def_t                    def_new,
    input logic                        j1_store,
    input logic      [TRACE_POS_W-1:0] j1_at,
    input fzo_byte_t                   j1_byte,
    input logic                        j1_crc_bad,
    input logic                        j1_accept,
    input fzo_cnt_t                    bip_err_q4,
    input logic                        c2_change
);

  // A point whose expression requires a record or pointer strobe is clocked
  // only in that strobe's cycles. Its hits are the same, and the simulator
  // skips it in every other cycle.

  logic is_c2;
  logic is_g1;
  logic is_j1;
  logic unused_fields;

  assign unused_fields = ^{cfg_q4.exp_c2, cfg_q4.lom_en, cfg_q4.tim_en, def_old.rdi};

  assign is_c2         = valid_q4 && ev_q4 == EV_C2;
  assign is_g1         = valid_q4 && ev_q4 == EV_G1;
  assign is_j1         = valid_q4 && ev_q4 == EV_J1;

  // ===========================================================================
  // C2 label defects
  // ===========================================================================

  C21_c2_uneq_pt :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_c2 && !cfg_q4.nim && def_new.uneq && !def_old.uneq);

  C21_c2_uneq_nim :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_c2 && cfg_q4.nim && def_new.uneq && !def_old.uneq);

  C21_c2_plm_sonet :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_c2 && !sdh && def_new.plm && !def_old.plm);

  C21_c2_plm_sdh :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_c2 && sdh && def_new.plm && !def_old.plm);

  C21_c2_pdi_sonet :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_c2 && !sdh && def_new.pdi && !def_old.pdi);

  C21_c2_vcais_sdh_nim :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_c2 && sdh && cfg_q4.nim && def_new.vcais && !def_old.vcais);

  // ===========================================================================
  // J1 trace
  // ===========================================================================

  logic j1_returned;

  fzo_trace_return_cov #(
      .ENTRY_NUM(ENTRY_NUM),
      .POS_W    (TRACE_POS_W)
  ) u_j1_history (
      .clk     (clk),
      .rst_n   (rst_n),
      .store   (is_j1 && j1_store),
      .entry   (entry_q4),
      .position(j1_at),
      .data    (j1_byte),
      .accept  (is_j1 && j1_accept),
      .returned(j1_returned)
  );

  C22_j1_accept_16byte :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_j1 && j1_accept && !cfg_q4.j1_64);

  C22_j1_accept_64byte :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_j1 && j1_accept && cfg_q4.j1_64);

  C22_j1_tim_set :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.tim && !def_old.tim);

  C22_j1_tim_cleared :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && !def_new.tim && def_old.tim);

  C33_j1_earlier_message :
  cover property (@(posedge clk) disable iff (!rst_n) j1_returned);

  C34_j1_16byte_crc_error :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_j1 && j1_crc_bad && !cfg_q4.j1_64);

  // ===========================================================================
  // G1 RDI and ERDI
  // ===========================================================================

  logic g1_step;

  assign g1_step = valid_q3 && ev_q3 == EV_G1;

  C23_rdi_one_short :
  cover property (@(posedge clk iff valid_q3) disable iff (!rst_n)
      g1_step && g1_count == g1_persist - 1'b1 && g1_cand != g1_acc && g1_code != g1_cand);

  C23_rdi_persistence_sonet :
  cover property (@(posedge clk iff valid_q3) disable iff (!rst_n)
      g1_step && !sdh && g1_accept && g1_count == g1_persist - 1'b1 && g1_code != g1_acc);

  C23_rdi_persistence_sdh :
  cover property (@(posedge clk iff valid_q3) disable iff (!rst_n)
      g1_step && sdh && g1_accept && g1_count == g1_persist - 1'b1 && g1_code != g1_acc);

  C23_erdi_server :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_g1 && cfg_q4.erdi_en && def_new.rdis && !def_old.rdis);

  C23_erdi_connectivity :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_g1 && cfg_q4.erdi_en && def_new.rdic && !def_old.rdic);

  C23_erdi_payload :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_g1 && cfg_q4.erdi_en && def_new.rdip && !def_old.rdip);

  // A record that enters a new structure starts clean, whether the channel
  // clear or the structure change itself removes its defects
  C31_path_record_clean_on_structure :
  cover property (@(posedge clk iff valid_q3) disable iff (!rst_n)
      valid_q3 && ev_q3 != EV_SCRUB && (clear_q3 || conc_change) && def_before != '0);

  // ===========================================================================
  // VC-3 of a TU-3
  // ===========================================================================

  // The lane keeps no flag for a TU-3 event past stage 1, so it is carried
  // here along the same enables.
  logic lo_q2;
  logic lo_q3;
  logic lo_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_q2 <= 1'b0;
      lo_q3 <= 1'b0;
      lo_q4 <= 1'b0;
    end else begin
      if (rd_fire) lo_q2 <= lo_fire_q1;
      if (valid_q2) lo_q3 <= lo_q2;
      if (valid_q3) lo_q4 <= lo_q3;
    end
  end

  C60_tu3_vc3_b3_errors :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_g1 && lo_q4 && bip_err_q4 != '0);

  C60_tu3_vc3_c2_accepted :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n) is_c2 && lo_q4 && c2_change);

  C60_tu3_vc3_j1_accepted :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n) is_j1 && lo_q4 && j1_accept);

  C60_tu3_vc3_rdi :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      is_g1 && lo_q4 && def_new.rdi && !def_old.rdi);

  // ===========================================================================
  // Provisioning
  // ===========================================================================

  // TIM of every entry as last written back
  logic [ENTRY_NUM-1:0] tim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_q <= '0;
    end else if (valid_q4) begin
      tim_q[entry_q4] <= def_new.tim;
    end
  end

  C35_pt_to_nim_in_tim :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_write && tim_q[cfg_entry] && !cfg_old_nim && cfg_new_nim);

  C35_nim_to_pt_in_tim :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_write && tim_q[cfg_entry] && cfg_old_nim && !cfg_new_nim);

  C36_tim_ais_default :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.tim && cfg_q4.tim_ais == AIS_MODE_DEFAULT);

  C36_tim_ais_never :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.tim && cfg_q4.tim_ais == AIS_MODE_NEVER);

  C36_tim_ais_always :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.tim && cfg_q4.tim_ais == AIS_MODE_ALWAYS);

  C36_uneq_ais_default :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.uneq && cfg_q4.uneq_ais == AIS_MODE_DEFAULT);

  C36_uneq_ais_never :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.uneq && cfg_q4.uneq_ais == AIS_MODE_NEVER);

  C36_uneq_ais_always :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.uneq && cfg_q4.uneq_ais == AIS_MODE_ALWAYS);

  C36_plm_ais_default :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.plm && cfg_q4.plm_ais == AIS_MODE_DEFAULT);

  C36_plm_ais_never :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.plm && cfg_q4.plm_ais == AIS_MODE_NEVER);

  C36_plm_ais_always :
  cover property (@(posedge clk iff valid_q4) disable iff (!rst_n)
      valid_q4 && def_new.plm && cfg_q4.plm_ais == AIS_MODE_ALWAYS);

endmodule

bind fzo_rx_hpm_lane fzo_rx_hpm_cov #(
    .ENTRY_NUM(ENTRY_NUM)
) u_hpm_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .sdh        (sdh_i),
    .cfg_write  (host_lane_cfg_write_i),
    .cfg_entry  (host_lane_cfg_entry_i),
    .cfg_new_nim(host_lane_cfg_wdata_i.nim),
    .cfg_old_nim(lane_host_cfg_rdata_o.nim),
    .rd_fire    (rd_fire),
    .lo_fire_q1 (ev_fire_q1 && lo_ev_q1),
    .valid_q2   (ev_q2.valid),
    .valid_q3   (ev_q3.valid),
    .ev_q3      (ev_q3.ev),
    .g1_code    (u_upd.g1_code),
    .g1_cand    (u_upd.rec.g1_cand),
    .g1_count   (u_upd.rec.g1_cnt),
    .g1_acc     (u_upd.rec.g1_acc),
    .g1_persist (u_upd.g1_persist),
    .g1_accept  (u_upd.g1_accept),
    .clear_q3   (ev_q3.clear),
    .conc_change(ev_q3.conc != rec_q3.conc),
    .def_before (rec_q3.def),
    .valid_q4   (ev_q4.valid),
    .ev_q4      (ev_q4.ev),
    .entry_q4   (ev_q4.entry),
    .cfg_q4     (ev_q4.cfg),
    .def_old    (def_old_q4),
    .def_new    (rec_fin_q4.def),
    .j1_store   (j1_store_q4),
    .j1_at      (j1_at_q4),
    .j1_byte    (ev_q4.data),
    .j1_crc_bad (j1_crc_bad_q4),
    .j1_accept  (trace_swap_q4),
    .bip_err_q4 (bip_err_q4),
    .c2_change  (rec_fin_q4.c2_valid && rec_fin_q4.c2_acc != c2_old_q4)
);
