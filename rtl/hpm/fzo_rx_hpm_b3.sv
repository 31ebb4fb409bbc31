// =============================================================================
// fzo_rx_hpm_b3.sv : B3 parity sums of every path, four lanes
// =============================================================================

module fzo_rx_hpm_b3
  import fzo_pkg::*;
  import fzo_rx_hpm_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    localparam int unsigned ENTRY_NUM = STS_NUM / 3,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,

    input fzo_rx_word_t top_b3_word_q1_i,

    output fzo_byte_t [LANE_NUM-1:0] b3_lane_diff_q2_o,
    output logic      [LANE_NUM-1:0] b3_lane_ok_q2_o
);

  localparam fzo_conc_e CONC_ALL = (STS_NUM == 192) ? CONC_192C : (STS_NUM == 12) ? CONC_12C : CONC_48C;
  localparam int unsigned ALL_ENTRY = STS_NUM / 4;
  localparam int unsigned HEAD_NUM = STS_NUM / 12;
  localparam int unsigned HEAD_IW = (HEAD_NUM > 1) ? $clog2(HEAD_NUM) : 1;

  fzo_lane_mark_t [LANE_NUM-1:0] mark;
  fzo_byte_t      [LANE_NUM-1:0] data;

  assign mark = top_b3_word_q1_i.mark;

  logic [HEAD_IW-1:0] head_word;
  assign head_word = (HEAD_NUM > 1) ? top_b3_word_q1_i.word_idx[HEAD_IW-1:0] : '0;

  logic unused_pos;
  assign unused_pos = ^{top_b3_word_q1_i.fs, top_b3_word_q1_i.row, top_b3_word_q1_i.col,
                        top_b3_word_q1_i.word_idx[WORD_W-1:HEAD_IW]};

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_data
    assign data[l] = top_b3_word_q1_i.data[DATA_W-1-BYTE_W*l-:BYTE_W];
  end

  // ===========================================================================
  // Sums per lane entry
  // ===========================================================================

  fzo_byte_t [LANE_NUM-1:0][ENTRY_NUM-1:0] sum_q;
  fzo_byte_t [LANE_NUM-1:0][ENTRY_NUM-1:0] prev_q;
  logic      [LANE_NUM-1:0][ENTRY_NUM-1:0] started_q;
  logic      [LANE_NUM-1:0][ENTRY_NUM-1:0] prev_ok_q;

  logic      [LANE_NUM-1:0][  ENTRY_W-1:0] entry;
  logic      [LANE_NUM-1:0][  ENTRY_W-1:0] ho_entry;
  logic      [LANE_NUM-1:0]                tu3;
  logic      [LANE_NUM-1:0]                add;
  logic      [LANE_NUM-1:0]                restart;
  logic      [LANE_NUM-1:0]                lo_add;
  logic      [LANE_NUM-1:0]                lo_restart;
  logic      [LANE_NUM-1:0]                check;
  logic      [LANE_NUM-1:0]                all_group;
  logic      [LANE_NUM-1:0]                ho_locked;
  logic      [LANE_NUM-1:0]                lo_locked;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    // A byte of a TU-3 carries its own slot's record in path, and its AU-4
    // record follows from the slot.
    assign tu3[l] = mark[l].conc == CONC_3C && {1'b0, mark[l].path} < (PATH_W + 1)'(STS_NUM);
    assign entry[l] = ENTRY_W'(mark[l].path >> LANE_W);
    assign ho_entry[l] = tu3[l] ? ENTRY_W'(STS_NUM / 4) + ENTRY_W'(head_word) : entry[l];
    assign add[l] = top_b3_word_q1_i.valid && mark[l].spe
                  && {1'b0, mark[l].path} < (PATH_W + 1)'(STS_NUM * 4 / 3);
    assign all_group[l] = mark[l].conc == CONC_ALL && mark[l].path == PATH_W'(STS_NUM);

    // the J1 of the all-lane group in lane 0 starts the VC in every lane of that word
    if (l == 0) begin : g_head
      assign restart[l] = add[l] && mark[l].hoj1;
    end else begin : g_member
      assign restart[l] = add[l] && (mark[l].hoj1
                        || (all_group[l] && mark[0].hoj1 && mark[0].spe && all_group[0]));
    end

    // VC-3 of a TU-3, summed in its own record beside the AU-4
    assign lo_add[l] = top_b3_word_q1_i.valid && tu3[l] && mark[l].vt_spe;
    assign lo_restart[l] = lo_add[l] && mark[l].lopoh && mark[l].poh_row == POH_J1;

    // A J1 placed by a held offset in LOP or AIS starts no checked VC
    assign ho_locked[l] = mark[l].ptr_state inside {PTR_NORM, PTR_CONC};
    assign lo_locked[l] = mark[l].lo_ptr_state == PTR_NORM;

    assign check[l] = top_b3_word_q1_i.valid && mark[l].poh_row == POH_B3
                    && (mark[l].hopoh || (mark[l].lopoh && tu3[l]))
                    && {1'b0, mark[l].path} < (PATH_W + 1)'(STS_NUM * 4 / 3);

    // The two entries of one byte always differ, because an AU-4 record
    // lies above STS_NUM / 4 and a TU-3 record below.
    always_ff @(posedge clk) begin
      if (restart[l]) begin
        sum_q[l][ho_entry[l]]  <= data[l];
        prev_q[l][ho_entry[l]] <= sum_q[l][ho_entry[l]];
      end else if (add[l]) begin
        sum_q[l][ho_entry[l]] <= sum_q[l][ho_entry[l]] ^ data[l];
      end
      if (lo_restart[l]) begin
        sum_q[l][entry[l]]  <= data[l];
        prev_q[l][entry[l]] <= sum_q[l][entry[l]];
      end else if (lo_add[l]) begin
        sum_q[l][entry[l]] <= sum_q[l][entry[l]] ^ data[l];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q[l] <= '0;
        prev_ok_q[l] <= '0;
      end else begin
        if (restart[l]) begin
          started_q[l][ho_entry[l]] <= ho_locked[l];
          prev_ok_q[l][ho_entry[l]] <= started_q[l][ho_entry[l]];
        end
        if (lo_restart[l]) begin
          started_q[l][entry[l]] <= lo_locked[l];
          prev_ok_q[l][entry[l]] <= started_q[l][entry[l]];
        end
      end
    end
  end

  // ===========================================================================
  // B3 check
  // ===========================================================================

  fzo_byte_t [LANE_NUM-1:0] diff_d;
  logic      [LANE_NUM-1:0] ok_d;
  fzo_byte_t [LANE_NUM-1:0] diff_q;
  logic      [LANE_NUM-1:0] ok_q;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      diff_d[l] = prev_q[l][entry[l]] ^ data[l];
      ok_d[l]   = check[l] && prev_ok_q[l][entry[l]];
    end

    // the all-lane group's head is in lane 0 and adds the other lanes' sums
    if (all_group[0]) begin
      for (int l = 1; l < LANE_NUM; l++) begin
        diff_d[0] = diff_d[0] ^ prev_q[l][ALL_ENTRY];
        ok_d[0]   = ok_d[0] && prev_ok_q[l][ALL_ENTRY];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q <= '0;
      ok_q   <= '0;
    end else begin
      diff_q <= diff_d;
      ok_q   <= ok_d;
    end
  end

  assign b3_lane_diff_q2_o = diff_q;
  assign b3_lane_ok_q2_o   = ok_q;

endmodule
