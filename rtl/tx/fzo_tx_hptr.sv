// =============================================================================
// fzo_tx_hptr.sv : high-order pointer generator
// =============================================================================

module fzo_tx_hptr
  import fzo_pkg::*;
  import fzo_tx_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input fzo_clr_t                hpi_clr_i,
    input logic     [PATH_MAX-1:0] force_ais_i,
    input logic     [PATH_MAX-1:0] force_uneq_i,

    input  fzo_tx_word_t lpi_hptr_word_i,
    output fzo_tx_word_t hptr_hpoh_word_o,

    output fzo_tx_pj_t       [LANE_NUM-1:0] pj_o,
    output fzo_tx_mark_err_t [LANE_NUM-1:0] mark_err_o,
    output fzo_tx_slot_t     [ STS_MAX-1:0] slot_o
);

  localparam int unsigned WORDS = words_per_col(STS_NUM);
  localparam int unsigned GROUPS = STS_NUM / 3;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // ===========================================================================
  // Stage 1 input
  // ===========================================================================

  fzo_tx_word_t word_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q1 <= '0;
    end else begin
      word_q1 <= lpi_hptr_word_i;
    end
  end

  // ===========================================================================
  // Forced modes, sampled at the frame start word
  // ===========================================================================

  logic [PATH_MAX-1:0] force_ais_q;
  logic [PATH_MAX-1:0] force_uneq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_ais_q  <= '0;
      force_uneq_q <= '0;
    end else if (word_q1.valid && word_q1.fs) begin
      force_ais_q  <= force_ais_i;
      force_uneq_q <= force_uneq_i;
    end
  end

  // ===========================================================================
  // Structure changes, counted in the frame after their clear
  // ===========================================================================

  logic [GROUPS-1:0] clr_pend_q;
  logic [GROUPS-1:0] clr_active_q;
  logic [GROUPS-1:0] clr_new;
  logic              clr_turn;

  always_comb begin
    clr_new = '0;
    if (hpi_clr_i.valid && (hpi_clr_i.kind == CLR_STS3) && (32'(hpi_clr_i.slot) < GROUPS)) begin
      clr_new[hpi_clr_i.slot[GROUP_W-1:0]] = 1'b1;
    end
  end

  // All clears of a frame leave the interpreter before its row-3 payload
  // The group field only qualifies tributary clears
  logic unused_clr_group;
  assign unused_clr_group = ^hpi_clr_i.group;

  assign clr_turn = word_q1.valid && (word_q1.row == fzo_row_t'(PTR_ROW)) &&
      (word_q1.col == fzo_col_t'(PAYLOAD_COL)) && (word_q1.word_idx == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_pend_q   <= '0;
      clr_active_q <= '0;
    end else if (clr_turn) begin
      clr_pend_q   <= '0;
      clr_active_q <= clr_pend_q | clr_new;
    end else begin
      clr_pend_q <= clr_pend_q | clr_new;
    end
  end

  // ===========================================================================
  // Frame mode per slot and byte substitution
  // ===========================================================================

  // The files are sized for the largest build so that every word index
  // addresses them directly. Entries past STS_NUM/4 are never written.
  fzo_tx_slot_t                    slot_q     [LANE_NUM][WORD_MAX];
  fzo_tx_word_t                    word_d;
  logic             [LANE_NUM-1:0] slot_write;
  fzo_tx_slot_t     [LANE_NUM-1:0] slot_new;
  fzo_tx_pj_t       [LANE_NUM-1:0] pj_d;
  fzo_tx_mark_err_t [LANE_NUM-1:0] mark_err_d;

  always_comb begin
    word_d     = word_q1;
    slot_write = '0;
    slot_new   = '0;
    pj_d       = '0;
    mark_err_d = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      automatic fzo_slot_t slot = fzo_slot_t'(LANE_NUM * word_q1.word_idx + l);
      automatic logic [4:0] byte_lsb = 5'((LANE_NUM - 1 - l) * BYTE_W);
      automatic logic head = !word_q1.mark[l].conc_member;
      automatic logic is_h1 = word_q1.mark[l].hptr && (word_q1.mark[l].hptr_idx == 2'd0);
      automatic logic is_h2 = word_q1.mark[l].hptr && (word_q1.mark[l].hptr_idx == 2'd1);
      automatic logic is_h3 = word_q1.mark[l].hptr && (word_q1.mark[l].hptr_idx == 2'd2);
      automatic logic payload = (word_q1.col >= fzo_col_t'(PAYLOAD_COL));
      automatic logic path_byte = is_h1 || is_h2 || is_h3 || payload;
      automatic logic force_ais = force_ais_q[word_q1.mark[l].path];
      automatic logic force_uneq = force_uneq_q[word_q1.mark[l].path];
      automatic logic restruct = clr_active_q[slot[GROUP_W-1:0]];
      automatic logic src_ok = !word_q1.mark[l].ho_srv_fail && !restruct;
      automatic logic mismatch;
      automatic logic fixed_stuff;
      automatic fzo_tx_slot_t cur;

      cur = slot_q[l][word_q1.word_idx];

      // Mode decision at H1
      if (is_h1) begin
        if (cur.mismatch) begin
          mark_err_d[l].valid = word_q1.valid;
          mark_err_d[l].slot  = slot;
        end
        cur.src_ok   = src_ok;
        cur.mismatch = 1'b0;
        if (force_ais) begin
          cur.mode = MODE_AIS;
        end else if (force_uneq) begin
          cur.mode = src_ok ? MODE_UNEQ_SRC : MODE_UNEQ_OWN;
        end else if (!src_ok) begin
          cur.mode = MODE_AIS;
        end else begin
          cur.mode = MODE_PASS;
        end

        // A far end in NORM on the own pointer can read the source offset as a
        // justification, so it is first taken to AIS by three AIS-P frames.
        if (cur.mode == MODE_UNEQ_OWN) begin
          cur.bridge = 2'(BRIDGE_FRAMES);
        end else if (cur.bridge != '0) begin
          cur.mode   = MODE_AIS;
          cur.bridge = cur.bridge - 2'd1;
        end
      end

      // Add marks against the interpreted pointer
      mismatch = cur.src_ok && !word_q1.mark[l].ho_srv_fail &&
          ((word_q1.tx[l].add_spe != word_q1.mark[l].spe) || (word_q1.tx[l].add_j1 != word_q1.mark[l].hoj1));
      if (mismatch) begin
        cur.mismatch = 1'b1;
      end

      slot_new[l] = cur;
      slot_write[l] = word_q1.valid && (is_h1 || mismatch);

      // Justification counts at the head's H3
      pj_d[l].valid = word_q1.valid && is_h3 && (word_q1.mark[l].ptr_inc || word_q1.mark[l].ptr_dec);
      pj_d[l].word = word_q1.word_idx;
      pj_d[l].add_inc = word_q1.mark[l].ptr_inc;
      pj_d[l].add_dec = word_q1.mark[l].ptr_dec;
      pj_d[l].gen_inc = word_q1.mark[l].ptr_inc && ((cur.mode == MODE_PASS) || (cur.mode == MODE_UNEQ_SRC));
      pj_d[l].gen_dec = word_q1.mark[l].ptr_dec && ((cur.mode == MODE_PASS) || (cur.mode == MODE_UNEQ_SRC));

      fixed_stuff = (word_q1.mark[l].conc == CONC_1) ?
          ((word_q1.col == fzo_col_t'(STUFF_COL_A)) || (word_q1.col == fzo_col_t'(STUFF_COL_B))) :
          (!head && (word_q1.mark[l].conc != CONC_3C) && (32'(slot) < GROUPS) &&
           (word_q1.col == fzo_col_t'(PAYLOAD_COL)));

      // Substitution
      if (word_q1.valid && path_byte) begin
        unique case (cur.mode)
          MODE_AIS: begin
            word_d.data[byte_lsb+:BYTE_W] = ALL_ONES;
            word_d.tx[l].ho_ais           = 1'b1;
          end

          MODE_UNEQ_SRC: begin
            word_d.tx[l].ho_uneq = 1'b1;
          end

          MODE_UNEQ_OWN: begin
            word_d.tx[l].ho_uneq = 1'b1;
            word_d.mark[l].spe = payload;
            word_d.mark[l].hoj1 = payload && head && (word_q1.row == '0) &&
                (word_q1.col == fzo_col_t'(PAYLOAD_COL));
            word_d.mark[l].hopoh = payload && head && (word_q1.col == fzo_col_t'(PAYLOAD_COL));
            word_d.mark[l].poh_row = word_d.mark[l].hopoh ? 4'(word_q1.row) : '0;
            word_d.mark[l].fstuff = payload && fixed_stuff;
            word_d.mark[l].h3_data = 1'b0;
            word_d.mark[l].pj_stuff = 1'b0;
            word_d.mark[l].ptr_inc = 1'b0;
            word_d.mark[l].ptr_dec = 1'b0;
            word_d.mark[l].ptr_ndf = 1'b0;
            word_d.mark[l].mf_phase = '0;
            word_d.mark[l].mf_valid = 1'b0;
            word_d.mark[l].vbyte = 1'b0;
            word_d.mark[l].vbyte_idx = '0;
            word_d.mark[l].vt_spe = 1'b0;
            word_d.mark[l].lo_start = 1'b0;
            word_d.mark[l].lopoh = 1'b0;
            word_d.mark[l].trib = '0;
            word_d.mark[l].lo_inc = 1'b0;
            word_d.mark[l].lo_dec = 1'b0;
            word_d.mark[l].lo_ndf = 1'b0;
            if (is_h1) begin
              word_d.data[byte_lsb+:BYTE_W] = head ? OWN_H1 : CONC_H1;
            end else if (is_h2) begin
              word_d.data[byte_lsb+:BYTE_W] = head ? OWN_H2 : CONC_H2;
            end else if (is_h3) begin
              word_d.data[byte_lsb+:BYTE_W] = OWN_H3;
            end
          end

          default: begin
            if (payload && word_q1.mark[l].ho_srv_fail) begin
              word_d.data[byte_lsb+:BYTE_W] = ALL_ONES;
              word_d.tx[l].ho_ais           = 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANE_NUM; l++) begin
        for (int w = 0; w < WORD_MAX; w++) begin
          slot_q[l][w] <= '{mode: MODE_AIS, src_ok: 1'b0, mismatch: 1'b0, bridge: '0};
        end
      end
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (slot_write[l]) begin
          slot_q[l][word_q1.word_idx] <= slot_new[l];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2 output
  // ===========================================================================

  fzo_tx_word_t                    word_q2;
  fzo_tx_pj_t       [LANE_NUM-1:0] pj_q2;
  fzo_tx_mark_err_t [LANE_NUM-1:0] mark_err_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q2     <= '0;
      pj_q2       <= '0;
      mark_err_q2 <= '0;
    end else begin
      word_q2     <= word_d;
      pj_q2       <= pj_d;
      mark_err_q2 <= mark_err_d;
    end
  end

  assign hptr_hpoh_word_o = word_q2;
  assign pj_o             = pj_q2;
  assign mark_err_o       = mark_err_q2;

  always_comb begin
    slot_o = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      for (int w = 0; w < WORDS; w++) begin
        slot_o[LANE_NUM*w+l] = slot_q[l][w];
      end
    end
  end

endmodule
