// =============================================================================
// fzo_es_rd.sv : read side, pointer generator and J1 check
// =============================================================================

module fzo_es_rd #(
    parameter  int unsigned STS_NUM     = 192,
    parameter  int unsigned DEPTH       = 16,
    parameter  int unsigned FILL_CENTRE = 8,
    parameter  int unsigned FILL_LOW    = 4,
    parameter  int unsigned FILL_HIGH   = 9,
    localparam int unsigned WORDS       = STS_NUM / fzo_pkg::LANE_NUM,
    localparam int unsigned PW          = $clog2(DEPTH) + 1,
    localparam int unsigned WW          = $clog2(WORDS),
    localparam int unsigned AW          = WW + PW - 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable_i,
    input logic rephase_i,

    input fzo_es_pkg::fzo_es_pos_t                                            pos_i,
    input fzo_pkg::fzo_conc_e      [fzo_pkg::LANE_NUM-1:0][WORDS-1:0]         conc_i,
    input logic                    [fzo_pkg::LANE_NUM-1:0][WORDS-1:0][PW-1:0] wp_i,
    input logic                    [ fzo_pkg::STS_MAX-1:0]                    ais_i,

    // re-centre requests
    input fzo_es_pkg::fzo_es_recentre_t [fzo_pkg::LANE_NUM-1:0] wr_req_i,
    input logic                                                 clear_i,
    input fzo_pkg::fzo_slot_t                                   clear_slot_i,

    // host clear of sticky causes
    input logic                      cause_clr_i,
    input fzo_pkg::fzo_slot_t        cause_clr_slot_i,
    input fzo_es_pkg::fzo_es_cause_t cause_clr_bits_i,

    // FIFO memory read ports
    output logic [fzo_pkg::LANE_NUM-1:0]                          ram_rd_en_o,
    output logic [fzo_pkg::LANE_NUM-1:0][                 AW-1:0] ram_rd_addr_o,
    input  logic [fzo_pkg::LANE_NUM-1:0][fzo_es_pkg::ENTRY_W-1:0] ram_rd_data_i,

    output fzo_es_pkg::fzo_es_fmt_word_t fmt_o,

    output fzo_es_pkg::fzo_es_recentre_t [fzo_pkg::LANE_NUM-1:0] event_o,
    output fzo_es_pkg::fzo_es_pj_t       [fzo_pkg::LANE_NUM-1:0] gen_o,

    // state tables for the host window
    output logic                      [fzo_pkg::LANE_NUM-1:0][WORDS-1:0][PW-1:0] rp_o,
    output fzo_es_pkg::fzo_es_frame_t [fzo_pkg::LANE_NUM-1:0][WORDS-1:0]         frame_o,
    output fzo_es_pkg::fzo_es_j1_t    [fzo_pkg::LANE_NUM-1:0][WORDS-1:0]         j1_o,
    output fzo_es_pkg::fzo_es_cause_t [fzo_pkg::LANE_NUM-1:0][WORDS-1:0]         cause_o
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  typedef logic [PW-1:0] ptr_t;
  typedef logic [WW-1:0] word_t;

  localparam fzo_es_ptr_t I_BITS = 10'b10_1010_1010;
  localparam fzo_es_ptr_t D_BITS = 10'b01_0101_0101;

  // ===========================================================================
  // Stage 1: slot structure
  // ===========================================================================

  typedef struct packed {
    logic      head;
    logic      remote;
    fzo_slot_t head_slot;
    word_t     head_word;
  } lane_map_t;

  // The word position beyond the fields used here is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  fzo_es_pos_t                pos_q2;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_map_t   [LANE_NUM-1:0] map_d;
  lane_map_t   [LANE_NUM-1:0] map_q2;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      fzo_slot_t slot;
      fzo_slot_t mask;
      slot               = fzo_slot_t'({pos_i.word_idx, 2'(l)});
      mask               = head_mask(conc_i[l][WW'(pos_i.word_idx)], STS_NUM);
      map_d[l].head_slot = slot & mask;
      map_d[l].head_word = word_t'(map_d[l].head_slot >> 2);
      map_d[l].remote    = (mask[1:0] != 2'b11);
      map_d[l].head      = (map_d[l].head_slot == slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q2 <= '0;
      map_q2 <= '0;
    end else begin
      pos_q2       <= pos_i;
      pos_q2.valid <= pos_i.valid && enable_i;
      pos_q2.fs    <= pos_i.fs && enable_i;
      map_q2       <= map_d;
    end
  end

  // ===========================================================================
  // Stage 2: head state, frame decision, re-centre and FIFO read
  // ===========================================================================

  ptr_t          [LANE_NUM-1:0][WORDS-1:0] rp_q;
  fzo_es_frame_t [LANE_NUM-1:0][WORDS-1:0] frame_q;
  fzo_es_j1_t    [LANE_NUM-1:0][WORDS-1:0] j1_q;
  fzo_es_cause_t [LANE_NUM-1:0][WORDS-1:0] pend_q;
  fzo_es_cause_t [LANE_NUM-1:0][WORDS-1:0] cause_q;

  fzo_es_frame_t [LANE_NUM-1:0]            frame_cur;
  fzo_es_frame_t [LANE_NUM-1:0]            frame_next;
  fzo_es_frame_t                           head0_frame;
  fzo_es_j1_t    [LANE_NUM-1:0]            j1_cur;
  fzo_es_j1_t    [LANE_NUM-1:0]            j1_next;
  ptr_t          [LANE_NUM-1:0]            rp_cur;
  ptr_t          [LANE_NUM-1:0]            rp_next;
  ptr_t                                    head0_rp;
  ptr_t          [LANE_NUM-1:0]            wp_cur;
  fzo_es_cause_t [LANE_NUM-1:0]            pend_cur;
  logic          [LANE_NUM-1:0]            lane_rd;
  logic          [LANE_NUM-1:0]            lane_decide;
  logic          [LANE_NUM-1:0]            lane_recentre;
  logic          [LANE_NUM-1:0]            lane_silent;
  fzo_es_cause_t [LANE_NUM-1:0]            lane_cause;
  word_t                                   word_sel;

  assign word_sel = word_t'(pos_q2.word_idx);

  // Lane 0's head result feeds lanes 1 to 3 of the largest group in the same
  // cycle. Each lane computes into its own signals, and lane 0's are taken
  // from them directly, so the simulator sees no loop through the vectors.
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_rd_lane
    fzo_es_frame_t lane_frame_next;
    ptr_t          lane_rp_next;

    always_comb begin
      lane_map_t map;
      ptr_t      fill;
      logic      allow;
      logic      underflow;
      logic      centred;
      logic      centre_now;

      map = map_q2[l];

      // The largest group has its head in lane 0. Members in the head's own
      // word take lane 0's results of this cycle.
      if (map.remote && (l != 0)) begin
        frame_cur[l] = (word_sel == '0) ? head0_frame : frame_q[0][0];
        rp_cur[l]    = (word_sel == '0) ? head0_rp : rp_q[0][0];
        j1_cur[l]    = j1_q[0][0];
        wp_cur[l]    = wp_i[0][0];
        pend_cur[l]  = '0;
      end else begin
        frame_cur[l] = frame_q[l][map.head_word];
        rp_cur[l]    = rp_q[l][map.head_word];
        j1_cur[l]    = j1_q[l][map.head_word];
        wp_cur[l]    = wp_i[l][map.head_word];
        pend_cur[l]  = pend_q[l][map.head_word];
      end

      lane_frame_next  = frame_cur[l];
      j1_next[l]       = j1_cur[l];
      lane_decide[l]   = pos_q2.valid && map.head && pos_q2.h1;
      lane_recentre[l] = 1'b0;
      lane_silent[l]   = 1'b0;
      lane_cause[l]    = '0;
      fill             = wp_cur[l] - rp_cur[l];
      centred          = (fill > ptr_t'(FILL_LOW)) && (fill < ptr_t'(FILL_HIGH));
      centre_now       = 1'b0;
      allow            = (frame_cur[l].quiet == 2'd3) && (pend_cur[l] == '0);

      // Frame decision at the head's H1
      if (lane_decide[l]) begin
        lane_frame_next.ais    = 1'b0;
        lane_frame_next.inc    = 1'b0;
        lane_frame_next.dec    = 1'b0;
        lane_frame_next.ndf    = 1'b0;
        lane_frame_next.ptr_tx = frame_cur[l].ptr;
        if (ais_i[map.head_slot]) begin
          lane_frame_next.ais = 1'b1;
        end else if (frame_cur[l].ais && !j1_cur[l].ndf_pend) begin
          lane_frame_next.ais = 1'b1;
        end else if (j1_cur[l].ndf_pend && j1_cur[l].fresh && !centred) begin
          // A new pointer found at a fill off the centre is dropped and the
          // FIFO re-centred at this sample point, so the pointer announced a
          // frame later starts with margin both ways.
          lane_frame_next.ais = frame_cur[l].ais;
          centre_now          = 1'b1;
        end else if (j1_cur[l].ndf_pend) begin
          lane_frame_next.ndf    = 1'b1;
          lane_frame_next.ptr    = j1_cur[l].ptr_new;
          lane_frame_next.ptr_tx = j1_cur[l].ptr_new;
          j1_next[l].ndf_pend    = 1'b0;
        end else if (allow && (fill >= ptr_t'(FILL_HIGH))) begin
          lane_frame_next.dec = 1'b1;
          lane_frame_next.ptr    = (frame_cur[l].ptr == '0) ?
              fzo_es_ptr_t'(PTR_MAX) : frame_cur[l].ptr - fzo_es_ptr_t'(1);
          lane_frame_next.ptr_tx = frame_cur[l].ptr ^ D_BITS;
        end else if (allow && (fill <= ptr_t'(FILL_LOW))) begin
          lane_frame_next.inc = 1'b1;
          lane_frame_next.ptr    = (frame_cur[l].ptr == fzo_es_ptr_t'(PTR_MAX)) ?
              '0 : frame_cur[l].ptr + fzo_es_ptr_t'(1);
          lane_frame_next.ptr_tx = frame_cur[l].ptr ^ I_BITS;
        end
        if (lane_frame_next.inc || lane_frame_next.dec || lane_frame_next.ndf) begin
          lane_frame_next.quiet = '0;
        end else if (frame_cur[l].quiet != 2'd3) begin
          lane_frame_next.quiet = frame_cur[l].quiet + 2'd1;
        end
      end

      // FIFO read at the payload positions of the current frame
      lane_rd[l] = pos_q2.valid && ((!pos_q2.toh && !(pos_q2.q0 && lane_frame_next.inc))
          || (pos_q2.h3 && lane_frame_next.dec));

      // Re-centre of the group, only at the head
      underflow = lane_rd[l] && (fill == '0);
      if (pos_q2.valid && map.head) begin
        if ((pend_cur[l] != '0) || underflow || centre_now
            || (lane_decide[l] && lane_frame_next.ais)) begin
          lane_recentre[l] = 1'b1;
          // A group whose pointer is not yet announced reports no overflow
          // or underflow, so an empty FIFO raises no event storm.
          lane_silent[l] = lane_frame_next.ais || ((j1_cur[l].acq || j1_cur[l].ndf_pend)
              && !pend_cur[l][CAUSE_STRUCT] && !pend_cur[l][CAUSE_CLEAR]);
          lane_cause[l] = pend_cur[l];
          lane_cause[l][CAUSE_UNF] = underflow && (pend_cur[l] == '0);
          j1_next[l].acq = 1'b1;
          j1_next[l].ndf_pend = 1'b0;
          // A group that is formed anew or cleared drops the AIS-P it had
          // while it waited for a J1, unless the correlator asks for AIS now.
          if ((pend_cur[l][CAUSE_STRUCT] || pend_cur[l][CAUSE_CLEAR])
              && !(lane_decide[l] && ais_i[map.head_slot])) begin
            lane_frame_next.ais = 1'b0;
          end
        end
        lane_rp_next = (lane_recentre[l] ? wp_cur[l] - ptr_t'(FILL_CENTRE) : rp_cur[l])
            + ptr_t'(lane_rd[l]);
      end else begin
        lane_rp_next = rp_cur[l];
      end

      ram_rd_en_o[l]   = lane_rd[l];
      ram_rd_addr_o[l] = {word_sel, lane_rp_next[PW-2:0]};
    end

    assign frame_next[l] = lane_frame_next;
    assign rp_next[l]    = lane_rp_next;

    if (l == 0) begin : g_head0
      assign head0_frame = lane_frame_next;
      assign head0_rp    = lane_rp_next;
    end
  end

  // ===========================================================================
  // Stage 3: J1 check
  // ===========================================================================

  typedef struct packed {
    logic        check;
    word_t       head_word;
    fzo_es_ptr_t q;
    fzo_es_ptr_t ptr;
    logic        acq;
  } lane_j1_t;

  fzo_es_fmt_word_t                fmt_q3;
  lane_j1_t         [LANE_NUM-1:0] j1chk_q3;
  logic             [LANE_NUM-1:0] j1_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_q3   <= '0;
      j1chk_q3 <= '0;
    end else begin
      fmt_q3.valid <= pos_q2.valid;
      fmt_q3.fs    <= pos_q2.fs;
      fmt_q3.open  <= pos_q2.open;
      for (int l = 0; l < LANE_NUM; l++) begin
        fmt_q3.lane[l].head   <= map_q2[l].head;
        fmt_q3.lane[l].toh    <= pos_q2.toh;
        fmt_q3.lane[l].h1     <= pos_q2.h1;
        fmt_q3.lane[l].h2     <= pos_q2.h2;
        fmt_q3.lane[l].h3     <= pos_q2.h3;
        fmt_q3.lane[l].stuff  <= pos_q2.q0 && frame_next[l].inc;
        fmt_q3.lane[l].rd     <= lane_rd[l];
        fmt_q3.lane[l].ais    <= frame_next[l].ais;
        fmt_q3.lane[l].ndf    <= frame_next[l].ndf;
        fmt_q3.lane[l].ptr_tx <= frame_next[l].ptr_tx;

        j1chk_q3[l].check     <= lane_rd[l] && map_q2[l].head;
        j1chk_q3[l].head_word <= map_q2[l].head_word;
        j1chk_q3[l].q         <= pos_q2.h3 ? fzo_es_ptr_t'(Q_H3) : pos_q2.q;
        j1chk_q3[l].ptr       <= frame_next[l].ptr;
        j1chk_q3[l].acq       <= j1_next[l].acq;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      j1_hit[l] = j1chk_q3[l].check && ram_rd_data_i[l][ENTRY_W-1]
          && (j1chk_q3[l].acq || (j1chk_q3[l].q != j1chk_q3[l].ptr));
    end
  end

  assign fmt_o = fmt_q3;

  // ===========================================================================
  // State tables
  // ===========================================================================

  // A J1 hit and a stage-2 update of the same head never meet, because a
  // head's bytes are a whole column apart. The stage-2 update is applied last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      for (int l = 0; l < LANE_NUM; l++) begin
        for (int w = 0; w < WORDS; w++) begin
          rp_q[l][w]          <= ptr_t'(DEPTH * 2 - FILL_CENTRE);
          j1_q[l][w].ndf_pend <= 1'b0;
          j1_q[l][w].fresh    <= 1'b0;
          j1_q[l][w].acq      <= 1'b1;
          j1_q[l][w].ptr_new  <= '0;
        end
      end
    end else begin
      // A re-phase moves every J1, so any pointer found before it is stale
      if (rephase_i) begin
        for (int l = 0; l < LANE_NUM; l++) begin
          for (int w = 0; w < WORDS; w++) begin
            j1_q[l][w].ndf_pend <= 1'b0;
            j1_q[l][w].acq      <= 1'b1;
          end
        end
      end
      for (int l = 0; l < LANE_NUM; l++) begin
        if (j1_hit[l] && !rephase_i) begin
          j1_q[l][j1chk_q3[l].head_word].ndf_pend <= 1'b1;
          j1_q[l][j1chk_q3[l].head_word].fresh    <= j1chk_q3[l].acq;
          j1_q[l][j1chk_q3[l].head_word].acq      <= 1'b0;
          j1_q[l][j1chk_q3[l].head_word].ptr_new  <= j1chk_q3[l].q;
        end
        if (pos_q2.valid && map_q2[l].head) begin
          rp_q[l][map_q2[l].head_word]    <= rp_next[l];
          frame_q[l][map_q2[l].head_word] <= frame_next[l];
          if ((lane_recentre[l] || lane_decide[l]) && !rephase_i) begin
            j1_q[l][map_q2[l].head_word] <= j1_next[l];
          end
        end
      end
    end
  end

  // Pending re-centre requests and sticky causes, per head
  fzo_es_cause_t [LANE_NUM-1:0][WORDS-1:0] pend_d;
  fzo_es_cause_t [LANE_NUM-1:0][WORDS-1:0] cause_d;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      for (int w = 0; w < WORDS; w++) begin
        fzo_es_cause_t pend_set;
        fzo_es_cause_t pend_clr;
        fzo_es_cause_t cause_set;
        fzo_es_cause_t cause_clr;
        fzo_slot_t     slot;
        slot      = fzo_slot_t'(4 * w + l);
        pend_set  = '0;
        pend_clr  = '0;
        cause_set = '0;
        cause_clr = '0;
        for (int r = 0; r < LANE_NUM; r++) begin
          if (wr_req_i[r].valid && (wr_req_i[r].head == slot)) begin
            pend_set = pend_set | wr_req_i[r].cause;
          end
        end
        if (clear_i && (clear_slot_i == slot)) begin
          pend_set[CAUSE_CLEAR] = 1'b1;
        end
        if (pos_q2.valid && map_q2[l].head && (map_q2[l].head_word == word_t'(w))
            && lane_recentre[l]) begin
          pend_clr = '1;
          if (!lane_silent[l]) begin
            cause_set = lane_cause[l];
          end
        end
        if (cause_clr_i && (cause_clr_slot_i == slot)) begin
          cause_clr = cause_clr_bits_i;
        end
        pend_d[l][w]  = (pend_q[l][w] & ~pend_clr) | pend_set;
        cause_d[l][w] = (cause_q[l][w] & ~cause_clr) | cause_set;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q  <= '0;
      cause_q <= '0;
    end else begin
      pend_q  <= pend_d;
      cause_q <= cause_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      event_o[l]        = '0;
      event_o[l].valid  = pos_q2.valid && map_q2[l].head && lane_recentre[l];
      event_o[l].silent = lane_silent[l];
      event_o[l].head   = map_q2[l].head_slot;
      event_o[l].cause  = lane_cause[l];

      gen_o[l]          = '0;
      gen_o[l].inc      = lane_decide[l] && frame_next[l].inc;
      gen_o[l].dec      = lane_decide[l] && frame_next[l].dec;
      gen_o[l].word     = fzo_word_idx_t'(map_q2[l].head_word);
    end
  end

  assign rp_o    = rp_q;
  assign frame_o = frame_q;
  assign j1_o    = j1_q;
  assign cause_o = cause_q;

endmodule
