// =============================================================================
// fzo_es_chk.sv : elastic store assertions, bound into fzo_es
// =============================================================================

module fzo_es_chk #(
    parameter int unsigned STS_NUM     = 192,
    parameter int unsigned FILL_CENTRE = 8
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
    input fzo_es_pkg::fzo_es_j1_t    [fzo_pkg::LANE_NUM-1:0]                      rd_j1_cur,

    input logic                           fifo_wr,
    input logic [fzo_es_pkg::ENTRY_W-1:0] fifo_wr_data,
    input logic                           fifo_rd,
    input logic [fzo_es_pkg::ENTRY_W-1:0] fifo_rd_data,
    input logic                           fifo_recentre,
    input logic                           fifo_pos,
    input logic                           fifo_toh,
    input logic                           fifo_h3,
    input logic                           fifo_q0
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

  // ===========================================================================
  // FIFO of slot 0, also proved in dv/formal/es_fifo
  // ===========================================================================

  // After a reset or a re-centre the reader first meets FILL_CENTRE entries
  // from before it. Every later read must return the oldest byte written
  // since then and not yet read.
  localparam int unsigned HIST_NUM = 64;
  localparam int unsigned HIST_W = $clog2(HIST_NUM);

  typedef logic [HIST_W-1:0] hist_idx_t;

  logic        [ENTRY_W-1:0] hist_q      [HIST_NUM];
  hist_idx_t                 hist_wr_q;
  hist_idx_t                 hist_rd_q;
  hist_idx_t                 hist_wr;
  hist_idx_t                 hist_rd;
  int unsigned               stale_q;
  int unsigned               stale;
  logic                      fifo_known;
  logic        [ENTRY_W-1:0] fifo_expect;

  assign hist_wr     = fifo_recentre ? '0 : hist_wr_q;
  assign hist_rd     = fifo_recentre ? '0 : hist_rd_q;
  assign stale       = fifo_recentre ? FILL_CENTRE : stale_q;
  assign fifo_known  = (stale == 0);
  assign fifo_expect = hist_q[hist_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_wr_q <= '0;
      hist_rd_q <= '0;
      stale_q   <= FILL_CENTRE;
    end else begin
      hist_wr_q <= hist_wr + hist_idx_t'(fifo_wr);
      stale_q   <= stale;
      hist_rd_q <= hist_rd;
      if (fifo_wr) begin
        hist_q[hist_wr] <= fifo_wr_data;
      end
      if (fifo_rd && fifo_known) begin
        hist_rd_q <= hist_rd + hist_idx_t'(1);
      end else if (fifo_rd) begin
        stale_q <= stale - 1;
      end
    end
  end

  a_fifo_order :
  assert property (fifo_rd && fifo_known |=> fifo_rd_data == $past(fifo_expect))
  else $error("slot 0 FIFO byte out of order, lost or duplicated");

  a_fifo_written :
  assert property (fifo_rd && fifo_known |-> hist_rd != hist_wr)
  else $error("slot 0 FIFO read ahead of its writes");

  a_fifo_read_pos :
  assert property (fifo_pos |-> fifo_rd == ((!fifo_toh && !(fifo_q0 && rd_frame_next[0].inc))
      || (fifo_h3 && rd_frame_next[0].dec)))
  else $error("slot 0 FIFO read off the payload and its justification positions");

  a_fifo_adjust_at_h1 :
  assert property (fifo_pos && !rd_decide[0] |-> (rd_frame_next[0].inc == rd_frame_cur[0].inc)
      && (rd_frame_next[0].dec == rd_frame_cur[0].dec))
  else $error("slot 0 justification changed outside its H1");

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
    .rd_j1_cur(u_rd.j1_cur),
    .fifo_wr(wr_ram_en[0] && (u_wr.word_sel == '0)),
    .fifo_wr_data(wr_ram_data[0]),
    .fifo_rd(rd_ram_en[0] && (u_rd.word_sel == '0)),
    .fifo_rd_data(ram_rd_data[0]),
    .fifo_recentre(rd_event[0].valid && (rd_event[0].head == '0)),
    .fifo_pos(u_rd.pos_q2.valid && (u_rd.word_sel == '0)),
    .fifo_toh(u_rd.pos_q2.toh),
    .fifo_h3(u_rd.pos_q2.h3),
    .fifo_q0(u_rd.pos_q2.q0)
);
