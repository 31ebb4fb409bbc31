// =============================================================================
// fzo_tx_add.sv : add bus to transmit stream
// =============================================================================

module fzo_tx_add
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input logic            es_tx_req_i,
    input logic            es_tx_fs_req_i,
    input fzo_data_t       add_data_i,
    input logic            add_valid_i,
    input logic      [3:0] add_spe_i,
    input logic      [3:0] add_j1_i,
    input logic      [3:0] add_v1_i,

    output fzo_tx_word_t add_hpi_word_o,
    output logic         add_miss_o,
    output logic         add_extra_o,
    output logic         add_sync_o
);

  localparam int unsigned WORDS = words_per_col(STS_NUM);

  typedef struct packed {
    logic          req;
    logic          valid;
    logic          fs;
    fzo_row_t      row;
    fzo_col_t      col;
    fzo_word_idx_t word_idx;
  } pos_t;

  // ===========================================================================
  // Position of the requested word
  // ===========================================================================

  logic          sync_q;
  fzo_row_t      next_row_q;
  fzo_col_t      next_col_q;
  fzo_word_idx_t next_word_q;

  fzo_row_t      cur_row;
  fzo_col_t      cur_col;
  fzo_word_idx_t cur_word;
  logic          last_word;
  logic          last_col;
  logic          last_row;

  assign cur_row   = es_tx_fs_req_i ? '0 : next_row_q;
  assign cur_col   = es_tx_fs_req_i ? '0 : next_col_q;
  assign cur_word  = es_tx_fs_req_i ? '0 : next_word_q;
  assign last_word = (cur_word == fzo_word_idx_t'(WORDS - 1));
  assign last_col  = (cur_col == fzo_col_t'(COL_NUM - 1));
  assign last_row  = (cur_row == fzo_row_t'(ROW_NUM - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q      <= 1'b0;
      next_row_q  <= '0;
      next_col_q  <= '0;
      next_word_q <= '0;
    end else if (es_tx_req_i) begin
      sync_q      <= sync_q || es_tx_fs_req_i;
      next_word_q <= last_word ? '0 : cur_word + fzo_word_idx_t'(1);
      next_col_q  <= cur_col;
      next_row_q  <= cur_row;
      if (last_word) begin
        next_col_q <= last_col ? '0 : cur_col + fzo_col_t'(1);
        if (last_col) begin
          next_row_q <= last_row ? '0 : cur_row + fzo_row_t'(1);
        end
      end
    end
  end

  assign add_sync_o = sync_q;

  // ===========================================================================
  // Wait for the add word
  // ===========================================================================

  pos_t pos_d;
  pos_t pos_q1;
  pos_t pos_q2;

  always_comb begin
    pos_d          = '0;
    pos_d.req      = es_tx_req_i;
    pos_d.valid    = es_tx_req_i && (sync_q || es_tx_fs_req_i);
    pos_d.fs       = es_tx_req_i && es_tx_fs_req_i;
    pos_d.row      = cur_row;
    pos_d.col      = cur_col;
    pos_d.word_idx = cur_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q1 <= '0;
      pos_q2 <= '0;
    end else begin
      pos_q1 <= pos_d;
      pos_q2 <= pos_q1;
    end
  end

  // ===========================================================================
  // Stream word
  // ===========================================================================

  fzo_tx_word_t word_d;
  fzo_tx_word_t word_q3;
  logic         toh_col;
  logic         miss_d;
  logic         extra_d;
  logic         miss_q3;
  logic         extra_q3;

  assign toh_col = (pos_q2.col < fzo_col_t'(TOH_COL_NUM));
  assign miss_d  = pos_q2.valid && !add_valid_i;
  assign extra_d = add_valid_i && !pos_q2.req;

  always_comb begin
    word_d = '0;
    if (pos_q2.valid) begin
      word_d.valid    = 1'b1;
      word_d.fs       = pos_q2.fs;
      word_d.row      = pos_q2.row;
      word_d.col      = pos_q2.col;
      word_d.word_idx = pos_q2.word_idx;
      word_d.data     = add_valid_i ? add_data_i : '1;
      for (int l = 0; l < LANE_NUM; l++) begin
        word_d.mark[l].soh = toh_col && (pos_q2.row < fzo_row_t'(3));
        word_d.mark[l].loh = toh_col && (pos_q2.row >= fzo_row_t'(3));
        word_d.mark[l].hptr = toh_col && (pos_q2.row == fzo_row_t'(3));
        word_d.mark[l].hptr_idx = (toh_col && (pos_q2.row == fzo_row_t'(3))) ? pos_q2.col[1:0] : '0;
        // Byte 0 is bit 3 of the add marks
        word_d.tx[l].add_spe = add_valid_i && add_spe_i[LANE_NUM-1-l];
        word_d.tx[l].add_j1 = add_valid_i && add_j1_i[LANE_NUM-1-l];
        word_d.tx[l].add_v1 = add_valid_i && add_v1_i[LANE_NUM-1-l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q3  <= '0;
      miss_q3  <= 1'b0;
      extra_q3 <= 1'b0;
    end else begin
      word_q3  <= word_d;
      miss_q3  <= miss_d;
      extra_q3 <= extra_d;
    end
  end

  assign add_hpi_word_o = word_q3;
  assign add_miss_o     = miss_q3;
  assign add_extra_o    = extra_q3;

endmodule
