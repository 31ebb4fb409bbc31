// =============================================================================
// fzo_tx_toh_b2.sv : transmit B2 parity per STS-1
// =============================================================================

module fzo_tx_toh_b2 #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input  logic               [$clog2(STS_NUM/fzo_pkg::LANE_NUM)-1:0] rd_idx_i,
    output fzo_pkg::fzo_data_t                                         rd_parity_o,

    input logic                                                       acc_valid_i,
    input logic                                                       acc_clear_i,
    input logic                                                       acc_use_i,
    input logic               [$clog2(STS_NUM/fzo_pkg::LANE_NUM)-1:0] acc_idx_i,
    input fzo_pkg::fzo_data_t                                         acc_data_i
);

  import fzo_pkg::*;

  localparam int unsigned ENTRY_NUM = STS_NUM / LANE_NUM;

  // Lane l holds byte l of each word, so the parity word of entry w holds
  // slots 4w to 4w+3 with slot 4w in bits 31:24, as on the stream.
  fzo_data_t [ENTRY_NUM-1:0] running_q;
  fzo_data_t [ENTRY_NUM-1:0] finished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= '0;
      finished_q <= '0;
    end else if (acc_valid_i) begin
      if (acc_clear_i) begin
        finished_q[acc_idx_i] <= running_q[acc_idx_i];
        running_q[acc_idx_i]  <= '0;
      end else if (acc_use_i) begin
        running_q[acc_idx_i] <= running_q[acc_idx_i] ^ acc_data_i;
      end
    end
  end

  assign rd_parity_o = finished_q[rd_idx_i];

endmodule
