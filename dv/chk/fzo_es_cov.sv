// =============================================================================
// fzo_es_cov.sv : elastic store pointer generator cover points
// =============================================================================

module fzo_es_cov (
    input logic                         clk,
    input logic                         rst_n,
    input logic [fzo_pkg::LANE_NUM-1:0] decide,
    input logic [fzo_pkg::LANE_NUM-1:0] inc,
    input logic [fzo_pkg::LANE_NUM-1:0] dec,
    input logic [fzo_pkg::LANE_NUM-1:0] ndf
);

  C24_drop_pointer_increment :
  cover property (@(posedge clk) disable iff (!rst_n) |(decide & inc));

  C24_drop_pointer_decrement :
  cover property (@(posedge clk) disable iff (!rst_n) |(decide & dec));

  C24_drop_ndf_after_j1_move :
  cover property (@(posedge clk) disable iff (!rst_n) |(decide & ndf));

endmodule

bind fzo_es_rd fzo_es_cov u_es_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .decide(lane_decide),
    .inc   ({frame_next[3].inc, frame_next[2].inc, frame_next[1].inc, frame_next[0].inc}),
    .dec   ({frame_next[3].dec, frame_next[2].dec, frame_next[1].dec, frame_next[0].dec}),
    .ndf   ({frame_next[3].ndf, frame_next[2].ndf, frame_next[1].ndf, frame_next[0].ndf})
);
