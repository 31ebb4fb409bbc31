// =============================================================================
// fzo_tx_hptr_chk.sv : sent AU/STS pointer sequence assertions
// =============================================================================

module fzo_tx_hptr_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input fzo_pkg::fzo_tx_word_t                           in_word,
    input fzo_pkg::fzo_tx_word_t                           out_word,
    input fzo_tx_pkg::fzo_tx_slot_t [fzo_pkg::STS_MAX-1:0] slot
);

  import fzo_pkg::*;
  import fzo_tx_pkg::*;
  import fzo_ptr_seq_pkg::*;

  localparam logic [9:0] OFF_MAX = 10'd782;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Source and sent pointer of every slot
  // ===========================================================================

  // The source tracker follows the add-side words as the formal proof assumes
  // them. A slot whose source breaks the rules in a frame is not judged in
  // that frame, because the generator passes the source word as it came.
  seq_t                        src_seq_q      [STS_NUM];
  seq_kind_e                   src_kind_q     [STS_NUM];
  logic         [         7:0] src_h1_q       [STS_NUM];
  logic         [         7:0] src_h3_q       [STS_NUM];
  logic         [         7:0] src_stuff_q    [STS_NUM];
  logic                        src_fail_q     [STS_NUM];
  logic                        src_ais_dirty_q[STS_NUM];
  seq_t                        out_seq_q      [STS_NUM];
  logic         [         7:0] out_h1_q       [STS_NUM];
  logic         [         7:0] out_h2_q       [STS_NUM];
  logic         [         7:0] out_h3_q       [STS_NUM];
  fzo_tx_mode_e                mode_q         [STS_NUM];
  fzo_tx_mode_e                mode_prev_q    [STS_NUM];

  logic         [LANE_NUM-1:0] judge;
  logic         [LANE_NUM-1:0] ptr_ok;
  logic         [LANE_NUM-1:0] ais_ok;
  logic         [LANE_NUM-1:0] inc_ok;
  logic         [LANE_NUM-1:0] dec_ok;
  logic         [LANE_NUM-1:0] own_ok;
  seq_kind_e    [LANE_NUM-1:0] out_kind;
  logic         [LANE_NUM-1:0] own_entry;

  function automatic int unsigned slot_of(fzo_word_idx_t word_idx, int unsigned lane);
    return LANE_NUM * 32'(word_idx) + lane;
  endfunction

  function automatic logic [7:0] byte_of(fzo_data_t data, int unsigned lane);
    return data[(LANE_NUM-1-lane)*BYTE_W+:BYTE_W];
  endfunction

  function automatic logic stuff_byte(fzo_tx_word_t word);
    return word.valid && (word.row == fzo_row_t'(PTR_ROW)) && (word.col == fzo_col_t'(PAYLOAD_COL));
  endfunction

  // ===========================================================================
  // Judgement at the sent byte after H3
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      automatic int unsigned        s = slot_of(out_word.word_idx, l);
      automatic logic        [15:0] word;
      automatic logic        [ 7:0] stuff;
      automatic logic               head = !out_word.mark[l].conc_member;
      judge[l]     = stuff_byte(out_word) && (s < STS_NUM);
      ptr_ok[l]    = 1'b1;
      ais_ok[l]    = 1'b1;
      inc_ok[l]    = 1'b1;
      dec_ok[l]    = 1'b1;
      own_ok[l]    = 1'b1;
      out_kind[l]  = SEQ_FREE;
      own_entry[l] = 1'b0;
      if (judge[l]) begin
        word = {out_h1_q[s], out_h2_q[s]};
        stuff = (src_fail_q[s] && mode_q[s] == MODE_PASS) ? 8'hFF : src_stuff_q[s];
        own_entry[l] = (mode_q[s] == MODE_UNEQ_OWN) && (mode_prev_q[s] != MODE_UNEQ_OWN);
        out_kind[l] = own_entry[l] ? SEQ_FREE : seq_kind(out_seq_q[s], word, OFF_MAX);
        ptr_ok[l] = (out_kind[l] != SEQ_BAD) || (src_kind_q[s] == SEQ_BAD);
        ais_ok[l] = (out_kind[l] != SEQ_AIS) || src_ais_dirty_q[s] ||
            (out_h3_q[s] == 8'hFF && byte_of(out_word.data, l) == 8'hFF);
        inc_ok[l] = (out_kind[l] != SEQ_INC) ||
            (out_h3_q[s] == src_h3_q[s] && byte_of(out_word.data, l) == stuff);
        dec_ok[l] = (out_kind[l] != SEQ_DEC) || (out_h3_q[s] == src_h3_q[s]);
        own_ok[l] = (mode_q[s] != MODE_UNEQ_OWN) || (out_h3_q[s] == OWN_H3 &&
            word == (head ? {OWN_H1, OWN_H2} : {CONC_H1, CONC_H2}));
      end
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STS_NUM; s++) begin
        src_seq_q[s]       <= SEQ_RESET;
        src_kind_q[s]      <= SEQ_FREE;
        src_h1_q[s]        <= '0;
        src_h3_q[s]        <= '0;
        src_stuff_q[s]     <= '0;
        src_fail_q[s]      <= 1'b0;
        src_ais_dirty_q[s] <= 1'b0;
        out_seq_q[s]       <= SEQ_RESET;
        out_h1_q[s]        <= '0;
        out_h2_q[s]        <= '0;
        out_h3_q[s]        <= '0;
        mode_q[s]          <= MODE_AIS;
        mode_prev_q[s]     <= MODE_AIS;
      end
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        automatic int unsigned        si = slot_of(in_word.word_idx, l);
        automatic int unsigned        so = slot_of(out_word.word_idx, l);
        automatic logic        [ 7:0] bi = byte_of(in_word.data, l);
        automatic logic        [ 7:0] bo = byte_of(out_word.data, l);
        automatic logic        [15:0] src_word;

        // Add side
        if (in_word.valid && in_word.mark[l].hptr && si < STS_NUM) begin
          unique case (in_word.mark[l].hptr_idx)
            2'd0:    src_h1_q[si] <= bi;
            2'd1: begin
              src_word = {src_h1_q[si], bi};
              src_kind_q[si] <= seq_kind(src_seq_q[si], src_word, OFF_MAX);
              src_seq_q[si]  <= seq_next(src_seq_q[si], src_word, OFF_MAX);
            end
            default: src_h3_q[si] <= bi;
          endcase
        end
        if (stuff_byte(in_word) && si < STS_NUM) begin
          src_stuff_q[si] <= bi;
          src_fail_q[si] <= in_word.mark[l].ho_srv_fail;
          src_ais_dirty_q[si] <= (src_kind_q[si] == SEQ_AIS) &&
              (src_h3_q[si] != 8'hFF || bi != 8'hFF);
        end

        // Line side
        if (out_word.valid && out_word.mark[l].hptr && so < STS_NUM) begin
          unique case (out_word.mark[l].hptr_idx)
            2'd0: begin
              out_h1_q[so]    <= bo;
              mode_q[so]      <= slot[so].mode;
              mode_prev_q[so] <= mode_q[so];
            end
            2'd1:    out_h2_q[so] <= bo;
            default: out_h3_q[so] <= bo;
          endcase
        end
        if (judge[l]) begin
          out_seq_q[so] <= own_entry[l] ? seq_next(SEQ_RESET, {out_h1_q[so], out_h2_q[so]}, OFF_MAX)
              : seq_next(out_seq_q[so], {out_h1_q[so], out_h2_q[so]}, OFF_MAX);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    a_ptr_legal :
    assert property (judge[l] |-> ptr_ok[l]);

    a_ais_bytes :
    assert property (judge[l] |-> ais_ok[l]);

    a_inc_bytes :
    assert property (judge[l] |-> inc_ok[l]);

    a_dec_bytes :
    assert property (judge[l] |-> dec_ok[l]);

    a_own_bytes :
    assert property (judge[l] |-> own_ok[l]);
  end

endmodule

bind fzo_tx_hptr fzo_tx_hptr_chk #(
    .STS_NUM(STS_NUM)
) u_fzo_tx_hptr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_word (lpi_hptr_word_i),
    .out_word(hptr_hpoh_word_o),
    .slot    (slot_o)
);
