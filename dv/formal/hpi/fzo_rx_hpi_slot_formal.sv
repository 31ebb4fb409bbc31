// =============================================================================
// fzo_rx_hpi_slot_formal.sv : proof harness for one pointer machine slot
// =============================================================================

// Every clock is one frame of the slot: the H1/H2 pair, the slot role and the
// modes are free inputs, and the record register holds the machine between
// frames exactly as the lane files do.
module fzo_rx_hpi_slot_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] h1_i,
    input logic [7:0] h2_i,
    input logic       member_i,
    input logic       vote_i,
    input logic       sdh_i
);

  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
  import fzo_rx_hpi_pkg::*;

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
  // One slot
  // ===========================================================================

  fzo_hpi_rec_t rec_q;
  fzo_hpi_rec_t rec_clear;
  fzo_hpi_rec_t rec_next;
  fzo_ptr_ind_e ind;
  fzo_hpi_off_t rx_off;
  fzo_hpi_off_t off_inc;
  fzo_hpi_off_t off_dec;
  logic         head_valid;
  logic         conc;
  logic         inc;
  logic         dec;
  logic         ndf;
  logic         fail;

  fzo_ptr_class #(
      .OFF_W  (OFF_W),
      .CONC_EN(1'b1),
      .rec_t  (fzo_hpi_rec_t)
  ) u_class (
      .rec_i       (rec_q),
      .member_i    (member_i),
      .ptr1_i      (h1_i),
      .ptr2_i      (h2_i),
      .off_max_i   (OFF_W'(OFF_MAX)),
      .ss_i        (2'b00),
      .ss_check_i  (1'b0),
      .vote_i      (vote_i),
      .rec_o       (rec_clear),
      .ind_o       (ind),
      .rx_off_o    (rx_off),
      .head_valid_o(head_valid),
      .conc_o      (conc),
      .off_inc_o   (off_inc),
      .off_dec_o   (off_dec)
  );

  fzo_ptr_fsm #(
      .OFF_W  (OFF_W),
      .CONC_EN(1'b1),
      .rec_t  (fzo_hpi_rec_t)
  ) u_fsm (
      .rec_i       (rec_clear),
      .ind_i       (ind),
      .rx_off_i    (rx_off),
      .head_valid_i(head_valid),
      .conc_i      (conc),
      .off_inc_i   (off_inc),
      .off_dec_i   (off_dec),
      .sdh_i       (sdh_i),
      .rec_o       (rec_next),
      .inc_o       (inc),
      .dec_o       (dec),
      .ndf_o       (ndf),
      .fail_o      (fail)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= REC_RESET;
    end else begin
      rec_q <= rec_next;
    end
  end

  // ===========================================================================
  // History of received pointers
  // ===========================================================================

  logic [15:0] raw;
  logic [15:0] hist1_q;
  logic [15:0] hist2_q;
  logic        hist1_v_q;
  logic        hist2_v_q;

  assign raw = {h1_i, h2_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_q   <= '0;
      hist2_q   <= '0;
      hist1_v_q <= 1'b0;
      hist2_v_q <= 1'b0;
    end else begin
      hist1_q   <= raw;
      hist2_q   <= hist1_q;
      hist1_v_q <= 1'b1;
      hist2_v_q <= hist1_v_q;
    end
  end

  // ===========================================================================
  // Legal changes of the accepted offset
  // ===========================================================================

  function automatic logic ndf_disabled(logic [15:0] ptr);
    return $countones(ptr[15:12] ^ 4'b0110) <= 1;
  endfunction

  function automatic logic ndf_enabled(logic [15:0] ptr);
    return $countones(ptr[15:12] ^ 4'b1001) <= 1;
  endfunction

  logic [9:0] old_off;
  logic [9:0] new_off;
  logic [9:0] flips;
  logic [2:0] i_flips;
  logic [2:0] d_flips;
  logic       inc_ok;
  logic       dec_ok;
  logic       ndf_ok;
  logic       three_ok;
  logic       legal;

  always_comb begin
    old_off = rec_q.off;
    new_off = rec_next.off;
    flips = raw[9:0] ^ old_off;
    i_flips = 3'($countones(flips & 10'h2AA));
    d_flips = 3'($countones(flips & 10'h155));
    inc_ok = ndf_disabled(raw) && (new_off == ((old_off == 10'd782) ? 10'd0 : old_off + 1'b1)) &&
        (vote_i ? (4'(i_flips) + 4'd5 - 4'(d_flips) >= 4'd8) : (i_flips >= 3'd3 && d_flips < 3'd3));
    dec_ok = ndf_disabled(raw) && (new_off == ((old_off == 10'd0) ? 10'd782 : old_off - 1'b1)) &&
        (vote_i ? (4'(d_flips) + 4'd5 - 4'(i_flips) >= 4'd8) : (d_flips >= 3'd3 && i_flips < 3'd3));
    ndf_ok = ndf_enabled(raw) && (raw[9:0] <= 10'd782) && (new_off == raw[9:0]);
    three_ok = ndf_disabled(raw) && (raw[9:0] <= 10'd782) && (new_off == raw[9:0]) && hist1_v_q &&
        hist2_v_q && ndf_disabled(hist1_q) && (hist1_q[9:0] == raw[9:0]) && ndf_disabled(hist2_q) &&
        (hist2_q[9:0] == raw[9:0]);
    legal = inc_ok || dec_ok || ndf_ok || three_ok;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      a_offset_legal : assert ((new_off == old_off) || legal);
      a_offset_range : assert (rec_q.off <= 10'd782);
      a_role_state :
      assert (rec_q.member ? (rec_q.state == PTR_CONC || rec_q.state == PTR_AISC ||
                              rec_q.state == PTR_LOPC) :
                             (rec_q.state == PTR_NORM || rec_q.state == PTR_AIS ||
                              rec_q.state == PTR_LOP));
      a_events_head : assert (!(rec_clear.member && (inc || dec || ndf)));
    end
  end

  // Reachability of every kind of change
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      c_inc : cover (inc && !vote_i);
      c_inc_8of10 : cover (inc && vote_i);
      c_dec : cover (dec);
      c_ndf : cover (ndf);
      c_three : cover (three_ok && !ndf_ok && new_off != old_off);
      c_lopc : cover (rec_q.state == PTR_LOPC && rec_next.state == PTR_CONC);
      c_window :
      cover (!sdh_i && rec_q.state == PTR_NORM && rec_next.state == PTR_LOP &&
                        rec_q.win_cnt == 4'd7);
    end
  end

endmodule
