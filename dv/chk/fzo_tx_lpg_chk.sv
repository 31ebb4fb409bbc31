// =============================================================================
// fzo_tx_lpg_chk.sv : low-order generator assertions
// =============================================================================

module fzo_tx_lpg_chk #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input logic                                           init_busy,
    input fzo_pkg::fzo_tx_word_t                          in_word,
    input fzo_pkg::fzo_tx_word_t                          out_word,
    input fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] trib_req,
    input fzo_pkg::fzo_win_req_t                          win_req,
    input fzo_pkg::fzo_win_rsp_t                          win_rsp,

    // stage 1 of the lanes: mode decisions and overhead generated in V3
    input logic                      [fzo_pkg::LANE_NUM-1:0] decide,
    input fzo_pkg::fzo_trib_t        [fzo_pkg::LANE_NUM-1:0] decide_trib,
    input fzo_tx_lpg_pkg::lpg_mode_e [fzo_pkg::LANE_NUM-1:0] decide_mode,
    input logic                      [fzo_pkg::LANE_NUM-1:0] v3_gen
);

  import fzo_pkg::*;
  import fzo_tx_lpg_pkg::*;
  import fzo_ptr_seq_pkg::*;

  localparam int unsigned LAT = 5;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Stream
  // ===========================================================================

  a_valid_delay :
  assert property (##LAT out_word.valid == $past(in_word.valid, LAT));

  // The sweep owns the configuration memory, so no word may arrive
  a_no_word_in_sweep :
  assert property (init_busy |-> !in_word.valid);

  a_fs_delay :
  assert property (##LAT out_word.fs == $past(in_word.fs, LAT));

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    // Bytes outside every tributary leave unchanged
    a_other_bytes :
    assert property (##LAT($past(
        in_word.mark[l].lo_ptr_state, LAT
    ) == PTR_INIT) |-> (out_word.data[DATA_W-1-8*l-:8] == $past(
        in_word.data[DATA_W-1-8*l-:8], LAT
    )));

    a_take_only :
    assert property (trib_req[l].valid == trib_req[l].take);

    // A TU-3 span is sent either as AIS or unequipped
    a_lo_marks_exclusive :
    assert property (!(out_word.tx[l].lo_ais && out_word.tx[l].lo_uneq));

    a_req_lane :
    assert property (trib_req[l].valid |->
        ((32'(trib_req[l].chan) / TRIB_PER_STS) % LANE_NUM == l));

    a_no_req_in_sweep :
    assert property (init_busy |-> !trib_req[l].valid);
  end

  // ===========================================================================
  // Host window
  // ===========================================================================

  a_ack_with_req :
  assert property (win_rsp.ack |-> win_req.req);

  a_ack_single :
  assert property (win_rsp.ack |=> !win_rsp.ack);

  a_sweep_err :
  assert property (win_rsp.ack && init_busy |-> win_rsp.err);

  // A request starts in the first cycle it is seen after the last acknowledge
  logic host_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= 1'b0;
    end else if (win_rsp.ack) begin
      host_busy_q <= 1'b0;
    end else if (win_req.req) begin
      host_busy_q <= 1'b1;
    end
  end

  logic host_start;
  logic commit_start;
  logic reg_start;

  assign host_start = win_req.req && !host_busy_q && !win_rsp.ack && !init_busy;
  assign commit_start = host_start && win_req.write && (win_req.addr[14:0] == 15'h0008) &&
      (32'(win_req.wdata[12:5]) < STS_NUM) && (32'(win_req.wdata[4:0]) < TRIB_PER_STS);
  assign reg_start = host_start && (win_req.addr[14:0] < 15'h0008);

  // A J2 commit takes 6 cycles and waits only for J2 bytes of its lane, at
  // most one for each tributary of the lane
  localparam int unsigned COMMIT_MIN = 6;
  localparam int unsigned COMMIT_MAX = COMMIT_MIN + 2 * (STS_NUM / LANE_NUM) * TRIB_PER_STS;

  logic        commit_busy_q;
  int unsigned commit_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_busy_q <= 1'b0;
      commit_wait_q <= 0;
    end else if (commit_start) begin
      commit_busy_q <= 1'b1;
      commit_wait_q <= 1;
    end else if (win_rsp.ack) begin
      commit_busy_q <= 1'b0;
    end else if (commit_busy_q) begin
      commit_wait_q <= commit_wait_q + 1;
    end
  end

  a_commit_min :
  assert property (commit_busy_q && win_rsp.ack |-> (commit_wait_q >= COMMIT_MIN) && !win_rsp.err);

  a_commit_max :
  assert property (commit_busy_q |-> commit_wait_q <= COMMIT_MAX);

  a_reg_latency :
  assert property (reg_start |-> ##3 (win_rsp.ack && !win_rsp.err));

  // ===========================================================================
  // Sent VT pointer sequence
  // ===========================================================================

  // The source tracker follows the add-side V1/V2 words as the formal proof
  // assumes them. A tributary whose source breaks the rules in a superframe
  // is not judged in that superframe, because the stage passes the source
  // word as it came. The byte after V3 is the next byte of the tributary.
  localparam int unsigned TRIB_NUM = STS_NUM * TRIB_PER_STS;

  seq_t                     src_seq_q       [TRIB_NUM];
  seq_kind_e                src_kind_q      [TRIB_NUM];
  logic      [         7:0] src_v1_q        [TRIB_NUM];
  logic      [         7:0] src_v3_q        [TRIB_NUM];
  logic                     src_v3_fail_q   [TRIB_NUM];
  logic                     src_after_v3_q  [TRIB_NUM];
  logic      [         7:0] src_stuff_q     [TRIB_NUM];
  logic                     src_stuff_fail_q[TRIB_NUM];
  logic                     src_ais_dirty_q [TRIB_NUM];
  seq_t                     out_seq_q       [TRIB_NUM];
  logic      [         7:0] out_v1_q        [TRIB_NUM];
  logic      [         7:0] out_v2_q        [TRIB_NUM];
  logic      [         7:0] out_v3_q        [TRIB_NUM];
  logic                     v3_gen_q        [TRIB_NUM];
  logic                     out_after_v3_q  [TRIB_NUM];
  lpg_mode_e                mode_new_q      [TRIB_NUM];
  lpg_mode_e                mode_q          [TRIB_NUM];
  lpg_mode_e                mode_prev_q     [TRIB_NUM];

  logic      [LANE_NUM-1:0] in_vt;
  logic      [LANE_NUM-1:0] out_vt;
  logic      [LANE_NUM-1:0] judge;
  logic      [LANE_NUM-1:0] ptr_ok;
  logic      [LANE_NUM-1:0] ais_ok;
  logic      [LANE_NUM-1:0] inc_ok;
  logic      [LANE_NUM-1:0] dec_ok;
  logic      [LANE_NUM-1:0] own_ok;
  logic      [LANE_NUM-1:0] own_entry;
  seq_kind_e [LANE_NUM-1:0] out_kind;

  function automatic logic [9:0] off_max(fzo_trib_type_e lo_type);
    unique case (lo_type)
      TRIB_VT15: return 10'd103;
      TRIB_VT2:  return 10'd139;
      default:   return 10'd427;
    endcase
  endfunction

  function automatic logic vt_byte(fzo_tx_word_t word, int unsigned lane);
    return word.valid && (word.mark[lane].lo_ptr_state != PTR_INIT) &&
        (word.mark[lane].lo_type != TRIB_TU3) && (32'(word.mark[lane].trib) < TRIB_NUM);
  endfunction

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      automatic int unsigned        t = 32'(out_word.mark[l].trib);
      automatic logic        [15:0] word;
      automatic logic        [ 7:0] data = out_word.data[DATA_W-1-8*l-:8];
      automatic logic        [ 7:0] v3_sent;
      automatic logic        [ 7:0] stuff_sent;
      automatic logic        [ 9:0] max = off_max(out_word.mark[l].lo_type);
      in_vt[l]     = vt_byte(in_word, l);
      out_vt[l]    = vt_byte(out_word, l);
      judge[l]     = out_vt[l] && !out_word.mark[l].vbyte && out_after_v3_q[t];
      ptr_ok[l]    = 1'b1;
      ais_ok[l]    = 1'b1;
      inc_ok[l]    = 1'b1;
      dec_ok[l]    = 1'b1;
      own_ok[l]    = 1'b1;
      own_entry[l] = 1'b0;
      out_kind[l]  = SEQ_FREE;
      if (judge[l]) begin
        word = {out_v1_q[t], out_v2_q[t]};
        v3_sent = (src_v3_fail_q[t] && mode_q[t] == MODE_PASS) ? 8'hFF : src_v3_q[t];
        stuff_sent = (src_stuff_fail_q[t] && mode_q[t] == MODE_PASS) ? 8'hFF : src_stuff_q[t];
        own_entry[l] = (mode_q[t] == MODE_OWN) && (mode_prev_q[t] != MODE_OWN);
        out_kind[l] = own_entry[l] ? SEQ_FREE : seq_kind(out_seq_q[t], word, max);
        ptr_ok[l] = (out_kind[l] != SEQ_BAD) || (src_kind_q[t] == SEQ_BAD);
        ais_ok[l] = (out_kind[l] != SEQ_AIS) || src_ais_dirty_q[t] || (out_v3_q[t] == 8'hFF);
        inc_ok[l] = (out_kind[l] != SEQ_INC) || (out_v3_q[t] == v3_sent && data == stuff_sent);
        dec_ok[l] = (out_kind[l] != SEQ_DEC) || ((mode_q[t] == MODE_UNEQ) ? (out_v3_q[t] == 8'h00) :
            (out_v3_q[t] == v3_sent || v3_gen_q[t]));
        own_ok[l] = (mode_q[t] != MODE_OWN) ||
            (word == {own_v1(size_of(out_word.mark[l].lo_type)), 8'h00} && out_v3_q[t] == 8'h00);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRIB_NUM; t++) begin
        src_seq_q[t]        <= SEQ_RESET;
        src_kind_q[t]       <= SEQ_FREE;
        src_v1_q[t]         <= '0;
        src_v3_q[t]         <= '0;
        src_v3_fail_q[t]    <= 1'b0;
        src_after_v3_q[t]   <= 1'b0;
        src_stuff_q[t]      <= '0;
        src_stuff_fail_q[t] <= 1'b0;
        src_ais_dirty_q[t]  <= 1'b0;
        out_seq_q[t]        <= SEQ_RESET;
        out_v1_q[t]         <= '0;
        out_v2_q[t]         <= '0;
        out_v3_q[t]         <= '0;
        v3_gen_q[t]         <= 1'b0;
        out_after_v3_q[t]   <= 1'b0;
        mode_new_q[t]       <= MODE_AIS;
        mode_q[t]           <= MODE_AIS;
        mode_prev_q[t]      <= MODE_AIS;
      end
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        automatic int unsigned        ti = 32'(in_word.mark[l].trib);
        automatic int unsigned        to = 32'(out_word.mark[l].trib);
        automatic logic        [ 7:0] bi = in_word.data[DATA_W-1-8*l-:8];
        automatic logic        [ 7:0] bo = out_word.data[DATA_W-1-8*l-:8];
        automatic logic        [ 9:0] max_i = off_max(in_word.mark[l].lo_type);
        automatic logic        [ 9:0] max_o = off_max(out_word.mark[l].lo_type);
        automatic logic        [15:0] src_word;

        // Add side
        if (in_vt[l] && in_word.mark[l].vbyte) begin
          src_after_v3_q[ti] <= in_word.mark[l].vbyte_idx == 2'd2;
          unique case (in_word.mark[l].vbyte_idx)
            2'd0:    src_v1_q[ti] <= bi;
            2'd1: begin
              src_word = {src_v1_q[ti], bi};
              src_kind_q[ti] <= seq_kind(src_seq_q[ti], src_word, max_i);
              src_seq_q[ti]  <= seq_next(src_seq_q[ti], src_word, max_i);
            end
            2'd2: begin
              src_v3_q[ti]      <= bi;
              src_v3_fail_q[ti] <= in_word.mark[l].lo_srv_fail;
            end
            default: ;
          endcase
        end else if (in_vt[l] && src_after_v3_q[ti]) begin
          src_after_v3_q[ti]   <= 1'b0;
          src_stuff_q[ti]      <= bi;
          src_stuff_fail_q[ti] <= in_word.mark[l].lo_srv_fail;
          src_ais_dirty_q[ti]  <= (src_kind_q[ti] == SEQ_AIS) && (src_v3_q[ti] != 8'hFF);
        end

        // Mode of the span, decided in stage 1 at V1. A V3 that carries data
        // can be a V5, J2 or K4 that the stage generates.
        if (decide[l]) begin
          mode_new_q[32'(decide_trib[l])] <= decide_mode[l];
        end
        if (v3_gen[l]) begin
          v3_gen_q[32'(decide_trib[l])] <= 1'b1;
        end

        // Line side
        if (out_vt[l] && out_word.mark[l].vbyte) begin
          out_after_v3_q[to] <= out_word.mark[l].vbyte_idx == 2'd2;
          unique case (out_word.mark[l].vbyte_idx)
            2'd0: begin
              out_v1_q[to]    <= bo;
              mode_q[to]      <= mode_new_q[to];
              mode_prev_q[to] <= mode_q[to];
              v3_gen_q[to]    <= 1'b0;
            end
            2'd1:    out_v2_q[to] <= bo;
            2'd2:    out_v3_q[to] <= bo;
            default: ;
          endcase
        end else if (judge[l]) begin
          out_after_v3_q[to] <= 1'b0;
          out_seq_q[to] <= own_entry[l] ? seq_next(
              SEQ_RESET, {out_v1_q[to], out_v2_q[to]}, max_o
          ) : seq_next(
              out_seq_q[to], {out_v1_q[to], out_v2_q[to]}, max_o
          );
        end
      end
    end
  end

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_vt
    a_vt_ptr_legal :
    assert property (judge[l] |-> ptr_ok[l]);

    a_vt_ais_bytes :
    assert property (judge[l] |-> ais_ok[l]);

    a_vt_inc_bytes :
    assert property (judge[l] |-> inc_ok[l]);

    a_vt_dec_bytes :
    assert property (judge[l] |-> dec_ok[l]);

    a_vt_own_bytes :
    assert property (judge[l] |-> own_ok[l]);
  end

  // ===========================================================================
  // Sent TU-3 pointer sequence
  // ===========================================================================

  // TU-3 bytes are counted from the one after H3, so H1 and H2 of the next
  // frame are bytes 595 and 681. The mode decided at H3 covers H3, the frame
  // that follows and the next H1 and H2.
  localparam logic [9:0] TU3_OFF_MAX = 10'd764;
  localparam int unsigned TU3_AT_H1 = 595;
  localparam int unsigned TU3_AT_H2 = 681;

  logic      [         9:0] tu3_in_at_q         [TRIB_NUM];
  logic      [         9:0] tu3_out_at_q        [TRIB_NUM];
  seq_t                     tu3_src_seq_q       [TRIB_NUM];
  seq_kind_e                tu3_src_kind_q      [TRIB_NUM];
  logic      [         7:0] tu3_src_h1_q        [TRIB_NUM];
  logic      [         7:0] tu3_src_h3_q        [TRIB_NUM];
  logic                     tu3_src_h3_fail_q   [TRIB_NUM];
  logic      [         7:0] tu3_src_stuff_q     [TRIB_NUM];
  logic                     tu3_src_stuff_fail_q[TRIB_NUM];
  seq_t                     tu3_out_seq_q       [TRIB_NUM];
  logic      [         7:0] tu3_out_h1_q        [TRIB_NUM];
  logic      [         7:0] tu3_out_h2_q        [TRIB_NUM];
  logic      [         7:0] tu3_out_h3_q        [TRIB_NUM];
  lpg_mode_e                tu3_ptr_mode_q      [TRIB_NUM];
  lpg_mode_e                tu3_ptr_prev_q      [TRIB_NUM];
  lpg_mode_e                tu3_h3_mode_q       [TRIB_NUM];

  logic      [LANE_NUM-1:0] in_tu3;
  logic      [LANE_NUM-1:0] out_tu3;
  logic      [LANE_NUM-1:0] tu3_judge;
  logic      [LANE_NUM-1:0] tu3_ptr_ok;
  logic      [LANE_NUM-1:0] tu3_ais_ok;
  logic      [LANE_NUM-1:0] tu3_inc_ok;
  logic      [LANE_NUM-1:0] tu3_dec_ok;
  logic      [LANE_NUM-1:0] tu3_own_ok;
  logic      [LANE_NUM-1:0] tu3_own_entry;
  seq_kind_e [LANE_NUM-1:0] tu3_kind;

  function automatic logic tu3_byte(fzo_tx_word_t word, int unsigned lane);
    return word.valid && (word.mark[lane].lo_ptr_state != PTR_INIT) &&
        (word.mark[lane].lo_type == TRIB_TU3) && (32'(word.mark[lane].trib) < TRIB_NUM);
  endfunction

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      automatic int unsigned        t = 32'(out_word.mark[l].trib);
      automatic logic        [15:0] word;
      automatic logic        [ 7:0] data = out_word.data[DATA_W-1-8*l-:8];
      automatic logic               h3_sent;
      automatic logic        [ 7:0] h3_data;
      automatic logic        [ 7:0] stuff_data;
      in_tu3[l]        = tu3_byte(in_word, l);
      out_tu3[l]       = tu3_byte(out_word, l);
      tu3_judge[l]     = out_tu3[l] && !out_word.mark[l].vbyte && (tu3_out_at_q[t] == '1);
      tu3_ptr_ok[l]    = 1'b1;
      tu3_ais_ok[l]    = 1'b1;
      tu3_inc_ok[l]    = 1'b1;
      tu3_dec_ok[l]    = 1'b1;
      tu3_own_ok[l]    = 1'b1;
      tu3_own_entry[l] = 1'b0;
      tu3_kind[l]      = SEQ_FREE;
      if (tu3_judge[l]) begin
        word = {tu3_out_h1_q[t], tu3_out_h2_q[t]};
        h3_sent = tu3_h3_mode_q[t] == MODE_PASS || tu3_h3_mode_q[t] == MODE_UNEQ;
        h3_data = (tu3_src_h3_fail_q[t] && tu3_h3_mode_q[t] == MODE_PASS) ? 8'hFF : tu3_src_h3_q[t];
        stuff_data = (tu3_src_stuff_fail_q[t] && tu3_h3_mode_q[t] == MODE_PASS) ? 8'hFF :
            tu3_src_stuff_q[t];
        tu3_own_entry[l] = (tu3_ptr_mode_q[t] == MODE_OWN) && (tu3_ptr_prev_q[t] != MODE_OWN);
        tu3_kind[l] = tu3_own_entry[l] ? SEQ_FREE : seq_kind(tu3_out_seq_q[t], word, TU3_OFF_MAX);
        tu3_ptr_ok[l] = (tu3_kind[l] != SEQ_BAD) || (tu3_src_kind_q[t] == SEQ_BAD);
        tu3_ais_ok[l] = (tu3_h3_mode_q[t] != MODE_AIS) || (tu3_out_h3_q[t] == 8'hFF && data == 8'hFF);
        tu3_inc_ok[l] = (tu3_kind[l] != SEQ_INC) || !h3_sent ||
            (tu3_out_h3_q[t] == h3_data && data == stuff_data);
        tu3_dec_ok[l] = (tu3_kind[l] != SEQ_DEC) || !h3_sent ||
            (tu3_out_h3_q[t] == ((tu3_h3_mode_q[t] == MODE_UNEQ) ? 8'h00 : h3_data));
        tu3_own_ok[l] = ((tu3_ptr_mode_q[t] != MODE_OWN) || (word == {OWN_TU3_H1, 8'h00})) &&
            ((tu3_h3_mode_q[t] != MODE_OWN) || (tu3_out_h3_q[t] == 8'h00));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRIB_NUM; t++) begin
        tu3_in_at_q[t]          <= '0;
        tu3_out_at_q[t]         <= '0;
        tu3_src_seq_q[t]        <= SEQ_RESET;
        tu3_src_kind_q[t]       <= SEQ_FREE;
        tu3_src_h1_q[t]         <= '0;
        tu3_src_h3_q[t]         <= '0;
        tu3_src_h3_fail_q[t]    <= 1'b0;
        tu3_src_stuff_q[t]      <= '0;
        tu3_src_stuff_fail_q[t] <= 1'b0;
        tu3_out_seq_q[t]        <= SEQ_RESET;
        tu3_out_h1_q[t]         <= '0;
        tu3_out_h2_q[t]         <= '0;
        tu3_out_h3_q[t]         <= '0;
        tu3_ptr_mode_q[t]       <= MODE_AIS;
        tu3_ptr_prev_q[t]       <= MODE_AIS;
        tu3_h3_mode_q[t]        <= MODE_AIS;
      end
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        automatic int unsigned        ti = 32'(in_word.mark[l].trib);
        automatic int unsigned        to = 32'(out_word.mark[l].trib);
        automatic logic        [ 7:0] bi = in_word.data[DATA_W-1-8*l-:8];
        automatic logic        [ 7:0] bo = out_word.data[DATA_W-1-8*l-:8];
        automatic logic        [15:0] src_word;

        // Add side, counted from the byte after H3
        if (in_tu3[l] && in_word.mark[l].vbyte) begin
          tu3_in_at_q[ti]       <= '1;
          tu3_src_h3_q[ti]      <= bi;
          tu3_src_h3_fail_q[ti] <= in_word.mark[l].lo_srv_fail;
        end else if (in_tu3[l]) begin
          tu3_in_at_q[ti] <= tu3_in_at_q[ti] + 10'd1;
          if (tu3_in_at_q[ti] == '1) begin
            tu3_src_stuff_q[ti]      <= bi;
            tu3_src_stuff_fail_q[ti] <= in_word.mark[l].lo_srv_fail;
          end
          if (32'(10'(tu3_in_at_q[ti] + 10'd1)) == TU3_AT_H1) begin
            tu3_src_h1_q[ti] <= bi;
          end
          if (32'(10'(tu3_in_at_q[ti] + 10'd1)) == TU3_AT_H2) begin
            src_word = {tu3_src_h1_q[ti], bi};
            tu3_src_kind_q[ti] <= seq_kind(tu3_src_seq_q[ti], src_word, TU3_OFF_MAX);
            tu3_src_seq_q[ti]  <= seq_next(tu3_src_seq_q[ti], src_word, TU3_OFF_MAX);
          end
        end

        // Line side. The mode decided at this H3 reached mode_new_q in stage 1.
        if (out_tu3[l] && out_word.mark[l].vbyte) begin
          tu3_out_at_q[to]  <= '1;
          tu3_out_h3_q[to]  <= bo;
          tu3_h3_mode_q[to] <= mode_new_q[to];
        end else if (out_tu3[l]) begin
          tu3_out_at_q[to] <= tu3_out_at_q[to] + 10'd1;
          if (32'(10'(tu3_out_at_q[to] + 10'd1)) == TU3_AT_H1) begin
            tu3_out_h1_q[to]   <= bo;
            tu3_ptr_mode_q[to] <= tu3_h3_mode_q[to];
            tu3_ptr_prev_q[to] <= tu3_ptr_mode_q[to];
          end
          if (32'(10'(tu3_out_at_q[to] + 10'd1)) == TU3_AT_H2) begin
            tu3_out_h2_q[to] <= bo;
          end
        end
        if (tu3_judge[l]) begin
          tu3_out_seq_q[to] <= tu3_own_entry[l] ?
              seq_next(SEQ_RESET, {tu3_out_h1_q[to], tu3_out_h2_q[to]}, TU3_OFF_MAX) :
              seq_next(tu3_out_seq_q[to], {tu3_out_h1_q[to], tu3_out_h2_q[to]}, TU3_OFF_MAX);
        end
      end
    end
  end

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_tu3
    a_tu3_ptr_legal :
    assert property (tu3_judge[l] |-> tu3_ptr_ok[l]);

    a_tu3_ais_bytes :
    assert property (tu3_judge[l] |-> tu3_ais_ok[l]);

    a_tu3_inc_bytes :
    assert property (tu3_judge[l] |-> tu3_inc_ok[l]);

    a_tu3_dec_bytes :
    assert property (tu3_judge[l] |-> tu3_dec_ok[l]);

    a_tu3_own_bytes :
    assert property (tu3_judge[l] |-> tu3_own_ok[l]);
  end

endmodule

bind fzo_tx_lpg fzo_tx_lpg_chk #(
    .STS_NUM(STS_NUM)
) u_fzo_tx_lpg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_busy(init_busy_o),
    .in_word(lpi_lpg_word_i),
    .out_word(lpg_hptr_word_o),
    .trib_req(tx_dcpm_trib_req_o),
    .win_req(win_req_i),
    .win_rsp(win_rsp_o),
    .decide({
      g_lane[3].u_lane.byte_q1.decide,
      g_lane[2].u_lane.byte_q1.decide,
      g_lane[1].u_lane.byte_q1.decide,
      g_lane[0].u_lane.byte_q1.decide
    }),
    .decide_trib({
      g_lane[3].u_lane.byte_q1.trib,
      g_lane[2].u_lane.byte_q1.trib,
      g_lane[1].u_lane.byte_q1.trib,
      g_lane[0].u_lane.byte_q1.trib
    }),
    .decide_mode({
      g_lane[3].u_lane.mode_new,
      g_lane[2].u_lane.mode_new,
      g_lane[1].u_lane.mode_new,
      g_lane[0].u_lane.mode_new
    }),
    .v3_gen({
      g_lane[3].u_lane.byte_q1.v3 && (g_lane[3].u_lane.gen_v5 ||
          ((g_lane[3].u_lane.j2 || g_lane[3].u_lane.k4) && g_lane[3].u_lane.poh_send)),
      g_lane[2].u_lane.byte_q1.v3 && (g_lane[2].u_lane.gen_v5 ||
          ((g_lane[2].u_lane.j2 || g_lane[2].u_lane.k4) && g_lane[2].u_lane.poh_send)),
      g_lane[1].u_lane.byte_q1.v3 && (g_lane[1].u_lane.gen_v5 ||
          ((g_lane[1].u_lane.j2 || g_lane[1].u_lane.k4) && g_lane[1].u_lane.poh_send)),
      g_lane[0].u_lane.byte_q1.v3 && (g_lane[0].u_lane.gen_v5 ||
          ((g_lane[0].u_lane.j2 || g_lane[0].u_lane.k4) && g_lane[0].u_lane.poh_send))
    })
);
