// =============================================================================
// fzo_tx_lpg_flags.sv : posted clears and J2 buffer selects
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
    input  logic [        4:0] take_k_i,

    // J2 select of the cycle-1 tributary and its swap
    output logic swap_pend_o,
    output logic sel_o,
    input  logic swap_i,

    // commit sequence
    input  logic               commit_clr_i,
    input  logic               commit_set_i,
    input  logic [WORD_AW-1:0] commit_word_i,
    input  logic [        4:0] commit_k_i,
    output logic               commit_sel_o
);

  localparam int unsigned K_NUM = TRIB_PER_STS;
  localparam int unsigned STS3_WORDS = WORDS / 3;

  logic [K_NUM-1:0]            pend_q  [WORDS];
  logic [K_NUM-1:0]            swap_q  [WORDS];
  logic [K_NUM-1:0]            sel_q   [WORDS];

  // ===========================================================================
  // Clear decode
  // ===========================================================================

  logic [WORDS-1:0][K_NUM-1:0] clr_hit;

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

  always_comb begin
    clr_hit = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (lpi_clr_i.valid && (32'(lpi_clr_i.slot) == 4 * w + LANE)) begin
        clr_hit[w] = clr_hit[w] | clr_mask(lpi_clr_i.kind, lpi_clr_i.group);
      end
      if (hpi_clr_i.valid && (hpi_clr_i.kind == CLR_STS3)) begin
        for (int r = 0; r < 3; r++) begin
          if (32'(hpi_clr_i.slot) + r * STS3_WORDS * 4 == 4 * w + LANE) begin
            clr_hit[w] = '1;
          end
        end
      end else if (hpi_clr_i.valid && (32'(hpi_clr_i.slot) == 4 * w + LANE)) begin
        clr_hit[w] = clr_hit[w] | clr_mask(hpi_clr_i.kind, hpi_clr_i.group);
      end
    end
  end

  // ===========================================================================
  // Flag files
  // ===========================================================================

  assign pend_o       = pend_q[rd_word_i][rd_k_i];
  assign swap_pend_o  = swap_q[take_word_i][take_k_i];
  assign sel_o        = sel_q[take_word_i][take_k_i];
  assign commit_sel_o = sel_q[commit_word_i][commit_k_i];

  // A datapath swap and a commit clear may meet, and both leave the swap clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) begin
        pend_q[w] <= '0;
        swap_q[w] <= '0;
        sel_q[w]  <= '0;
      end
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        for (int i = 0; i < K_NUM; i++) begin
          if (clr_hit[w][i]) begin
            pend_q[w][i] <= 1'b1;
          end else if (take_i && (32'(take_word_i) == w) && (32'(take_k_i) == i)) begin
            pend_q[w][i] <= 1'b0;
          end
        end
      end

      if (swap_i) begin
        swap_q[take_word_i][take_k_i] <= 1'b0;
        sel_q[take_word_i][take_k_i]  <= !sel_q[take_word_i][take_k_i];
      end
      if (commit_clr_i) begin
        swap_q[commit_word_i][commit_k_i] <= 1'b0;
      end else if (commit_set_i) begin
        swap_q[commit_word_i][commit_k_i] <= 1'b1;
      end
    end
  end

endmodule
