// =============================================================================
// fzo_tx_lpg_flags.sv : posted structure clears of one lane
// =============================================================================

module fzo_tx_lpg_flags
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM = 192,
    parameter  int unsigned LANE    = 0,
    localparam int unsigned WORDS   = STS_NUM / LANE_NUM,
    localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    input fzo_clr_t lpi_clr_i,
    input fzo_clr_t hpi_clr_i,

    // pending clear, read in cycle 0 and taken by the decision in cycle 1
    input  logic [WORD_AW-1:0] rd_word_i,
    input  logic [        4:0] rd_k_i,
    output logic               pend_o,
    input  logic               take_i,
    input  logic [WORD_AW-1:0] take_word_i,
    input  logic [        4:0] take_k_i
);

  localparam int unsigned K_NUM = TRIB_PER_STS;
  localparam int unsigned STS3_WORDS = WORDS / 3;

  // A clear marks up to 84 tributaries in one cycle, so these bits stay in
  // flops, one vector of a slot's tributaries per word
  logic [K_NUM-1:0] pend_q[WORDS];

  // ===========================================================================
  // Clear decode
  // ===========================================================================

  function automatic logic [K_NUM-1:0] clr_mask(fzo_clr_kind_e kind, logic [2:0] group);
    logic [K_NUM-1:0] mask;
    mask = '0;
    if (kind == CLR_VTG) begin
      for (int m = 0; m < 4; m++) begin
        if (32'(group) * 4 + m < K_NUM) begin
          mask[32'(group)*4+m] = 1'b1;
        end
      end
    end else begin
      mask = '1;
    end
    return mask;
  endfunction

  logic               lpi_hit;
  logic [WORD_AW-1:0] lpi_word;
  logic [  K_NUM-1:0] lpi_mask;
  logic               hpi_hit;
  logic               hpi_sts3;
  logic [WORD_AW-1:0] hpi_word;
  logic [  K_NUM-1:0] hpi_mask;
  logic [  K_NUM-1:0] take_mask;

  assign lpi_hit   = lpi_clr_i.valid && (32'(lpi_clr_i.slot) % LANE_NUM == LANE);
  assign lpi_word  = WORD_AW'(32'(lpi_clr_i.slot) / LANE_NUM);
  assign lpi_mask  = clr_mask(lpi_clr_i.kind, lpi_clr_i.group);

  // CLR_STS3 names the group's first slot and covers its three members
  assign hpi_sts3  = hpi_clr_i.kind == CLR_STS3;
  assign hpi_hit   = hpi_clr_i.valid && (32'(hpi_clr_i.slot) % LANE_NUM == LANE);
  assign hpi_word  = WORD_AW'(32'(hpi_clr_i.slot) / LANE_NUM);
  assign hpi_mask  = hpi_sts3 ? '1 : clr_mask(hpi_clr_i.kind, hpi_clr_i.group);

  assign take_mask = take_i ? K_NUM'(1) << take_k_i : '0;

  // ===========================================================================
  // Flag file
  // ===========================================================================

  logic [WORDS-1:0][K_NUM-1:0] pend_set;
  logic [WORDS-1:0]            pend_en;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      pend_set[w] = '0;
      if (lpi_hit && 32'(lpi_word) == w) begin
        pend_set[w] = pend_set[w] | lpi_mask;
      end
      if (hpi_hit && (32'(hpi_word) == w || (hpi_sts3 && (32'(hpi_word) + STS3_WORDS == w ||
          32'(hpi_word) + 2 * STS3_WORDS == w)))) begin
        pend_set[w] = pend_set[w] | hpi_mask;
      end
      pend_en[w] = (pend_set[w] != '0) || (take_i && 32'(take_word_i) == w);
    end
  end

  assign pend_o = pend_q[rd_word_i][rd_k_i];

  // A clear and a take of the same tributary leave the clear pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) begin
        pend_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        if (pend_en[w]) begin
          pend_q[w] <= pend_set[w] | (pend_q[w] & ~((32'(take_word_i) == w) ? take_mask : '0));
        end
      end
    end
  end

endmodule
