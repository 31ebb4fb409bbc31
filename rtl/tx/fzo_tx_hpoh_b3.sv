// =============================================================================
// fzo_tx_hpoh_b3.sv : B3 sums over the bytes as sent
// =============================================================================

module fzo_tx_hpoh_b3
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    localparam int unsigned ENTRY_NUM = STS_NUM / 3,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,

    // output word of the stage, only data, word index and SPE marks are read
    // verilator lint_off UNUSEDSIGNAL
    input fzo_tx_word_t word_i,
    // verilator lint_on UNUSEDSIGNAL

    // result lookup, one per lane
    input  logic      [LANE_NUM-1:0][ENTRY_W-1:0] rd_entry_i,
    input  logic      [LANE_NUM-1:0]              rd_all_i,
    output fzo_byte_t [LANE_NUM-1:0]              rd_b3_o
);

  localparam fzo_conc_e CONC_ALL = (STS_NUM == 48) ? CONC_48C : (STS_NUM == 12) ? CONC_12C : CONC_192C;
  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned HEAD_NUM = STS_NUM / 12;
  localparam int unsigned HEAD_IW = (HEAD_NUM > 1) ? $clog2(HEAD_NUM) : 1;

  fzo_byte_t [LANE_NUM-1:0][ENTRY_NUM-1:0] sum_q;
  fzo_byte_t [LANE_NUM-1:0][ENTRY_NUM-1:0] result_q;

  // ===========================================================================
  // Sums
  // ===========================================================================

  logic                                    all_start;
  logic      [ HEAD_IW-1:0]                head_word;

  assign head_word = (HEAD_NUM > 1) ? word_i.word_idx[HEAD_IW-1:0] : '0;

  // J1 of the all-lane group in lane 0 starts the VC in every lane
  assign all_start = word_i.mark[0].hoj1 && word_i.mark[0].conc == CONC_ALL;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    logic                    add;
    logic                    start;
    logic                    tu3;
    logic                    lo_add;
    logic                    lo_start;
    logic      [ENTRY_W-1:0] entry;
    logic      [ENTRY_W-1:0] ho_entry;
    fzo_byte_t               data;

    // A TU-3 byte names the VC-3 record of its slot, and the AU-4 record
    // that also sums it follows from the slot
    assign tu3      = word_i.mark[l].conc == CONC_3C && 32'(word_i.mark[l].path) < STS_NUM;
    assign entry    = ENTRY_W'(word_i.mark[l].path >> 2);
    assign ho_entry = tu3 ? ENTRY_W'(STS_NUM / 4) + ENTRY_W'(head_word) : entry;
    assign data     = word_i.data[DATA_W-1-8*l-:BYTE_W];
    assign add      = word_i.valid && word_i.mark[l].spe && 32'(word_i.mark[l].path) < PATH_NUM;
    assign start    = word_i.mark[l].hoj1 || (all_start && word_i.mark[l].conc == CONC_ALL);
    assign lo_add   = word_i.valid && tu3 && word_i.mark[l].vt_spe;
    assign lo_start = word_i.mark[l].lopoh && word_i.mark[l].poh_row == 4'd0;

    // The two entries of a TU-3 byte always differ, so both sums move in
    // one cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_q[l]    <= '0;
        result_q[l] <= '0;
      end else begin
        if (add) begin
          if (start) begin
            result_q[l][ho_entry] <= sum_q[l][ho_entry];
            sum_q[l][ho_entry]    <= data;
          end else begin
            sum_q[l][ho_entry] <= sum_q[l][ho_entry] ^ data;
          end
        end
        if (lo_add) begin
          if (lo_start) begin
            result_q[l][entry] <= sum_q[l][entry];
            sum_q[l][entry]    <= data;
          end else begin
            sum_q[l][entry] <= sum_q[l][entry] ^ data;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      rd_b3_o[l] = result_q[l][rd_entry_i[l]];
      if (rd_all_i[l]) begin
        rd_b3_o[l] = '0;
        for (int k = 0; k < LANE_NUM; k++) begin
          rd_b3_o[l] ^= result_q[k][rd_entry_i[l]];
        end
      end
    end
  end

endmodule
