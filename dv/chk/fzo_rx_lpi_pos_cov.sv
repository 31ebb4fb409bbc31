// =============================================================================
// fzo_rx_lpi_pos_cov.sv : low-order structure change cover points
// =============================================================================

module fzo_rx_lpi_pos_cov
  import fzo_pkg::*;
  import fzo_rx_lpi_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        spe_ok,
    input logic        member,
    input lpi_mode_e   slot_mode,
    input lpi_mode_e   head_mode,
    input lpi_struct_t act,
    input lpi_struct_t cfg,
    input logic        change,
    input logic        path_run
);

  logic in_service;
  logic grp_change;
  logic mode_change;

  assign in_service  = change && path_run && act.mode != MODE_NONE;
  assign grp_change  = act.grp != cfg.grp;
  assign mode_change = act.mode != cfg.mode;

  C49_vt_group_changed_in_service :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_service && act.mode == MODE_VT && !mode_change && grp_change);

  C55_tu3_and_tug2_in_one_au4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      spe_ok && member && act.mode == slot_mode && mode_tug3(
      slot_mode
  ) && mode_tug3(
      head_mode
  ) && slot_mode != head_mode);

  C55_tug3_changed_in_service :
  cover property (@(posedge clk) disable iff (!rst_n) in_service && mode_tug3(
      act.mode
  ) && mode_tug3(
      cfg.mode
  ) && mode_change);

endmodule

bind fzo_rx_lpi_pos fzo_rx_lpi_pos_cov u_lpi_pos_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .spe_ok   (spe_ok),
    .member   (member),
    .slot_mode(regs_pos_slot_cfg_q1_i.mode),
    .head_mode(regs_pos_head_cfg_q1_i.mode),
    .act      (act),
    .cfg      (cfg_gated),
    .change   (change),
    .path_run (path_mf.run)
);
