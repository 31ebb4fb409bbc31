// =============================================================================
// fzo_rx_soh_cov.sv : section and line monitor cover points
// =============================================================================

module fzo_rx_soh_cov (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            cfg_sdh,
    input logic                                            cfg_ring,
    input logic                                            cfg_m0m1,
    input logic                                            m0m1_build,
    // B1 and B2
    input logic               [                  3:0]      b1_viol,
    input logic                                            b1_eb,
    input logic               [fzo_pkg::LANE_NUM-1:0]      b2_valid,
    input logic               [fzo_pkg::LANE_NUM-1:0][3:0] b2_viol,
    // M0 and M1
    input logic                                            m1_stb,
    input fzo_pkg::fzo_byte_t                              m0_byte,
    input fzo_pkg::fzo_byte_t                              m1_byte,
    // K1 and K2
    input logic                                            k2_stb,
    input logic               [                  2:0]      k_code,
    input logic                                            ais_state,
    input logic               [                  2:0]      ais_count,
    input logic                                            rdi_state,
    input logic                                            fop_incons,
    input logic                                            fop_code,
    input logic                                            fop_mode,
    // S1
    input logic                                            s1_stb,
    input fzo_pkg::fzo_byte_t                              s1_byte,
    input fzo_pkg::fzo_byte_t                              s1_last,
    input logic               [                  3:0]      s1_run,
    input fzo_pkg::fzo_byte_t                              s1_acc,
    // J0
    input logic               [                  1:0]      j0_mode,
    input logic                                            j0_accept,
    input logic                                            j0_crc_err,
    input logic                                            j0_tim
);

  import fzo_pkg::*;

  localparam logic [2:0] AIS_SONET = 3'd5;
  localparam logic [2:0] AIS_SDH = 3'd3;
  localparam logic [2:0] CODE_AIS = 3'b111;
  localparam logic [3:0] S1_ACCEPT = 4'd8;
  localparam logic [15:0] REI_MAX = 16'd1536;

  logic                ais_code;
  logic [LANE_NUM-1:0] b2_several;

  assign ais_code = k_code == CODE_AIS;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    assign b2_several[l] = b2_valid[l] && b2_viol[l] > 4'd1;
  end

  // ===========================================================================
  // B1, B2 and REI-L
  // ===========================================================================

  C7_b1_block_several_bits :
  cover property (@(posedge clk) disable iff (!rst_n) b1_eb && b1_viol > 4'd1);

  C7_b2_block_several_bits :
  cover property (@(posedge clk) disable iff (!rst_n) |b2_several);

  C8_m1_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      m1_stb && !(m0m1_build && cfg_m0m1) && m1_byte != '0);

  C8_m0m1_above_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      m1_stb && m0m1_build && cfg_m0m1 && {m0_byte, m1_byte} > REI_MAX);

  // ===========================================================================
  // AIS-L, RDI-L and FOP
  // ===========================================================================

  C9_ais_line_one_short_sonet :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_sdh && k2_stb && !ais_state && !ais_code && ais_count == AIS_SONET - 3'd1);

  C9_ais_line_one_short_sdh :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_sdh && k2_stb && !ais_state && !ais_code && ais_count == AIS_SDH - 3'd1);

  C9_ais_line_declared_sonet :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_sdh && $rose(ais_state));

  C9_ais_line_declared_sdh :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_sdh && $rose(ais_state));

  C10_rdi_line_declared :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(rdi_state));

  C10_rdi_line_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(rdi_state));

  C11_fop_inconsistent :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fop_incons));

  C11_fop_invalid_code :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_ring && $rose(fop_code));

  C11_fop_mode :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fop_mode));

  C11_fop_ring_status :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_ring && $rose(fop_code));

  // ===========================================================================
  // S1 and J0
  // ===========================================================================

  C12_s1_one_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_stb && s1_run == S1_ACCEPT - 4'd1 && s1_last != s1_acc && s1_byte != s1_last);

  C12_s1_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_stb && s1_run == S1_ACCEPT - 4'd1 && s1_byte == s1_last && s1_byte != s1_acc);

  C13_j0_accept_1byte :
  cover property (@(posedge clk) disable iff (!rst_n) j0_accept && j0_mode == 2'd0);

  C13_j0_accept_16byte :
  cover property (@(posedge clk) disable iff (!rst_n) j0_accept && j0_mode == 2'd1);

  C13_j0_accept_64byte :
  cover property (@(posedge clk) disable iff (!rst_n) j0_accept && j0_mode == 2'd2);

  C13_j0_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) j0_crc_err);

  C13_j0_tim_set :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(j0_tim));

  C13_j0_tim_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(j0_tim));

endmodule

bind fzo_rx_soh fzo_rx_soh_cov u_soh_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg_sdh   (cfg_glob_i.sdh),
    .cfg_ring  (cfg_ring),
    .cfg_m0m1  (cfg_m0m1),
    .m0m1_build(STS_NUM == 192),
    .b1_viol   (evt_b1_viol),
    .b1_eb     (evt_b1_eb),
    .b2_valid  (b2_evt_valid),
    .b2_viol   (b2_evt_viol),
    .m1_stb    (m1_stb_q2),
    .m0_byte   (m0_byte_q2),
    .m1_byte   (m1_byte_q2),
    .k2_stb    (k2_stb_q2),
    .k_code    (byte0_q2[2:0]),
    .ais_state (u_aps.ais_q.state),
    .ais_count (u_aps.ais_q.count),
    .rdi_state (aps_rdi),
    .fop_incons(aps_fop_incons),
    .fop_code  (aps_fop_code),
    .fop_mode  (aps_fop_mode),
    .s1_stb    (s1_stb_q2),
    .s1_byte   (byte0_q2),
    .s1_last   (u_s1.last_q),
    .s1_run    (u_s1.run_q),
    .s1_acc    (s1_acc),
    .j0_mode   (cfg_j0_mode),
    .j0_accept (j0_accept),
    .j0_crc_err(j0_crc_err),
    .j0_tim    (j0_tim)
);
