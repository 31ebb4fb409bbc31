// =============================================================================
// fzo_dcpm_cov.sv : correlator and performance monitor cover points
// =============================================================================

module fzo_dcpm_cov
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192,
    parameter int unsigned PM_W    = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    sdh,
    input logic                                    irq,
    // Line defects and path actions
    input logic                                    rs_los,
    input logic                                    rs_lof,
    input logic [ STS_NUM-1:0]                     es_ais,
    input logic [LANE_NUM-1:0]                     hp_server,
    // Path counts
    input logic [LANE_NUM-1:0]                     path_valid,
    input logic [LANE_NUM-1:0][PM_W-1:0]           path_bip,
    // Tributary counts and defect seconds
    input logic [LANE_NUM-1:0]                     trib_valid,
    input logic [LANE_NUM-1:0][     3:0][PM_W-1:0] trib_count,
    input logic [LANE_NUM-1:0]                     ds_valid,
    input logic [LANE_NUM-1:0][     1:0]           ds_amount,
    input logic                                    trib_next_valid
);

  localparam int unsigned COUNT_BIP = 0;
  localparam int unsigned COUNT_REI = 1;
  localparam int unsigned COUNT_INC = 2;
  localparam int unsigned COUNT_DEC = 3;

  logic                lof_alone;
  logic                ais_every_slot;
  logic [LANE_NUM-1:0] b3_several;
  logic [LANE_NUM-1:0] b3_block;
  logic [         3:0] count_seen;
  logic [LANE_NUM-1:0] nds;
  logic [LANE_NUM-1:0] fds;

  assign lof_alone      = rs_lof && !rs_los;
  assign ais_every_slot = &es_ais;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    assign b3_several[l] = path_valid[l] && path_bip[l] > PM_W'(1);
    assign b3_block[l]   = path_valid[l] && path_bip[l] != '0;
    assign nds[l]        = ds_valid[l] && ds_amount[l][0];
    assign fds[l]        = ds_valid[l] && ds_amount[l][1];
  end

  always_comb begin
    count_seen = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      for (int c = 0; c < 4; c++) begin
        count_seen[c] |= trib_valid[l] && trib_count[l][c] != '0;
      end
    end
  end

  // ===========================================================================
  // Line failure into the paths
  // ===========================================================================

  C32_ais_p_every_slot_from_los :
  cover property (@(posedge clk) disable iff (!rst_n) rs_los && ais_every_slot);

  C32_ais_p_every_slot_from_lof_alone :
  cover property (@(posedge clk) disable iff (!rst_n) lof_alone && ais_every_slot);

  C32_server_fail_from_los :
  cover property (@(posedge clk) disable iff (!rst_n) rs_los && |hp_server);

  C32_server_fail_from_lof_alone :
  cover property (@(posedge clk) disable iff (!rst_n) lof_alone && |hp_server);

  // ===========================================================================
  // Counts
  // ===========================================================================

  C28_b3_violations_sonet :
  cover property (@(posedge clk) disable iff (!rst_n) !sdh && |b3_several);

  C28_b3_errored_block_sdh :
  cover property (@(posedge clk) disable iff (!rst_n) sdh && |b3_block);

  C47_trib_bip2_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_seen[COUNT_BIP]);

  C47_trib_rei_v_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_seen[COUNT_REI]);

  C47_trib_increment_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_seen[COUNT_INC]);

  C47_trib_decrement_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_seen[COUNT_DEC]);

  C48_trib_nds :
  cover property (@(posedge clk) disable iff (!rst_n) |nds);

  C48_trib_fds :
  cover property (@(posedge clk) disable iff (!rst_n) |fds);

  // ===========================================================================
  // Interrupt walk
  // ===========================================================================

  C51_trib_next_under_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq && trib_next_valid);

endmodule

bind fzo_dcpm fzo_dcpm_cov #(
    .STS_NUM(STS_NUM),
    .PM_W   (PM_W)
) u_dcpm_cov (
    .clk(clk),
    .rst_n(rst_n),
    .sdh(sdh),
    .irq(irq_o),
    .rs_los(u_line.rs_defect_q[DEF_RS_LOS]),
    .rs_lof(u_line.rs_defect_q[DEF_RS_LOF]),
    .es_ais(dcpm_es_ais_o[STS_NUM-1:0]),
    .hp_server({
      hpm_dcpm_event_i[3].valid && hpm_dcpm_event_i[3].defect[DEF_HP_SRV],
      hpm_dcpm_event_i[2].valid && hpm_dcpm_event_i[2].defect[DEF_HP_SRV],
      hpm_dcpm_event_i[1].valid && hpm_dcpm_event_i[1].defect[DEF_HP_SRV],
      hpm_dcpm_event_i[0].valid && hpm_dcpm_event_i[0].defect[DEF_HP_SRV]
    }),
    .path_valid(path_inc_valid),
    .path_bip({
      path_inc_amount[3][0], path_inc_amount[2][0], path_inc_amount[1][0], path_inc_amount[0][0]
    }),
    .trib_valid(u_trib.inc_valid),
    .trib_count(u_trib.inc_count),
    .ds_valid(u_trib.ds_valid),
    .ds_amount(u_trib.ds_amount),
    .trib_next_valid(trib_next_valid)
);
