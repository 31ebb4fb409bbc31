// =============================================================================
// fzo_tx_lpg_trib_formal.sv : proof harness for one VT1.5 generator
// =============================================================================

// Tributary 0 of lane 0 is a VT1.5. Each superframe of the tributary is five
// bytes: V1, V2, V3, the byte after V3 and V4. Its bytes are WORDS cycles
// apart, as in a column of the stream, and the cycles between are idle. The
// source V bytes, the stuff byte, the server fail, the configuration word
// (forces) and the clears are free inputs.
module fzo_tx_lpg_trib_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] src_byte_i,
    input logic        srv_fail_i,
    input logic        cfg_wr_i,
    input logic [15:0] cfg_data_i,
    input logic        lpi_clr_i,
    input logic        hpi_clr_i,
    input logic [ 1:0] clr_kind_i
);

  import fzo_pkg::*;
  import fzo_tx_lpg_pkg::*;
  import fzo_ptr_seq_pkg::*;

  localparam int unsigned STS_NUM = 24;
  localparam int unsigned WORDS = STS_NUM / LANE_NUM;
  localparam int unsigned MEM_AW = $clog2(WORDS * 32);
  localparam int unsigned REC_AW = $clog2(WORDS * TRIB_PER_STS);
  localparam int unsigned TRACE_AW = $clog2(WORDS * TRIB_PER_STS * 4);
  localparam int unsigned LAT = 5;
  localparam logic [9:0] OFF_MAX = 10'd103;
  localparam logic [15:0] OWN_WORD = {8'b0110_1100, 8'h00};

  localparam logic [2:0] STEP_V1 = 3'd0;
  localparam logic [2:0] STEP_V2 = 3'd1;
  localparam logic [2:0] STEP_V3 = 3'd2;
  localparam logic [2:0] STEP_STUFF = 3'd3;
  localparam logic [2:0] STEP_V4 = 3'd4;
  localparam logic [2:0] STEP_NONE = 3'd7;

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
  // Bytes of one tributary
  // ===========================================================================

  logic       busy;
  logic [2:0] gap_q;
  logic [2:0] step_q;
  logic       valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q  <= '0;
      step_q <= STEP_V1;
    end else if (!busy) begin
      if (gap_q == 3'(WORDS - 1)) begin
        gap_q  <= '0;
        step_q <= (step_q == STEP_V4) ? STEP_V1 : step_q + 3'd1;
      end else begin
        gap_q <= gap_q + 3'd1;
      end
    end
  end

  assign valid = !busy && (gap_q == '0);

  // Source pointer tracker, ahead of the mark that needs it
  seq_t             src_seq_q;
  seq_kind_e        src_kind_q;
  logic      [ 7:0] src_v1_q;
  logic      [ 7:0] src_v3_q;
  logic             src_v3_fail_q;
  logic      [ 7:0] src_stuff_q;
  logic             src_stuff_fail_q;
  logic             src_ais_q;
  logic      [15:0] src_word;
  seq_kind_e        src_kind;

  assign src_word = {src_v1_q, src_byte_i};
  assign src_kind = seq_kind(src_seq_q, src_word, OFF_MAX);

  fzo_lane_mark_t mark;

  always_comb begin
    mark = '0;
    mark.lo_ptr_state = PTR_NORM;
    mark.lo_type = TRIB_VT15;
    mark.lo_srv_fail = srv_fail_i;
    mark.vbyte = step_q != STEP_STUFF;
    mark.vbyte_idx = (step_q == STEP_V4) ? 2'd3 : 2'(step_q);
    mark.vt_spe       = ((step_q == STEP_STUFF) && (src_kind_q != SEQ_INC)) ||
        ((step_q == STEP_V3) && (src_kind_q == SEQ_DEC));
    mark.lo_inc = (step_q == STEP_V3) && (src_kind_q == SEQ_INC);
    mark.lo_dec = (step_q == STEP_V3) && (src_kind_q == SEQ_DEC);
  end

  fzo_clr_t clr_lpi;
  fzo_clr_t clr_hpi;

  always_comb begin
    clr_lpi       = '0;
    clr_lpi.valid = lpi_clr_i;
    clr_lpi.kind  = fzo_clr_kind_e'(clr_kind_i);
    clr_hpi       = '0;
    clr_hpi.valid = hpi_clr_i;
    clr_hpi.kind  = fzo_clr_kind_e'(clr_kind_i);
  end

  // ===========================================================================
  // Generator lane
  // ===========================================================================

  fzo_byte_t                  data_out;
  lpg_mark_t                  mark_out;
  fzo_back_req_t              req;
  logic                       cfg_busy;
  logic          [      15:0] host_rdata;
  logic                       commit_rd_grant;
  logic                       commit_sel;
  logic                       commit_wr_grant;
  logic                       mark_err;
  logic                       pj_valid;
  logic          [MEM_AW-1:0] pj_entry;
  logic          [       3:0] pj_count;

  fzo_tx_lpg_lane #(
      .STS_NUM(STS_NUM),
      .LANE   (0)
  ) u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .sdh_i            (1'b1),
      .lpi_clr_i        (clr_lpi),
      .hpi_clr_i        (clr_hpi),
      .valid_i          (valid),
      .word_idx_i       ('0),
      .data_i           (src_byte_i),
      .mark_i           (mark),
      .add_v1_i         (1'b0),
      .data_o           (data_out),
      .mark_o           (mark_out),
      .req_o            (req),
      .rsp_i            ('0),
      .cfg_busy_o       (cfg_busy),
      .host_rd_i        (1'b0),
      .host_addr_i      ('0),
      .host_rdata_o     (host_rdata),
      .cfg_wr_i         (cfg_wr_i && !cfg_busy),
      .cfg_wr_addr_i    ('0),
      .cfg_wr_data_i    (cfg_data_i),
      .sweep_i          (1'b0),
      .sweep_addr_i     ('0),
      .commit_lock_i    (1'b0),
      .commit_rec_i     ('0),
      .commit_rd_i      (1'b0),
      .commit_rd_grant_o(commit_rd_grant),
      .commit_sel_o     (commit_sel),
      .commit_wr_i      (1'b0),
      .commit_wr_sel_i  (1'b0),
      .commit_wr_grant_o(commit_wr_grant),
      .trace_wr_i       (1'b0),
      .trace_wr_addr_i  ('0),
      .trace_wr_data_i  ('0),
      .rec_busy_o       (busy),
      .mark_err_o       (mark_err),
      .pj_valid_o       (pj_valid),
      .pj_entry_o       (pj_entry),
      .pj_count_o       (pj_count)
  );

  // ===========================================================================
  // Source pointer, a legal sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_seq_q        <= SEQ_RESET;
      src_kind_q       <= SEQ_FREE;
      src_v1_q         <= '0;
      src_v3_q         <= '0;
      src_v3_fail_q    <= 1'b0;
      src_stuff_q      <= '0;
      src_stuff_fail_q <= 1'b0;
      src_ais_q        <= 1'b0;
    end else if (valid) begin
      unique case (step_q)
        STEP_V1: src_v1_q <= src_byte_i;
        STEP_V2: begin
          src_seq_q  <= seq_next(src_seq_q, src_word, OFF_MAX);
          src_kind_q <= src_kind;
          src_ais_q  <= src_word == 16'hFFFF;
        end
        STEP_V3: begin
          src_v3_q      <= src_byte_i;
          src_v3_fail_q <= srv_fail_i;
        end
        STEP_STUFF: begin
          src_stuff_q      <= src_byte_i;
          src_stuff_fail_q <= srv_fail_i;
        end
        default: ;
      endcase
    end
  end

  // The server fail mark of a tributary takes a new value only from the
  // first byte after V2
  logic fail_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_last_q <= 1'b0;
    end else if (valid) begin
      fail_last_q <= srv_fail_i;
    end
  end

  // An all-ones source pointer comes with all-ones V3, V4 and payload
  always_comb begin
    if (started_q && rst_n && valid && step_q != STEP_V3) begin
      assume (srv_fail_i == fail_last_q);
    end
    if (started_q && rst_n && valid) begin
      if (step_q == STEP_V2) begin
        assume (src_kind != SEQ_BAD);
      end
      if (src_ais_q && step_q != STEP_V1 && step_q != STEP_V2) begin
        assume (src_byte_i == 8'hFF);
      end
    end
  end

  // ===========================================================================
  // Sent pointer, judged at the byte after V3
  // ===========================================================================

  // A byte leaves LAT cycles after it came, in the last cycle of its step
  logic [2:0] out_step;

  assign out_step = (!busy && gap_q == 3'(LAT)) ? step_q : STEP_NONE;

  // Mode of the superframe, taken where stage 1 decides it at V1
  lpg_mode_e mode_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_new_q <= MODE_AIS;
    end else if (u_lane.byte_q1.decide) begin
      mode_new_q <= u_lane.mode_new;
    end
  end

  seq_t             out_seq_q;
  logic      [ 7:0] out_v1_q;
  logic      [ 7:0] out_v2_q;
  logic      [ 7:0] out_v3_q;
  lpg_mode_e        mode_q;
  lpg_mode_e        mode_prev_q;
  logic             own_entry;
  logic      [15:0] out_word;
  seq_kind_e        out_kind;
  logic             judge;

  assign out_word  = {out_v1_q, out_v2_q};
  assign own_entry = (mode_q == MODE_OWN) && (mode_prev_q != MODE_OWN);
  assign out_kind  = own_entry ? SEQ_FREE : seq_kind(out_seq_q, out_word, OFF_MAX);
  assign judge     = rst_n && (out_step == STEP_STUFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_q   <= SEQ_RESET;
      out_v1_q    <= '0;
      out_v2_q    <= '0;
      out_v3_q    <= '0;
      mode_q      <= MODE_AIS;
      mode_prev_q <= MODE_AIS;
    end else begin
      if (out_step == STEP_V1) begin
        out_v1_q    <= data_out;
        mode_q      <= mode_new_q;
        mode_prev_q <= mode_q;
      end
      if (out_step == STEP_V2) begin
        out_v2_q <= data_out;
      end
      if (out_step == STEP_V3) begin
        out_v3_q <= data_out;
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

  // A byte of a failed source leaves as all ones in PASS only. An unequipped
  // span clears every VC byte, so V3 of a decrement leaves as 0.
  logic [7:0] v3_sent;
  logic [7:0] v3_dec;
  logic [7:0] stuff_sent;

  assign v3_sent    = (src_v3_fail_q && mode_q == MODE_PASS) ? 8'hFF : src_v3_q;
  assign v3_dec     = (mode_q == MODE_UNEQ) ? 8'h00 : v3_sent;
  assign stuff_sent = (src_stuff_fail_q && mode_q == MODE_PASS) ? 8'hFF : src_stuff_q;

  always_ff @(posedge clk) begin
    if (started_q && judge) begin
      a_ptr_legal : assert (out_kind != SEQ_BAD);
      a_ais_bytes : assert ((out_kind != SEQ_AIS) || (out_v3_q == 8'hFF));
      a_inc_bytes :
      assert ((out_kind != SEQ_INC) || (out_v3_q == v3_sent && data_out == stuff_sent));
      a_dec_bytes : assert ((out_kind != SEQ_DEC) || (out_v3_q == v3_dec));
      a_own_bytes : assert ((mode_q != MODE_OWN) || (out_word == OWN_WORD && out_v3_q == 8'h00));
    end
  end

  // A locked sent pointer is the source's, or the own pointer. Both trackers
  // have taken the same superframe by the next V1 byte.
  always_ff @(posedge clk) begin
    if (started_q && rst_n && valid && step_q == STEP_V1 && out_seq_q.locked) begin
      a_track_own : assert ((mode_q != MODE_OWN) || (out_seq_q.off == '0));
      a_track_src :
      assert ((mode_q == MODE_OWN) || (src_seq_q.locked && out_seq_q.off == src_seq_q.off &&
                                       out_seq_q.since == src_seq_q.since));
    end
    if (started_q && rst_n && valid && step_q == STEP_V1 && !out_seq_q.locked &&
        mode_q != MODE_OWN) begin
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

  // No V5 is sent, so no record starts a VC and no overhead is generated
  always_ff @(posedge clk) begin
    if (started_q && rst_n && u_lane.byte_q1.rec_rd && u_lane.rec_rd_valid) begin
      a_no_vc : assert (!u_lane.rec_q1.vc_run && !u_lane.rec_q1.poh_gen);
    end
  end

  // Shape of both trackers. No tributary byte passes during the record
  // sweep, so nothing is locked while it runs.
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      a_sweep_quiet :
      assert (!busy || (out_seq_q == SEQ_RESET && src_seq_q == SEQ_RESET &&
                        src_kind_q == SEQ_FREE && !src_ais_q && !fail_last_q && gap_q == '0 &&
                        step_q == STEP_V1 && src_v1_q == '0 && out_v1_q == '0 && out_v2_q == '0 &&
                        mode_new_q == MODE_AIS && mode_q == MODE_AIS && mode_prev_q == MODE_AIS));
      a_src_shape :
      assert (src_seq_q.equal != 2'd3 && (!src_seq_q.locked || (src_seq_q.equal == '0 &&
                                                                  src_seq_q.cand == '0)));
      a_out_shape :
      assert (out_seq_q.equal != 2'd3 && (!out_seq_q.locked || (out_seq_q.equal == '0 &&
                                                                  out_seq_q.cand == '0)));
    end
  end

  // Reachability of every kind of sent word
  always_ff @(posedge clk) begin
    if (started_q && judge) begin
      c_inc : cover (out_kind == SEQ_INC);
      c_dec : cover (out_kind == SEQ_DEC);
      c_ndf : cover (out_kind == SEQ_NDF);
      c_own_locked : cover (mode_q == MODE_OWN && out_kind == SEQ_NORM);
      c_bridge_return : cover (out_seq_q.locked && mode_q == MODE_PASS && mode_prev_q == MODE_AIS);
    end
  end

endmodule
