// =============================================================================
// fzo_rx_lpi_chk.sv : assertions bound into the low-order pointer lanes
// =============================================================================

module fzo_rx_lpi_chk
  import fzo_pkg::*;
  import fzo_rx_lpi_pkg::*;
#(
    parameter int unsigned DEPTH = 1344
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          vote_i,
    input logic                          fired_q4,
    input logic      [$clog2(DEPTH)-1:0] addr_q4,
    input fzo_byte_t                     ptr1_q4,
    input fzo_byte_t                     ptr2_q4,
    input lpi_off_t                      off_max_q4,
    input logic                          fired_q5,
    input logic                          pend_q5,
    input logic                          interpret_q5,
    input lpi_rec_t                      rec_q5,
    input lpi_rec_t                      rec_new_q5,
    input logic      [$clog2(DEPTH)-1:0] addr_q3,
    input logic                          mem_rd_q3,
    input logic      [$clog2(DEPTH)-1:0] addr_mem_q3,
    input logic                          v1_use_q3,
    input logic      [$clog2(DEPTH)-1:0] addr_v1_q3,
    input logic                          frame_use_q3,
    input logic      [$clog2(DEPTH)-1:0] addr_frame_q3,
    input lpi_mark_t                     mark_q6
);

  localparam int unsigned AW = $clog2(DEPTH);

  // ===========================================================================
  // Pointer history per tributary
  // ===========================================================================

  logic     [  15:0] raw_q5;
  lpi_off_t          max_q5;
  logic              vote_q5;
  logic     [AW-1:0] addr_q5;
  logic     [  15:0] hist1_q  [DEPTH];
  logic     [  15:0] hist2_q  [DEPTH];
  logic              hist1_v_q[DEPTH];
  logic              hist2_v_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_q5  <= '0;
      max_q5  <= '0;
      vote_q5 <= 1'b0;
      addr_q5 <= '0;
    end else if (fired_q4) begin
      raw_q5  <= {ptr1_q4, ptr2_q4};
      max_q5  <= off_max_q4;
      vote_q5 <= vote_i;
      addr_q5 <= addr_q4;
    end
  end

  // A pending clear restarts the record, so its history restarts too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        hist1_q[i]   <= '0;
        hist2_q[i]   <= '0;
        hist1_v_q[i] <= 1'b0;
        hist2_v_q[i] <= 1'b0;
      end
    end else if (fired_q5 && pend_q5) begin
      hist1_v_q[addr_q5] <= 1'b0;
      hist2_v_q[addr_q5] <= 1'b0;
    end else if (fired_q5 && interpret_q5) begin
      hist1_q[addr_q5]   <= raw_q5;
      hist2_q[addr_q5]   <= hist1_q[addr_q5];
      hist1_v_q[addr_q5] <= 1'b1;
      hist2_v_q[addr_q5] <= hist1_v_q[addr_q5];
    end
  end

  // ===========================================================================
  // Legal offset changes, computed apart from the design
  // ===========================================================================

  function automatic logic ndf_enabled(logic [15:0] ptr);
    return $countones(ptr[15:12] ^ 4'b1001) <= 1;
  endfunction

  function automatic logic ndf_disabled(logic [15:0] ptr);
    return $countones(ptr[15:12] ^ 4'b0110) <= 1;
  endfunction

  logic [9:0] old_off;
  logic [9:0] new_off;
  logic [9:0] rx_off;
  logic [9:0] flips;
  int         i_flips;
  int         d_flips;
  logic       inc_ok;
  logic       dec_ok;
  logic       ndf_ok;
  logic       three_ok;
  logic       legal;

  always_comb begin
    old_off = rec_q5.off;
    new_off = rec_new_q5.off;
    rx_off = raw_q5[9:0];
    flips = rx_off ^ old_off;
    i_flips = $countones(flips & 10'h2AA);
    d_flips = $countones(flips & 10'h155);
    inc_ok = ndf_disabled(raw_q5) && (new_off == ((old_off == max_q5) ? 10'd0 : old_off + 1'b1)) &&
        (vote_q5 ? (i_flips + 5 - d_flips >= 8) : (i_flips >= 3 && d_flips < 3));
    dec_ok = ndf_disabled(raw_q5) && (new_off == ((old_off == 10'd0) ? max_q5 : old_off - 1'b1)) &&
        (vote_q5 ? (d_flips + 5 - i_flips >= 8) : (d_flips >= 3 && i_flips < 3));
    ndf_ok = ndf_enabled(raw_q5) && (rx_off <= max_q5) && (new_off == rx_off);
    three_ok = ndf_disabled(raw_q5) && (rx_off <= max_q5) && (new_off == rx_off) &&
        hist1_v_q[addr_q5] && hist2_v_q[addr_q5] && ndf_disabled(hist1_q[addr_q5]) &&
        (hist1_q[addr_q5][9:0] == rx_off) && ndf_disabled(hist2_q[addr_q5]) &&
        (hist2_q[addr_q5][9:0] == rx_off);
    legal = inc_ok || dec_ok || ndf_ok || three_ok;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_offset_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fired_q5 && interpret_q5 && (new_off != old_off)) |-> legal)
  else $error("accepted pointer changed from %0d to %0d without a legal event", old_off, new_off);

  a_offset_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fired_q5 && !interpret_q5 && !pend_q5) |-> (rec_new_q5 == rec_q5))
  else $error("record changed without an interpreted pointer");

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fired_q5 && interpret_q5) |-> (new_off <= max_q5))
  else $error("accepted offset %0d out of range", new_off);

  a_addr_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mem_rd_q3 || addr_mem_q3 == addr_q3) && (!v1_use_q3 || addr_v1_q3 == addr_q3)
      && (!frame_use_q3 || addr_frame_q3 == addr_q3))
  else $error("a memory used a stale copy of the record address");

  a_poh_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_q6.lopoh |-> mark_q6.vt_spe && mark_q6.own_path && mark_q6.poh_row <= 4'd8
      && (mark_q6.lo_start == (mark_q6.poh_row == 4'd0)))
  else $error("VC-3 POH mark on a byte outside the VC-3 of a TU-3");

  a_clear_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fired_q5 && pend_q5) |-> (rec_new_q5 == REC_RESET))
  else $error("pending clear not applied");

endmodule

bind fzo_rx_lpi_lane fzo_rx_lpi_chk #(
    .DEPTH(DEPTH)
) u_fzo_rx_lpi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .vote_i       (vote_i),
    .fired_q4     (s4_q.fired),
    .addr_q4      (s4_q.addr),
    .ptr1_q4      ((c4.mode == MODE_TU3) ? s4_q.h1 : v1_q4[BYTE_W-1:0]),
    .ptr2_q4      (c4.data),
    .off_max_q4   (off_max),
    .fired_q5     (s5_q.fired),
    .pend_q5      (s5_q.pend),
    .interpret_q5 (s5_q.interpret),
    .rec_q5       (s5_q.rec),
    .rec_new_q5   (rec_new),
    .addr_q3      (addr_q3),
    .mem_rd_q3    (rd_valid),
    .addr_mem_q3  (addr_mem_q3),
    .v1_use_q3    (v2_event || v1_write),
    .addr_v1_q3   (addr_v1_q3),
    .frame_use_q3 (c3_q.valid && c3_q.vt_trib),
    .addr_frame_q3(addr_frame_q3),
    .mark_q6      (mark_q6)
);
