// =============================================================================
// fzo_tx_toh_add.sv : DCC and order-wire add requests and buffer
// =============================================================================

module fzo_tx_toh_add #(
    parameter int unsigned STS_NUM = 192,
    parameter int unsigned DCC_NUM = 12,
    parameter int unsigned OW_NUM  = 3
) (
    input logic clk,
    input logic rst_n,

    input logic enable_i,
    input logic es_tx_req_i,
    input logic es_tx_fs_req_i,

    output logic                     dcc_add_req_o,
    output logic               [3:0] dcc_add_index_o,
    input  fzo_pkg::fzo_byte_t       dcc_add_data_i,
    output logic                     ow_add_req_o,
    output logic               [1:0] ow_add_index_o,
    input  fzo_pkg::fzo_byte_t       ow_add_data_i,

    output fzo_pkg::fzo_byte_t [DCC_NUM-1:0] dcc_byte_o,
    output fzo_pkg::fzo_byte_t [ OW_NUM-1:0] ow_byte_o
);

  import fzo_pkg::*;

  localparam int unsigned WORD_NUM = STS_NUM / LANE_NUM;
  localparam int unsigned ROW_SOH_DCC = 2;
  localparam int unsigned ROW_LOH_DCC = 5;
  localparam int unsigned ROW_LOH_LAST = 7;
  localparam int unsigned ROW_E1 = 1;
  localparam int unsigned ROW_E2 = 8;
  localparam int unsigned LOH_DCC_BASE = 3;
  localparam int unsigned OW_E2 = 2;

  // ===========================================================================
  // Position of the next request
  // ===========================================================================

  // The position is known only from the first frame request after reset,
  // because the system timing keeps running through a core reset.
  logic          known_q;
  fzo_row_t      row_q;
  fzo_col_t      col_q;
  fzo_word_idx_t word_q;
  logic          req_other;

  assign req_other = es_tx_req_i && !es_tx_fs_req_i && known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 1'b0;
      row_q   <= '0;
      col_q   <= '0;
      word_q  <= '0;
    end else if (es_tx_fs_req_i) begin
      known_q <= 1'b1;
      row_q   <= '0;
      col_q   <= '0;
      word_q  <= WORD_W'(1);
    end else if (es_tx_req_i) begin
      if (word_q != WORD_W'(WORD_NUM - 1)) begin
        word_q <= word_q + WORD_W'(1);
      end else begin
        word_q <= '0;
        if (col_q != COL_W'(COL_NUM - 1)) begin
          col_q <= col_q + COL_W'(1);
        end else begin
          col_q <= '0;
          row_q <= (row_q == ROW_W'(ROW_NUM - 1)) ? '0 : row_q + ROW_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic       head;
  logic       dcc_pos;
  logic [3:0] dcc_index;
  logic       ow_pos;
  logic [1:0] ow_index;

  assign head = (word_q == '0) && (col_q < COL_W'(TOH_COL_NUM));

  always_comb begin
    dcc_pos   = 1'b0;
    dcc_index = '0;
    ow_pos    = 1'b0;
    ow_index  = '0;
    if (row_q == ROW_W'(ROW_SOH_DCC)) begin
      dcc_pos   = head;
      dcc_index = 4'(col_q);
    end else if (row_q >= ROW_W'(ROW_LOH_DCC) && row_q <= ROW_W'(ROW_LOH_LAST)) begin
      dcc_pos   = head;
      dcc_index = 4'(LOH_DCC_BASE) + 4'(row_q - ROW_W'(ROW_LOH_DCC)) * 4'd3 + 4'(col_q);
    end else if (row_q == ROW_W'(ROW_E1)) begin
      ow_pos   = head && (col_q != '0);
      ow_index = 2'(col_q - COL_W'(1));
    end else if (row_q == ROW_W'(ROW_E2)) begin
      ow_pos   = head && (col_q == COL_W'(2));
      ow_index = 2'(OW_E2);
    end
  end

  assign dcc_add_req_o   = enable_i && req_other && dcc_pos;
  assign dcc_add_index_o = dcc_index;
  assign ow_add_req_o    = enable_i && req_other && ow_pos;
  assign ow_add_index_o  = ow_index;

  // ===========================================================================
  // Returned bytes
  // ===========================================================================

  logic [ADD_LAT-1:0]      dcc_wait_q;
  logic [ADD_LAT-1:0][3:0] dcc_wait_index_q;
  logic [ADD_LAT-1:0]      ow_wait_q;
  logic [ADD_LAT-1:0][1:0] ow_wait_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcc_wait_q       <= '0;
      dcc_wait_index_q <= '0;
      ow_wait_q        <= '0;
      ow_wait_index_q  <= '0;
    end else begin
      dcc_wait_q       <= {dcc_wait_q[ADD_LAT-2:0], dcc_add_req_o};
      dcc_wait_index_q <= {dcc_wait_index_q[ADD_LAT-2:0], dcc_add_index_o};
      ow_wait_q        <= {ow_wait_q[ADD_LAT-2:0], ow_add_req_o};
      ow_wait_index_q  <= {ow_wait_index_q[ADD_LAT-2:0], ow_add_index_o};
    end
  end

  fzo_byte_t [DCC_NUM-1:0] dcc_q;
  fzo_byte_t [ OW_NUM-1:0] ow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcc_q <= '1;
      ow_q  <= '1;
    end else begin
      if (dcc_wait_q[ADD_LAT-1]) begin
        dcc_q[dcc_wait_index_q[ADD_LAT-1]] <= dcc_add_data_i;
      end
      if (ow_wait_q[ADD_LAT-1]) begin
        ow_q[ow_wait_index_q[ADD_LAT-1]] <= ow_add_data_i;
      end
    end
  end

  assign dcc_byte_o = dcc_q;
  assign ow_byte_o  = ow_q;

endmodule
