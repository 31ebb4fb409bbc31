// =============================================================================
// fzo_es_fifo_formal.sv : proof harness for one elastic store FIFO
// =============================================================================

module fzo_es_fifo_formal #(
    parameter int unsigned STS_NUM = 12,
    parameter int unsigned DEPTH   = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input fzo_pkg::fzo_rx_word_t     word,
    input fzo_pkg::fzo_clr_t         clr,
    input fzo_es_pkg::fzo_es_pos_t   pos,
    input logic                      rephase,
    input logic                      ais,
    input logic                      clear,
    input fzo_pkg::fzo_slot_t        clear_slot,
    input logic                      cause_clr,
    input fzo_pkg::fzo_slot_t        cause_clr_slot,
    input fzo_es_pkg::fzo_es_cause_t cause_clr_bits,
    input logic                      pick
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  localparam int unsigned WORDS = STS_NUM / LANE_NUM;
  localparam int unsigned WW = $clog2(WORDS);
  localparam int unsigned PW = $clog2(DEPTH) + 1;
  localparam int unsigned DW = PW - 1;
  localparam int unsigned AW = WW + DW;
  localparam int unsigned CENTRE = DEPTH / 2;

  typedef logic [PW-1:0] ptr_t;

  // ===========================================================================
  // Design, lane 0 memory only
  // ===========================================================================

  logic             [LANE_NUM-1:0][  WORDS-1:0][PW-1:0] rp;
  logic             [LANE_NUM-1:0][  WORDS-1:0][PW-1:0] wp;
  fzo_conc_e        [LANE_NUM-1:0][  WORDS-1:0]         conc;
  logic             [LANE_NUM-1:0]                      wr_en;
  logic             [LANE_NUM-1:0][     AW-1:0]         wr_addr;
  logic             [LANE_NUM-1:0][ENTRY_W-1:0]         wr_data;
  logic             [LANE_NUM-1:0]                      rd_en;
  logic             [LANE_NUM-1:0][     AW-1:0]         rd_addr;
  logic             [LANE_NUM-1:0][ENTRY_W-1:0]         rd_data;
  fzo_es_recentre_t [LANE_NUM-1:0]                      wr_req;
  fzo_es_recentre_t [LANE_NUM-1:0]                      rd_event;

  // Outputs that the properties do not need
  /* verilator lint_off UNUSEDSIGNAL */
  fzo_es_pj_t       [LANE_NUM-1:0]                      det;
  fzo_es_pj_t       [LANE_NUM-1:0]                      gen;
  fzo_es_fmt_word_t                                     fmt;
  fzo_es_frame_t    [LANE_NUM-1:0][  WORDS-1:0]         frame;
  fzo_es_j1_t       [LANE_NUM-1:0][  WORDS-1:0]         j1;
  fzo_es_cause_t    [LANE_NUM-1:0][  WORDS-1:0]         cause;
  /* verilator lint_on UNUSEDSIGNAL */

  fzo_es_wr #(
      .STS_NUM(STS_NUM),
      .DEPTH  (DEPTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (1'b1),
      .word_i       (word),
      .clr_i        (clr),
      .rp_i         (rp),
      .wp_o         (wp),
      .conc_o       (conc),
      .ram_wr_en_o  (wr_en),
      .ram_wr_addr_o(wr_addr),
      .ram_wr_data_o(wr_data),
      .req_o        (wr_req),
      .det_o        (det)
  );

  fzo_es_mem #(
      .WORDS(WORDS),
      .DEPTH(DEPTH)
  ) u_mem (
      .clk      (clk),
      .rd_en_i  (rd_en[0]),
      .rd_addr_i(rd_addr[0]),
      .rd_data_o(rd_data[0]),
      .wr_en_i  (wr_en[0]),
      .wr_addr_i(wr_addr[0]),
      .wr_data_i(wr_data[0])
  );

  assign rd_data[LANE_NUM-1:1] = '0;

  fzo_es_rd #(
      .STS_NUM    (STS_NUM),
      .DEPTH      (DEPTH),
      .FILL_CENTRE(CENTRE),
      .FILL_LOW   (DEPTH / 4),
      .FILL_HIGH  (CENTRE + 1)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable_i        (1'b1),
      .rephase_i       (rephase),
      .pos_i           (pos),
      .conc_i          (conc),
      .wp_i            (wp),
      .ais_i           (STS_MAX'(ais)),
      .wr_req_i        (wr_req),
      .clear_i         (clear),
      .clear_slot_i    (clear_slot),
      .cause_clr_i     (cause_clr),
      .cause_clr_slot_i(cause_clr_slot),
      .cause_clr_bits_i(cause_clr_bits),
      .ram_rd_en_o     (rd_en),
      .ram_rd_addr_o   (rd_addr),
      .ram_rd_data_i   (rd_data),
      .fmt_o           (fmt),
      .event_o         (rd_event),
      .gen_o           (gen),
      .rp_o            (rp),
      .frame_o         (frame),
      .j1_o            (j1),
      .cause_o         (cause)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb begin
    if (start_q) assume (!rst_n);
    assume (word.word_idx < fzo_word_idx_t'(WORDS));
    assume (pos.word_idx < fzo_word_idx_t'(WORDS));
  end

  // ===========================================================================
  // History of slot 0
  // ===========================================================================

  // After a reset or a re-centre of slot 0's group the reader trails the
  // writer by CENTRE entries, and a re-centre drops what the FIFO held. Any
  // byte written in between may be picked. It must come out at the read that
  // follows exactly the bytes that were ahead of it when it was written.
  logic               slot_wr;
  logic               slot_rd;
  logic               recentre;
  ptr_t               fill;
  ptr_t               fill_q;
  logic               tracked_q;
  ptr_t               ahead_q;
  logic [ENTRY_W-1:0] token_q;
  logic               check_q;
  logic [ENTRY_W-1:0] expect_q;

  assign slot_wr  = wr_en[0] && (wr_addr[0][AW-1:DW] == '0);
  assign slot_rd  = rd_en[0] && (rd_addr[0][AW-1:DW] == '0);
  assign recentre = rd_event[0].valid && (rd_event[0].head == '0);
  assign fill     = recentre ? ptr_t'(CENTRE) : fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= ptr_t'(CENTRE);
      tracked_q <= 1'b0;
      ahead_q   <= '0;
      token_q   <= '0;
      check_q   <= 1'b0;
      expect_q  <= '0;
    end else begin
      fill_q  <= fill + ptr_t'(slot_wr) - ptr_t'(slot_rd);
      check_q <= 1'b0;
      if (tracked_q && !recentre && slot_rd) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
          check_q   <= 1'b1;
          expect_q  <= token_q;
        end else begin
          ahead_q <= ahead_q - ptr_t'(1);
        end
      end else if ((!tracked_q || recentre) && slot_wr && pick) begin
        tracked_q <= 1'b1;
        ahead_q   <= fill - ptr_t'(slot_rd);
        token_q   <= wr_data[0];
      end else if (recentre) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic               slot_pos;
  logic               inc;
  logic               dec;
  logic               overflow;
  ptr_t               token_ptr;
  logic [ENTRY_W-1:0] token_ram;

  assign slot_pos  = u_rd.pos_q2.valid && (u_rd.word_sel == '0);
  assign inc       = u_rd.frame_next[0].inc;
  assign dec       = u_rd.frame_next[0].dec;
  assign overflow  = u_rd.pend_q[0][0][CAUSE_OVF];
  assign token_ptr = u_rd.rp_q[0][0] + ahead_q + ptr_t'(1);
  assign token_ram = u_mem.u_ram.g_flops.mem_q[token_ptr[DW-1:0]][ENTRY_W-1:0];

  always_comb begin
    if (rst_n) begin
      // Bytes out equal bytes in, in order, none lost or duplicated
      if (check_q) begin
        assert (rd_data[0] == expect_q);
      end

      // Reads follow the payload, shifted only at H3 and the byte after it
      if (slot_pos) begin
        assert (slot_rd == ((!u_rd.pos_q2.toh && !(u_rd.pos_q2.q0 && inc))
            || (u_rd.pos_q2.h3 && dec)));
      end

      // A justification is decided only at the head's H1, never both ways
      if (slot_pos && !u_rd.lane_decide[0]) begin
        assert (inc == u_rd.frame_cur[0].inc);
        assert (dec == u_rd.frame_cur[0].dec);
      end
      if (slot_pos) begin
        assert (!(inc && dec));
      end

      // Invariants that make the proof inductive. The fill of the history
      // is the fill of the pointers, it passes DEPTH only by an overflow
      // that is then pending, and the picked byte waits in the RAM.
      assert (!(u_rd.frame_q[0][0].inc && u_rd.frame_q[0][0].dec));
      assert (fill_q == u_wr.wp_q[0][0] - u_rd.rp_q[0][0]);
      if (!overflow) begin
        assert (fill_q <= ptr_t'(DEPTH));
        if (tracked_q) begin
          assert (ahead_q < fill_q);
          assert (token_ram == token_q);
        end
      end

      // Reachable cases
      cover (check_q);
      cover (slot_rd && u_rd.pos_q2.h3);
      cover (slot_pos && u_rd.pos_q2.q0 && inc);
      cover (check_q && (u_mem.rd_part_q == '0) && u_wr.word_sel != '0);
    end
  end

endmodule
