// =============================================================================
// fzo_rx_lpi_lane.sv : tributary records and pointer pipeline of one lane
// =============================================================================

module fzo_rx_lpi_lane
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
  import fzo_rx_lpi_pkg::*;
#(
    parameter int unsigned STS_NUM = 192,
    parameter int unsigned LANE = 0,
    localparam int unsigned WORD_NUM = STS_NUM / 4,
    localparam int unsigned WORD_IW = $clog2(WORD_NUM),
    localparam int unsigned BANKS = (WORD_NUM % 2 == 0) ? 2 : WORD_NUM,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned DEPTH    = (BANKS == 2) ? WORD_NUM * TRIB_PER_STS : TRIB_PER_STS << WORD_IW,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,
    input logic vote_i,
    input logic ss_check_i,

    // byte with its position, stage 2
    input lpi_pos_t pos_lane_byte_q2_i,

    // pending clears of the stage-2 byte's slot
    input logic                    pos_lane_change_q2_i,
    input logic [TRIB_PER_STS-1:0] pos_lane_pend_mask_q2_i,

    // marks, stage 6
    output lpi_mark_t lane_top_mark_q6_o,

    // tributary record read
    input  logic                     host_lane_req_i,
    input  logic       [WORD_IW-1:0] host_lane_word_i,
    input  lpi_tslot_t               host_lane_tslot_i,
    output logic                     lane_host_ack_o,
    output lpi_rec_t                 lane_host_rec_o,
    output logic                     lane_host_pend_o,

    output logic lane_regs_lop_change_o,
    output logic lane_regs_ais_change_o,
    output logic init_busy_o
);

  // With an odd number of words the whole word is the bank
  function automatic logic [AW-1:0] rec_addr(logic [WORD_IW-1:0] word, lpi_tslot_t tslot);
    logic [AW-1:0] pair;
    pair = AW'(word >> 1);
    if (BANKS == 2) begin
      return AW'({(pair << 5) - (pair << 2) + AW'(tslot), word[0]});
    end
    return AW'({tslot, word});
  endfunction

  // ===========================================================================
  // Stage 2: tributary column
  // ===========================================================================

  typedef struct packed {
    logic                    valid;
    fzo_word_idx_t           word;
    fzo_byte_t               data;
    lpi_mode_e               mode;
    logic [1:0]              phase;
    logic                    im;
    logic                    lom;
    logic                    ho_fail;
    logic                    vt_trib;
    logic                    vbyte;
    lpi_grp_e                grp;
    lpi_tslot_t              tslot;
    logic [FRAME_BYTE_W-1:0] frame_byte;
    logic                    tu3_ptr;
    logic [1:0]              tu3_idx;
    logic                    tu3_pos;
    lpi_off_t                tu3_at;
  } col_t;

  lpi_pos_t                    b2;
  logic     [             7:0] col_entry;
  logic                        col_valid;
  logic     [             2:0] grp_idx;
  logic     [             3:0] grp_col;
  lpi_grp_e                    grp;
  logic     [             1:0] member;
  logic     [    VT_COL_W-1:0] own_col;
  logic     [FRAME_BYTE_W-1:0] row_base;
  col_t                        c2;
  col_t                        c3_q;

  assign b2 = pos_lane_byte_q2_i;

  assign col_entry = (b2.act.mode == MODE_VT) ? VT_COL_MAP[b2.col] : TUG2_COL_MAP[b2.col];
  assign col_valid = b2.spe && (b2.act.mode == MODE_VT || b2.act.mode == MODE_TUG2)
                   && !col_entry[7] && (b2.col < SPE_COL_W'(SPE_COL_NUM));
  assign grp_idx = col_valid ? col_entry[6:4] : '0;
  assign grp_col = col_entry[3:0];
  assign grp = b2.act.grp[grp_idx];

  always_comb begin
    unique case (grp)
      GRP_VT2: begin
        member  = VT2_MAP[grp_col][3:2];
        own_col = VT_COL_W'(VT2_MAP[grp_col][1:0]);
      end
      GRP_VT6: begin
        member  = '0;
        own_col = grp_col;
      end
      default: begin
        member  = grp_col[1:0];
        own_col = VT_COL_W'(grp_col[3:2]);
      end
    endcase
  end

  always_comb begin
    unique case (grp)
      GRP_VT2: row_base = FRAME_BYTE_W'({b2.row, 2'b00});
      GRP_VT6: row_base = FRAME_BYTE_W'({b2.row, 3'b000}) + FRAME_BYTE_W'({b2.row, 2'b00});
      default: row_base = FRAME_BYTE_W'({b2.row, 1'b0}) + FRAME_BYTE_W'(b2.row);
    endcase
  end

  always_comb begin
    c2            = '0;
    c2.valid      = b2.valid;
    c2.word       = b2.word;
    c2.data       = b2.data;
    c2.mode       = b2.act.mode;
    c2.phase      = b2.phase;
    c2.im         = b2.im;
    c2.lom        = b2.lom;
    c2.ho_fail    = b2.ho_fail;
    c2.grp        = grp;
    c2.vt_trib    = col_valid && (grp != GRP_UNUSED);
    c2.vbyte      = c2.vt_trib && (b2.row == '0) && (own_col == '0);
    c2.tslot      = {grp_idx, member};
    c2.frame_byte = row_base + FRAME_BYTE_W'(own_col) - FRAME_BYTE_W'(1);
    if (b2.spe && b2.act.mode == MODE_TU3) begin
      c2.tslot   = '0;
      c2.tu3_ptr = (b2.col == SPE_COL_W'(1)) && (b2.row <= SPE_ROW_W'(2));
      c2.tu3_idx = b2.row[1:0];
      c2.tu3_pos = b2.col >= SPE_COL_W'(2);
      c2.tu3_at  = TU3_ROW_BASE[b2.row] + OFF_W'(b2.col) - OFF_W'(2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_q <= '0;
    end else begin
      c3_q <= c2;
    end
  end

  // ===========================================================================
  // Stage 3: memory reads
  // ===========================================================================

  logic [VT_POS_W-1:0] frame_base;
  logic [VT_POS_W-1:0] vt_at;
  logic [      AW-1:0] addr_q3;
  logic [      AW-1:0] addr_mem_q3;
  logic [      AW-1:0] addr_v1_q3;
  logic [      AW-1:0] addr_frame_q3;
  logic [      AW-1:0] addr_next;
  logic                v1_write;
  logic                v2_event;
  logic                rd_event_next;
  logic                rd_event_q3;
  logic                bank_repeat_q3;
  logic                rd_valid;
  logic                rd_ready;
  logic                rd_fire;
  logic                pend_q3;

  logic [         1:0] frame_num;

  assign frame_num = c3_q.phase + 2'd3;

  always_comb begin
    unique case (frame_num)
      2'd1:    frame_base = VT_POS_W'(grp_bytes(c3_q.grp));
      2'd2:    frame_base = VT_POS_W'({grp_bytes(c3_q.grp), 1'b0});
      2'd3:    frame_base = VT_POS_W'({grp_bytes(c3_q.grp), 1'b0}) + VT_POS_W'(grp_bytes(c3_q.grp));
      default: frame_base = '0;
    endcase
  end

  assign vt_at = frame_base + VT_POS_W'(c3_q.frame_byte);
  assign v1_write = c3_q.valid && c3_q.vbyte && (c3_q.phase == 2'd0);
  assign v2_event = c3_q.valid && c3_q.vbyte && (c3_q.phase == 2'd1);

  // Each memory gets its own copy of the registered record address, loaded
  // only for the bytes that use it. Unloaded, one register drives the lane
  // memory's in-flight compare, its bank muxes and every RAM tile, which
  // misses the clock before placement. The different enables also keep
  // synthesis from merging the copies.
  assign addr_next = rec_addr(WORD_IW'(c2.word), c2.tslot);
  assign rd_event_next = c2.valid && ((c2.vbyte && c2.phase == 2'd1)
                                      || (c2.tu3_ptr && c2.tu3_idx == 2'd1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q3       <= '0;
      addr_mem_q3   <= '0;
      addr_v1_q3    <= '0;
      addr_frame_q3 <= '0;
    end else begin
      addr_q3 <= addr_next;
      if (rd_event_next) addr_mem_q3 <= addr_next;
      if (c2.vbyte) addr_v1_q3 <= addr_next;
      if (c2.vt_trib) addr_frame_q3 <= addr_next;
    end
  end

  // Reads change banks on a well-formed stream. A word index that jumps
  // (framer realignment) could repeat a bank, so such a pointer is skipped.
  // The bank of a record follows from its word, so the repeat is known a
  // stage early and the read request carries no address logic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_event_q3    <= 1'b0;
      bank_repeat_q3 <= 1'b0;
    end else begin
      rd_event_q3    <= rd_event_next;
      bank_repeat_q3 <= rd_fire && (addr_q3[BANK_W-1:0] == addr_next[BANK_W-1:0]);
    end
  end

  assign rd_valid = rd_event_q3 && !bank_repeat_q3;
  assign rd_fire  = rd_valid && rd_ready;

  // Pending clears, one bit per tributary
  logic       [TRIB_PER_STS-1:0] pend_q           [WORD_NUM];
  logic                          pend_clear;
  logic       [     WORD_IW-1:0] pend_clear_word;
  lpi_tslot_t                    pend_clear_tslot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WORD_NUM; i++) begin
        pend_q[i] <= '1;
      end
    end else begin
      if (pend_clear) pend_q[pend_clear_word][pend_clear_tslot] <= 1'b0;
      if (pos_lane_change_q2_i) begin
        pend_q[WORD_IW'(b2.word)] <= pend_q[WORD_IW'(b2.word)] | pos_lane_pend_mask_q2_i;
      end
    end
  end

  assign pend_q3 = pend_q[WORD_IW'(c3_q.word)][c3_q.tslot];

  // TU-3 pointer byte and pointer frames, one entry per slot
  fzo_byte_t  tu3_h1_q  [WORD_NUM];
  lpi_frame_t tu3_cur_q [WORD_NUM];
  lpi_frame_t tu3_next_q[WORD_NUM];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WORD_NUM; i++) begin
        tu3_h1_q[i] <= '0;
      end
    end else if (c3_q.valid && c3_q.tu3_ptr && c3_q.tu3_idx == 2'd0) begin
      tu3_h1_q[WORD_IW'(c3_q.word)] <= c3_q.data;
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  lpi_rec_t          rec_q4;
  logic              host_ack;
  lpi_rec_t          host_rec;
  logic              wb_valid;
  logic     [AW-1:0] wb_addr;
  lpi_rec_t          wb_data;
  // No scrub runs, so no writeback is ever dropped, and read data is used
  // at a fixed stage.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              wb_drop;
  logic     [AW-1:0] wb_drop_addr;
  logic              rd_data_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  fzo_lane_mem #(
      .DEPTH     (DEPTH),
      .WIDTH     (REC_W),
      .INFLIGHT  (4),
      .INIT_VALUE(REC_RESET),
      .BANKS     (BANKS)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (rd_valid),
      .rd_rmw_i      (1'b1),
      .rd_scrub_i    (1'b0),
      .rd_addr_i     (addr_mem_q3),
      .rd_ready_o    (rd_ready),
      .rd_valid_o    (rd_data_valid),
      .rd_data_o     (rec_q4),
      .wb_valid_i    (wb_valid),
      .wb_addr_i     (wb_addr),
      .wb_data_i     (wb_data),
      .wb_drop_o     (wb_drop),
      .wb_drop_addr_o(wb_drop_addr),
      .host_req_i    (host_lane_req_i),
      .host_write_i  (1'b0),
      .host_addr_i   (rec_addr(host_lane_word_i, host_lane_tslot_i)),
      .host_wdata_i  ('0),
      .host_ack_o    (host_ack),
      .host_rdata_o  (host_rec),
      .init_busy_o   (init_busy_o)
  );

  assign lane_host_ack_o  = host_ack;
  assign lane_host_rec_o  = host_rec;
  assign lane_host_pend_o = pend_q[host_lane_word_i][host_lane_tslot_i];

  // V1 bytes wait here for their V2, one frame later
  logic [BYTE_W:0] v1_q4;

  fzo_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BYTE_W + 1)
  ) u_v1 (
      .clk      (clk),
      .rd_en_i  (v2_event),
      .rd_addr_i(addr_v1_q3),
      .rd_data_o(v1_q4),
      .wr_en_i  (v1_write),
      .wr_addr_i(addr_v1_q3),
      .wr_data_i({c3_q.im, c3_q.data})
  );

  // Pointer frame of every VT tributary, read on each of its bytes
  lpi_vt_frame_t          vt_frame_q4;
  logic                   vt_write;
  logic          [AW-1:0] vt_write_addr;
  lpi_vt_frame_t          vt_write_data;

  fzo_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(VT_FRAME_W)
  ) u_frame (
      .clk      (clk),
      .rd_en_i  (c3_q.valid && c3_q.vt_trib),
      .rd_addr_i(addr_frame_q3),
      .rd_data_o(vt_frame_q4),
      .wr_en_i  (vt_write),
      .wr_addr_i(vt_write_addr),
      .wr_data_i(vt_write_data)
  );

  // ===========================================================================
  // Stage 4: pointer indication and marks
  // ===========================================================================

  typedef struct packed {
    col_t                col;
    logic [AW-1:0]       addr;
    logic [VT_POS_W-1:0] vt_at;
    logic                fired;
    logic                pend;
    fzo_byte_t           h1;
    lpi_frame_t          tu3_cur;
    lpi_frame_t          tu3_next;
  } q4_t;

  q4_t s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_q <= '0;
    end else begin
      s4_q <= '{
          col: c3_q,
          addr: addr_q3,
          vt_at: vt_at,
          fired: rd_fire,
          pend: pend_q3,
          h1: tu3_h1_q[WORD_IW'(c3_q.word)],
          tu3_cur: tu3_cur_q[WORD_IW'(c3_q.word)],
          tu3_next: tu3_next_q[WORD_IW'(c3_q.word)]
      };
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  col_t         c4;
  /* verilator lint_on UNUSEDSIGNAL */
  lpi_off_t     off_max;
  logic         interpret;
  fzo_ptr_ind_e ind;
  lpi_off_t     rx_off;
  lpi_off_t     off_inc;
  lpi_off_t     off_dec;

  assign c4 = s4_q.col;
  assign off_max = (c4.mode == MODE_TU3) ? OFF_W'(TU3_OFF_MAX) : grp_off_max(c4.grp);
  assign interpret = s4_q.fired && !s4_q.pend
                   && ((c4.mode == MODE_TU3) || (v1_q4[BYTE_W] && c4.im));

  // A tributary has no role restart and no concatenation
  // verilator lint_off UNUSEDSIGNAL
  lpi_rec_t class_rec;
  logic     class_head_valid;
  logic     class_conc;
  // verilator lint_on UNUSEDSIGNAL

  fzo_ptr_class #(
      .OFF_W(OFF_W),
      .rec_t(lpi_rec_t)
  ) u_class (
      .rec_i       (rec_q4),
      .member_i    (1'b0),
      .ptr1_i      ((c4.mode == MODE_TU3) ? s4_q.h1 : v1_q4[BYTE_W-1:0]),
      .ptr2_i      (c4.data),
      .off_max_i   (off_max),
      .ss_i        ((c4.mode == MODE_TU3) ? TU3_SS : grp_ss(c4.grp)),
      .ss_check_i  (ss_check_i),
      .vote_i      (vote_i),
      .rec_o       (class_rec),
      .ind_o       (ind),
      .rx_off_o    (rx_off),
      .head_valid_o(class_head_valid),
      .conc_o      (class_conc),
      .off_inc_o   (off_inc),
      .off_dec_o   (off_dec)
  );

  // Pointer frame that holds this byte
  lpi_frame_t frame;
  lpi_off_t   off_before;
  lpi_off_t   vt_n;
  lpi_off_t   vt_at4;
  lpi_mark_t  mark4;

  always_comb begin
    if (s4_q.pend) frame = FRAME_RESET;
    else if (c4.mode != MODE_TU3) frame = vt_to_frame(vt_frame_q4);
    else if (c4.tu3_ptr && c4.tu3_idx == 2'd2) frame = s4_q.tu3_next;
    else frame = s4_q.tu3_cur;
  end

  assign vt_n   = OFF_W'(grp_bytes(c4.grp));
  assign vt_at4 = OFF_W'(s4_q.vt_at);

  always_comb begin
    if (frame.inc) off_before = (frame.off == '0) ? off_max : frame.off - 1'b1;
    else if (frame.dec) off_before = (frame.off >= off_max) ? '0 : frame.off + 1'b1;
    else off_before = frame.off;
  end

  always_comb begin
    mark4          = '0;
    mark4.drive    = c4.valid && (c4.mode != MODE_NONE);
    mark4.mf_phase = c4.phase;
    mark4.mf_valid = !c4.lom;
    if (c4.vt_trib || c4.tu3_ptr || c4.tu3_pos) begin
      mark4.trib = TRIB_W'({c4.word, LANE_W'(LANE)}) * TRIB_W'(TRIB_PER_STS) + TRIB_W'(c4.tslot);
      mark4.own_path = c4.mode == MODE_TU3;
      mark4.lo_type = (c4.mode == MODE_TU3) ? TRIB_TU3 : grp_type(c4.grp);
      if (s4_q.pend) begin
        mark4.lo_ptr_state = PTR_LOP;
        mark4.lo_srv_fail  = 1'b1;
      end else if (c4.vt_trib && c4.lom) begin
        mark4.lo_ptr_state = PTR_AIS;
        mark4.lo_srv_fail  = 1'b1;
      end else begin
        mark4.lo_ptr_state = frame.state;
        mark4.lo_srv_fail  = frame.fail || is_loss(frame.state) || c4.ho_fail;
      end
    end

    if (c4.vbyte) begin
      mark4.vbyte     = 1'b1;
      mark4.vbyte_idx = c4.phase;
      if (c4.phase == 2'd2) begin
        mark4.vt_spe   = frame.dec;
        mark4.lo_start = frame.dec && (frame.off == vt_n - 1'b1);
        mark4.lo_inc   = frame.inc;
        mark4.lo_dec   = frame.dec;
        mark4.lo_ndf   = frame.ndf;
      end
    end else if (c4.vt_trib) begin
      if (vt_at4 < vt_n) begin
        mark4.vt_spe   = 1'b1;
        mark4.lo_start = vt_at4 == off_before;
      end else begin
        mark4.vt_spe   = !(frame.inc && vt_at4 == vt_n);
        mark4.lo_start = mark4.vt_spe && (vt_at4 == frame.off);
      end
    end else if (c4.tu3_ptr && c4.tu3_idx == 2'd2) begin
      mark4.vbyte     = 1'b1;
      mark4.vbyte_idx = 2'd2;
      mark4.vt_spe    = frame.dec;
      mark4.lo_start  = frame.dec && (frame.off == OFF_W'(TU3_OFF_MAX));
      mark4.lo_inc    = frame.inc;
      mark4.lo_dec    = frame.dec;
      mark4.lo_ndf    = frame.ndf;
    end else if (c4.tu3_pos) begin
      mark4.vt_spe   = !(frame.inc && c4.tu3_at == '0);
      mark4.lo_start = mark4.vt_spe && (c4.tu3_at == frame.off);
    end
  end

  // ===========================================================================
  // Stage 5: decision and writeback
  // ===========================================================================

  typedef struct packed {
    logic          valid;
    logic          vt;
    fzo_word_idx_t word;
    lpi_tslot_t    tslot;
    logic          h3;
    logic [AW-1:0] addr;
    logic          fired;
    logic          pend;
    logic          interpret;
    lpi_rec_t      rec;
    fzo_ptr_ind_e  ind;
    lpi_off_t      rx_off;
    lpi_off_t      off_inc;
    lpi_off_t      off_dec;
    lpi_mark_t     mark;
    logic          tu3_data;
    lpi_off_t      tu3_at;
    lpi_off_t      tu3_off;
  } q5_t;

  /* verilator lint_off UNUSEDSIGNAL */
  q5_t s5_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_q <= '0;
    end else begin
      s5_q <= '{
          valid: c4.valid,
          vt: c4.mode != MODE_TU3,
          word: c4.word,
          tslot: c4.tslot,
          h3: c4.valid && c4.tu3_ptr && (c4.tu3_idx == 2'd2),
          addr: s4_q.addr,
          fired: s4_q.fired,
          pend: s4_q.pend,
          interpret: interpret,
          rec: rec_q4,
          ind: ind,
          rx_off: rx_off,
          off_inc: off_inc,
          off_dec: off_dec,
          mark: mark4,
          tu3_data: (c4.tu3_ptr || c4.tu3_pos) && mark4.vt_spe,
          tu3_at: c4.tu3_ptr ? OFF_W'(TU3_OFF_MAX) : c4.tu3_at,
          tu3_off: frame.off
      };
    end
  end

  lpi_rec_t   fsm_rec;
  logic       fsm_inc;
  logic       fsm_dec;
  logic       fsm_ndf;
  logic       fsm_fail;
  lpi_rec_t   rec_new;
  lpi_frame_t frame_new;

  fzo_ptr_fsm #(
      .OFF_W(OFF_W),
      .rec_t(lpi_rec_t)
  ) u_fsm (
      .rec_i       (s5_q.rec),
      .ind_i       (s5_q.ind),
      .rx_off_i    (s5_q.rx_off),
      .head_valid_i(1'b0),
      .conc_i      (1'b0),
      .off_inc_i   (s5_q.off_inc),
      .off_dec_i   (s5_q.off_dec),
      .sdh_i       (sdh_i),
      .rec_o       (fsm_rec),
      .inc_o       (fsm_inc),
      .dec_o       (fsm_dec),
      .ndf_o       (fsm_ndf),
      .fail_o      (fsm_fail)
  );

  always_comb begin
    if (s5_q.pend) begin
      rec_new   = REC_RESET;
      frame_new = FRAME_RESET;
    end else if (s5_q.interpret) begin
      rec_new = fsm_rec;
      if (fsm_inc) rec_new.inc_num = s5_q.rec.inc_num + 1'b1;
      if (fsm_dec) rec_new.dec_num = s5_q.rec.dec_num + 1'b1;
      frame_new = '{
          state: fsm_rec.state,
          fail: fsm_fail,
          ndf: fsm_ndf,
          dec: fsm_dec,
          inc: fsm_inc,
          off: fsm_rec.off
      };
    end else begin
      rec_new = s5_q.rec;
      frame_new = '{
          state: s5_q.rec.state,
          fail: s5_q.rec.state != PTR_NORM,
          ndf: 1'b0,
          dec: 1'b0,
          inc: 1'b0,
          off: s5_q.rec.off
      };
    end
  end

  assign wb_valid         = s5_q.fired;
  assign wb_addr          = s5_q.addr;
  assign wb_data          = rec_new;
  assign vt_write         = s5_q.fired && s5_q.vt;
  assign vt_write_addr    = s5_q.addr;
  assign vt_write_data    = frame_to_vt(frame_new);
  assign pend_clear       = s5_q.fired && s5_q.pend;
  assign pend_clear_word  = WORD_IW'(s5_q.word);
  assign pend_clear_tslot = s5_q.tslot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WORD_NUM; i++) begin
        tu3_cur_q[i]  <= FRAME_RESET;
        tu3_next_q[i] <= FRAME_RESET;
      end
    end else begin
      if (s5_q.fired && !s5_q.vt) tu3_next_q[WORD_IW'(s5_q.word)] <= frame_new;
      if (s5_q.h3) tu3_cur_q[WORD_IW'(s5_q.word)] <= tu3_next_q[WORD_IW'(s5_q.word)];
    end
  end

  assign lane_regs_lop_change_o = s5_q.fired
                                && ((s5_q.rec.state == PTR_LOP) != (rec_new.state == PTR_LOP));
  assign lane_regs_ais_change_o = s5_q.fired
                                && ((s5_q.rec.state == PTR_AIS) != (rec_new.state == PTR_AIS));

  // ===========================================================================
  // Stage 6
  // ===========================================================================

  // VC-3 POH of a TU-3
  lpi_off_t  poh_dist;
  lpi_mark_t mark5;

  // The data byte in H3 of a decrement frame sits one position ahead of
  // position 0, so it is taken as position 764.
  always_comb begin
    poh_dist = s5_q.tu3_at - s5_q.tu3_off;
    if (s5_q.tu3_at < s5_q.tu3_off) poh_dist = poh_dist + OFF_W'(TU3_OFF_MAX + 1);
  end

  always_comb begin
    mark5 = s5_q.mark;
    for (int r = 0; r < SPE_ROW_NUM; r++) begin
      if (s5_q.tu3_data && poh_dist == POH_DIST[r]) begin
        mark5.lopoh   = 1'b1;
        mark5.poh_row = SPE_ROW_W'(r);
      end
    end
  end

  lpi_mark_t mark_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q6 <= '0;
    end else begin
      mark_q6 <= mark5;
    end
  end

  assign lane_top_mark_q6_o = mark_q6;

endmodule
