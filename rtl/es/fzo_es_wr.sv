// =============================================================================
// fzo_es_wr.sv : elastic store write side and structure tracking
// =============================================================================

module fzo_es_wr #(
    parameter  int unsigned STS_NUM = 192,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned WORDS   = STS_NUM / fzo_pkg::LANE_NUM,
    localparam int unsigned PW      = $clog2(DEPTH) + 1,
    localparam int unsigned WW      = $clog2(WORDS),
    localparam int unsigned AW      = WW + PW - 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enable_i,
    input fzo_pkg::fzo_rx_word_t word_i,
    // A CLR_STS3 clear has no group field
    /* verilator lint_off UNUSEDSIGNAL */
    input fzo_pkg::fzo_clr_t     clr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic               [fzo_pkg::LANE_NUM-1:0][WORDS-1:0][PW-1:0] rp_i,
    output logic               [fzo_pkg::LANE_NUM-1:0][WORDS-1:0][PW-1:0] wp_o,
    output fzo_pkg::fzo_conc_e [fzo_pkg::LANE_NUM-1:0][WORDS-1:0]         conc_o,

    output logic [fzo_pkg::LANE_NUM-1:0]                          ram_wr_en_o,
    output logic [fzo_pkg::LANE_NUM-1:0][                 AW-1:0] ram_wr_addr_o,
    output logic [fzo_pkg::LANE_NUM-1:0][fzo_es_pkg::ENTRY_W-1:0] ram_wr_data_o,

    output fzo_es_pkg::fzo_es_recentre_t [fzo_pkg::LANE_NUM-1:0] req_o,
    output fzo_es_pkg::fzo_es_pj_t       [fzo_pkg::LANE_NUM-1:0] det_o
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  typedef logic [PW-1:0] ptr_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  // Only some marks of the stream word are used by the store
  /* verilator lint_off UNUSEDSIGNAL */
  fzo_rx_word_t word_q1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q1 <= '0;
    end else begin
      word_q1       <= word_i;
      word_q1.valid <= word_i.valid && enable_i;
    end
  end

  // ===========================================================================
  // Head lookup and write pointer update
  // ===========================================================================

  ptr_t      [LANE_NUM-1:0][WORDS-1:0] wp_q;
  fzo_conc_e [LANE_NUM-1:0][WORDS-1:0] conc_q;

  logic      [LANE_NUM-1:0]            lane_head;
  logic      [LANE_NUM-1:0]            lane_write;
  logic      [LANE_NUM-1:0]            lane_remote;
  fzo_slot_t [LANE_NUM-1:0]            lane_head_slot;
  logic      [LANE_NUM-1:0][   WW-1:0] lane_head_word;
  ptr_t      [LANE_NUM-1:0]            lane_wp_cur;
  ptr_t      [LANE_NUM-1:0]            lane_wp_next;
  ptr_t                                head0_wp_next;
  logic      [LANE_NUM-1:0]            lane_overflow;
  logic      [LANE_NUM-1:0]            lane_struct;
  logic      [      WW-1:0]            word_sel;

  assign word_sel = WW'(word_q1.word_idx);

  // ===========================================================================
  // Posted structure clears
  // ===========================================================================

  // A clear of STS-3 group g marks slots g, g+G and g+2G, which share a lane.
  // Each mark is taken at the slot's byte in row 3, column 3, the first byte
  // that carries the new structure marks.
  localparam int unsigned GROUP_NUM = STS_NUM / 3;
  localparam int unsigned GROUP_WORDS = GROUP_NUM / LANE_NUM;

  logic [LANE_NUM-1:0][WORDS-1:0] clr_pend_q;
  logic                           clr_take;
  logic [LANE_NUM-1:0]            lane_clr;

  assign clr_take = word_q1.valid && (word_q1.row == ROW_W'(3)) && (word_q1.col == COL_W'(3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_pend_q <= '0;
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (lane_clr[l]) begin
          clr_pend_q[l][word_sel] <= 1'b0;
        end
      end
      if (clr_i.valid && (clr_i.kind == CLR_STS3)) begin
        for (int m = 0; m < 3; m++) begin
          clr_pend_q[clr_i.slot[1:0]][WW'(clr_i.slot>>2)+WW'(m*GROUP_WORDS)] <= 1'b1;
        end
      end
    end
  end

  // Lane 0's head pointer feeds lanes 1 to 3 of the largest group in the same
  // cycle. Each lane computes into its own signal, and lane 0's is taken from
  // it directly, so the simulator sees no loop through the vector.
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_wr_lane
    ptr_t lane_wp_new;

    always_comb begin
      fzo_slot_t      slot;
      fzo_slot_t      mask;
      // Only some marks of a lane are used by the store
      /* verilator lint_off UNUSEDSIGNAL */
      fzo_lane_mark_t mark;
      /* verilator lint_on UNUSEDSIGNAL */
      ptr_t           rp_head;

      mark              = word_q1.mark[l];
      slot              = fzo_slot_t'({word_q1.word_idx, 2'(l)});
      mask              = head_mask(mark.conc, STS_NUM);

      lane_head_slot[l] = slot & mask;
      lane_head_word[l] = WW'(lane_head_slot[l] >> 2);
      lane_remote[l]    = (mask[1:0] != 2'b11);
      lane_head[l]      = (lane_head_slot[l] == slot);
      lane_write[l]     = word_q1.valid && ((mark.spe && !mark.pj_stuff) || mark.h3_data);

      // The largest group has its head in lane 0. Members in the head's own
      // word take lane 0's new pointer of this cycle.
      if (lane_remote[l] && (l != 0)) begin
        lane_wp_cur[l] = (word_sel == '0) ? head0_wp_next : wp_q[0][0];
        rp_head        = rp_i[0][0];
      end else begin
        lane_wp_cur[l] = wp_q[l][lane_head_word[l]];
        rp_head        = rp_i[l][lane_head_word[l]];
      end

      lane_wp_new = lane_wp_cur[l] + ptr_t'(lane_head[l] && lane_write[l]);
      lane_overflow[l] = lane_head[l] && lane_write[l] && ((lane_wp_new - rp_head) > ptr_t'(DEPTH));
      // Every STS-3 group of a concatenation is cleared together, so only the
      // new head asks for the re-centre and the group moves once.
      lane_clr[l] = clr_take && clr_pend_q[l][word_sel];
      lane_struct[l] = lane_clr[l] && lane_head[l];

      ram_wr_en_o[l] = lane_write[l];
      ram_wr_addr_o[l] = {word_sel, lane_wp_new[PW-2:0]};
      ram_wr_data_o[l] = {
        mark.hoj1,
        mark.vbyte && (mark.vbyte_idx == 2'd0),
        word_q1.data[(LANE_NUM-1-l)*BYTE_W+:BYTE_W]
      };
    end

    assign lane_wp_next[l] = lane_wp_new;

    if (l == 0) begin : g_head0
      assign head0_wp_next = lane_wp_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q   <= '0;
      conc_q <= '0;
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (lane_head[l] && lane_write[l]) begin
          wp_q[l][lane_head_word[l]] <= lane_wp_next[l];
        end
        if (word_q1.valid) begin
          conc_q[l][word_sel] <= word_q1.mark[l].conc;
        end
      end
    end
  end

  assign wp_o   = wp_q;
  assign conc_o = conc_q;

  // ===========================================================================
  // Re-centre requests and detected justifications
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      req_o[l]                     = '0;
      req_o[l].valid               = lane_overflow[l] || lane_struct[l];
      req_o[l].head                = lane_head_slot[l];
      req_o[l].cause               = '0;
      req_o[l].cause[CAUSE_OVF]    = lane_overflow[l];
      req_o[l].cause[CAUSE_STRUCT] = lane_struct[l];

      det_o[l]                     = '0;
      det_o[l].inc                 = word_q1.valid && lane_head[l] && word_q1.mark[l].pj_stuff;
      det_o[l].dec                 = word_q1.valid && lane_head[l] && word_q1.mark[l].h3_data;
      det_o[l].word                = fzo_word_idx_t'(lane_head_word[l]);
    end
  end

endmodule
