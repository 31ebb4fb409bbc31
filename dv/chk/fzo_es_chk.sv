// =============================================================================
// fzo_es_chk.sv : elastic store assertions, bound into fzo_es
// =============================================================================

module fzo_es_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input fzo_pkg::fzo_win_req_t       win_req,
    input fzo_pkg::fzo_win_rsp_t       win_rsp,
    input logic                        init_busy,
    input logic                        core_busy,
    input logic                        bus_open,
    input logic                        add_req,
    input logic                        add_fs_req,
    input logic                        drop_valid,
    input logic                        drop_fs,
    input logic                  [3:0] drop_spe,
    input logic                  [3:0] drop_j1,
    input logic                  [3:0] drop_v1,

    input logic [15:0] tim_cyc,
    input logic [ 6:0] tim_res,
    input logic [ 1:0] tim_agree,
    input logic [15:0] tim_cand,
    input logic        tim_first,
    input logic        tim_rephase,

    input logic                                                                   rd_valid,
    input logic                      [fzo_pkg::LANE_NUM-1:0]                      rd_decide,
    input logic                      [fzo_pkg::LANE_NUM-1:0]                      rd_head,
    input logic                      [fzo_pkg::LANE_NUM-1:0]                      rd_recentre,
    input logic                      [fzo_pkg::LANE_NUM-1:0]                      rd_j1_hit,
    input logic                      [fzo_pkg::LANE_NUM-1:0][fzo_pkg::WORD_W-1:0] rd_head_word,
    input logic                      [fzo_pkg::LANE_NUM-1:0][fzo_pkg::WORD_W-1:0] rd_hit_word,
    input fzo_es_pkg::fzo_es_frame_t [fzo_pkg::LANE_NUM-1:0]                      rd_frame_cur,
    input fzo_es_pkg::fzo_es_frame_t [fzo_pkg::LANE_NUM-1:0]                      rd_frame_next,
    input fzo_es_pkg::fzo_es_j1_t    [fzo_pkg::LANE_NUM-1:0]                      rd_j1_cur
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Host window handshake
  // ===========================================================================

  a_win_ack_one_cycle :
  assert property (win_rsp.ack |=> !win_rsp.ack)
  else $error("window ack longer than one cycle");

  a_win_ack_with_req :
  assert property (win_rsp.ack |-> win_req.req)
  else $error("window ack without a request");

  // ===========================================================================
  // System side
  // ===========================================================================

  a_no_add_while_busy :
  assert property (init_busy |-> !add_req && !add_fs_req)
  else $error("add request during the initialization sweep");

  a_no_add_while_core_busy :
  assert property (core_busy |-> !add_req && !add_fs_req)
  else $error("add request while another unit sweeps");

  a_open_at_frame :
  assert property (add_req && !bus_open |-> add_fs_req)
  else $error("first add request after reset is not word 0 of a frame");

  a_drop_after_add :
  assert property (drop_valid |-> $past(add_req, 3))
  else $error("drop word without the add request three cycles earlier");

  a_add_fs_is_req :
  assert property (add_fs_req |-> add_req)
  else $error("add frame start without a request");

  a_drop_fs_valid :
  assert property (drop_fs |-> drop_valid)
  else $error("drop frame start on an idle cycle");

  a_drop_marks_idle :
  assert property (!drop_valid |-> (drop_spe == '0) && (drop_j1 == '0) && (drop_v1 == '0))
  else $error("drop marks on an idle cycle");

  a_drop_j1_spe :
  assert property (((drop_j1 | drop_v1) & ~drop_spe) == '0)
  else $error("J1 or V1 mark outside the SPE");

  // ===========================================================================
  // System timing, also proved in dv/formal/es
  // ===========================================================================

  a_tim_cyc_range :
  assert property (tim_cyc < 16'(250 * STS_NUM))
  else $error("system cycle counter out of range");

  a_tim_res_range :
  assert property (tim_res < 7'd100)
  else $error("word pattern residue out of range");

  a_tim_agree_range :
  assert property (tim_agree != 2'd3)
  else $error("agreement count out of range");

  a_tim_rephase_agree :
  assert property (tim_rephase && !tim_first |-> (tim_agree == 2'd2) && (tim_cand == tim_cyc))
  else $error("re-phase without three agreeing pulses");

  // ===========================================================================
  // Pointer generator
  // ===========================================================================

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    a_adjust_quiet :
    assert property (rd_decide[l] && (rd_frame_next[l].inc || rd_frame_next[l].dec)
        |-> (rd_frame_cur[l].quiet == 2'd3) && !rd_j1_cur[l].ndf_pend)
    else $error("justification within three frames of the last adjustment");

    a_inc_dec_excl :
    assert property (!(rd_frame_next[l].inc && rd_frame_next[l].dec))
    else $error("increment and decrement in one frame");

    a_ptr_range :
    assert property (rd_decide[l] |-> (rd_frame_next[l].ptr <= fzo_es_ptr_t'(PTR_MAX)))
    else $error("generated pointer out of range");

    a_ais_no_adjust :
    assert property (rd_decide[l] && rd_frame_next[l].ais
        |-> !rd_frame_next[l].inc && !rd_frame_next[l].dec && !rd_frame_next[l].ndf)
    else $error("adjustment in an AIS-P frame");

    // The J1 table has two writers that must never meet on one head
    a_j1_write_apart :
    assert property (!(rd_j1_hit[l] && rd_valid && rd_head[l] && (rd_recentre[l] || rd_decide[l])
        && (rd_head_word[l] == rd_hit_word[l])))
    else $error("J1 hit and head update on one record in one cycle");
  end

endmodule

bind fzo_es fzo_es_chk #(
    .STS_NUM(STS_NUM)
) u_es_chk (
    .clk(clk),
    .rst_n(rst_n),
    .win_req(win_req_i),
    .win_rsp(win_rsp_o),
    .init_busy(init_busy_o),
    .core_busy(u_timing.core_busy_q),
    .bus_open(u_timing.open_q),
    .add_req(add_req_o),
    .add_fs_req(add_fs_req_o),
    .drop_valid(drop_valid_o),
    .drop_fs(drop_fs_o),
    .drop_spe(drop_spe_o),
    .drop_j1(drop_j1_o),
    .drop_v1(drop_v1_o),
    .tim_cyc(16'(u_timing.cyc_q)),
    .tim_res(u_timing.res_q),
    .tim_agree(u_timing.agree_q),
    .tim_cand(16'(u_timing.cand_q)),
    .tim_first(u_timing.first_q),
    .tim_rephase(u_timing.rephase_now),
    .rd_valid(u_rd.pos_q2.valid),
    .rd_decide(u_rd.lane_decide),
    .rd_head({u_rd.map_q2[3].head, u_rd.map_q2[2].head, u_rd.map_q2[1].head, u_rd.map_q2[0].head}),
    .rd_recentre(u_rd.lane_recentre),
    .rd_j1_hit(u_rd.j1_hit),
    .rd_head_word({
      fzo_pkg::WORD_W'(u_rd.map_q2[3].head_word),
      fzo_pkg::WORD_W'(u_rd.map_q2[2].head_word),
      fzo_pkg::WORD_W'(u_rd.map_q2[1].head_word),
      fzo_pkg::WORD_W'(u_rd.map_q2[0].head_word)
    }),
    .rd_hit_word({
      fzo_pkg::WORD_W'(u_rd.j1chk_q3[3].head_word),
      fzo_pkg::WORD_W'(u_rd.j1chk_q3[2].head_word),
      fzo_pkg::WORD_W'(u_rd.j1chk_q3[1].head_word),
      fzo_pkg::WORD_W'(u_rd.j1chk_q3[0].head_word)
    }),
    .rd_frame_cur(u_rd.frame_cur),
    .rd_frame_next(u_rd.frame_next),
    .rd_j1_cur(u_rd.j1_cur)
);
