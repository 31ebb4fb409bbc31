// =============================================================================
// fzo_tx_hptr_slot_formal.sv : proof harness for one generator slot
// =============================================================================

// Slot 0 is the head of an STS-1 on lane 0. Each frame of the slot is five
// words: the frame start, H1, H2, H3 and the row-3 column-3 byte that
// follows H3. The source pointer bytes, the stuff byte, the server fail of
// the interpreter, the forces and the clears are free inputs.
module fzo_tx_hptr_slot_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] src_byte_i,
    input logic       srv_fail_i,
    input logic       force_ais_i,
    input logic       force_uneq_i,
    input logic       clr_i
);

  import fzo_pkg::*;
  import fzo_tx_pkg::*;
  import fzo_ptr_seq_pkg::*;

  localparam int unsigned STS_NUM = 12;
  localparam logic [9:0] OFF_MAX = 10'd782;

  localparam logic [2:0] STEP_FS = 3'd0;
  localparam logic [2:0] STEP_H1 = 3'd1;
  localparam logic [2:0] STEP_H2 = 3'd2;
  localparam logic [2:0] STEP_H3 = 3'd3;
  localparam logic [2:0] STEP_STUFF = 3'd4;

  // The proof starts in reset. Later resets are free.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Add stream of one slot
  // ===========================================================================

  logic [2:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_FS;
    end else begin
      step_q <= (step_q == STEP_STUFF) ? STEP_FS : step_q + 3'd1;
    end
  end

  fzo_tx_word_t word_in;

  always_comb begin
    word_in                     = '0;
    word_in.valid               = 1'b1;
    word_in.fs                  = step_q == STEP_FS;
    word_in.row                 = (step_q == STEP_FS) ? '0 : fzo_row_t'(PTR_ROW);
    word_in.col                 = (step_q == STEP_FS) ? '0 : fzo_col_t'(step_q - 3'd1);
    word_in.data[31:24]         = src_byte_i;
    word_in.mark[0].hptr        = (step_q == STEP_H1) || (step_q == STEP_H2) || (step_q == STEP_H3);
    word_in.mark[0].hptr_idx    = (step_q == STEP_H2) ? 2'd1 : (step_q == STEP_H3) ? 2'd2 : 2'd0;
    word_in.mark[0].conc        = CONC_1;
    word_in.mark[0].ho_srv_fail = srv_fail_i;
  end

  fzo_clr_t clr;

  always_comb begin
    clr       = '0;
    clr.valid = clr_i;
    clr.kind  = CLR_STS3;
  end

  logic [PATH_MAX-1:0] force_ais;
  logic [PATH_MAX-1:0] force_uneq;

  always_comb begin
    force_ais     = '0;
    force_uneq    = '0;
    force_ais[0]  = force_ais_i;
    force_uneq[0] = force_uneq_i;
  end

  // ===========================================================================
  // Generator
  // ===========================================================================

  fzo_tx_word_t                    word_out;
  fzo_tx_pj_t       [LANE_NUM-1:0] pj;
  fzo_tx_mark_err_t [LANE_NUM-1:0] mark_err;
  fzo_tx_slot_t     [ STS_MAX-1:0] slot;

  fzo_tx_hptr #(
      .STS_NUM(STS_NUM)
  ) u_hptr (
      .clk             (clk),
      .rst_n           (rst_n),
      .hpi_clr_i       (clr),
      .force_ais_i     (force_ais),
      .force_uneq_i    (force_uneq),
      .lpi_hptr_word_i (word_in),
      .hptr_hpoh_word_o(word_out),
      .pj_o            (pj),
      .mark_err_o      (mark_err),
      .slot_o          (slot)
  );

  // ===========================================================================
  // Source pointer, a legal sequence
  // ===========================================================================

  seq_t             src_seq_q;
  logic      [ 7:0] src_h1_q;
  logic      [ 7:0] src_h3_q;
  logic      [ 7:0] src_stuff_q;
  logic             src_stuff_fail_q;
  logic      [15:0] src_word;
  seq_kind_e        src_kind;

  assign src_word = {src_h1_q, src_byte_i};
  assign src_kind = seq_kind(src_seq_q, src_word, OFF_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_seq_q        <= SEQ_RESET;
      src_h1_q         <= '0;
      src_h3_q         <= '0;
      src_stuff_q      <= '0;
      src_stuff_fail_q <= 1'b0;
    end else begin
      if (step_q == STEP_H1) begin
        src_h1_q <= src_byte_i;
      end
      if (step_q == STEP_H2) begin
        src_seq_q <= seq_next(src_seq_q, src_word, OFF_MAX);
      end
      if (step_q == STEP_H3) begin
        src_h3_q <= src_byte_i;
      end
      if (step_q == STEP_STUFF) begin
        src_stuff_q      <= src_byte_i;
        src_stuff_fail_q <= srv_fail_i;
      end
    end
  end

  // An all-ones source pointer comes with all-ones H3 and payload
  logic src_ais_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_ais_q <= 1'b0;
    end else if (step_q == STEP_H2) begin
      src_ais_q <= src_word == 16'hFFFF;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      if (step_q == STEP_H2) begin
        assume (src_kind != SEQ_BAD);
      end
      if (src_ais_q && (step_q == STEP_H3 || step_q == STEP_STUFF)) begin
        assume (src_byte_i == 8'hFF);
      end
    end
  end

  // ===========================================================================
  // Sent pointer, judged at the byte after H3
  // ===========================================================================

  logic [2:0] out_step;
  logic [7:0] out_byte;

  assign out_byte = word_out.data[31:24];
  assign out_step = !word_out.valid ? 3'd7 : word_out.fs ? STEP_FS :
      (word_out.col == fzo_col_t'(PAYLOAD_COL)) ? STEP_STUFF :
      !word_out.mark[0].hptr ? 3'd7 : 3'(word_out.mark[0].hptr_idx) + 3'd1;

  seq_t                out_seq_q;
  logic         [ 7:0] out_h1_q;
  logic         [ 7:0] out_h2_q;
  logic         [ 7:0] out_h3_q;
  fzo_tx_mode_e        mode_q;
  fzo_tx_mode_e        mode_prev_q;
  logic                own_entry;
  logic         [15:0] out_word;
  seq_kind_e           out_kind;
  logic                judge;

  assign out_word  = {out_h1_q, out_h2_q};
  assign own_entry = (mode_q == MODE_UNEQ_OWN) && (mode_prev_q != MODE_UNEQ_OWN);
  assign out_kind  = own_entry ? SEQ_FREE : seq_kind(out_seq_q, out_word, OFF_MAX);
  assign judge     = rst_n && (out_step == STEP_STUFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_q   <= SEQ_RESET;
      out_h1_q    <= '0;
      out_h2_q    <= '0;
      out_h3_q    <= '0;
      mode_q      <= MODE_AIS;
      mode_prev_q <= MODE_AIS;
    end else begin
      if (out_step == STEP_H1) begin
        out_h1_q    <= out_byte;
        mode_q      <= slot[0].mode;
        mode_prev_q <= mode_q;
      end
      if (out_step == STEP_H2) begin
        out_h2_q <= out_byte;
      end
      if (out_step == STEP_H3) begin
        out_h3_q <= out_byte;
      end
      if (judge) begin
        out_seq_q <= own_entry ? seq_next(SEQ_RESET, out_word, OFF_MAX) :
            seq_next(out_seq_q, out_word, OFF_MAX);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A payload byte of a failed source leaves as all ones in PASS only
  logic [7:0] stuff_sent;

  assign stuff_sent = (src_stuff_fail_q && mode_q == MODE_PASS) ? 8'hFF : src_stuff_q;

  always_ff @(posedge clk) begin
    if (started_q && judge) begin
      a_ptr_legal : assert (out_kind != SEQ_BAD);
      a_ais_bytes : assert ((out_kind != SEQ_AIS) || (out_h3_q == 8'hFF && out_byte == 8'hFF));
      a_inc_bytes :
      assert ((out_kind != SEQ_INC) || (out_h3_q == src_h3_q && out_byte == stuff_sent));
      a_dec_bytes : assert ((out_kind != SEQ_DEC) || (out_h3_q == src_h3_q));
      a_own_bytes :
      assert ((mode_q != MODE_UNEQ_OWN) || (out_word == {OWN_H1, OWN_H2} && out_h3_q == OWN_H3));
    end
  end

  // A locked sent pointer is the source's, or the own pointer. Both trackers
  // have taken the same frame by the H2 word.
  always_ff @(posedge clk) begin
    if (started_q && rst_n && step_q == STEP_H2 && out_seq_q.locked) begin
      a_track_own : assert ((mode_q != MODE_UNEQ_OWN) || (out_seq_q.off == 10'd522));
      a_track_src :
      assert ((mode_q == MODE_UNEQ_OWN) || (src_seq_q.locked && out_seq_q.off == src_seq_q.off &&
                                            out_seq_q.since == src_seq_q.since));
    end
    if (started_q && rst_n && step_q == STEP_H2 && !out_seq_q.locked &&
        mode_q != MODE_UNEQ_OWN) begin
      a_track_two :
      assert ((out_seq_q.equal != 2'd2) || (src_seq_q.locked ?
          (src_seq_q.off == out_seq_q.cand && src_seq_q.since >= 2'd2) :
          (src_seq_q.cand == out_seq_q.cand && src_seq_q.equal == 2'd2)));
      a_track_one :
      assert ((out_seq_q.equal != 2'd1) || (src_seq_q.locked ?
          (src_seq_q.off == out_seq_q.cand || src_seq_q.since == '0) :
          (src_seq_q.cand == out_seq_q.cand && src_seq_q.equal != '0)));
    end
  end

  // Shape of both trackers
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      a_src_shape :
      assert (src_seq_q.equal != 2'd3 && (!src_seq_q.locked || (src_seq_q.equal == '0 &&
                                                                  src_seq_q.cand == '0)));
      a_out_shape :
      assert (out_seq_q.equal != 2'd3 && (!out_seq_q.locked || (out_seq_q.equal == '0 &&
                                                                  out_seq_q.cand == '0)));
    end
  end

  // Reachability of every kind of sent word
  logic own_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_seen_q <= 1'b0;
    end else if (judge && mode_q == MODE_UNEQ_OWN) begin
      own_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && judge) begin
      c_inc : cover (out_kind == SEQ_INC);
      c_dec : cover (out_kind == SEQ_DEC);
      c_ndf : cover (out_kind == SEQ_NDF);
      c_own_locked : cover (mode_q == MODE_UNEQ_OWN && out_kind == SEQ_NORM);
      c_ais_ndf :
      cover (mode_prev_q == MODE_AIS && mode_q == MODE_PASS && out_word[15:12] == NDF_ON);
      c_bridge_return : cover (own_seen_q && mode_q == MODE_PASS && out_kind == SEQ_NORM);
    end
  end

endmodule
