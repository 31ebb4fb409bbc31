// =============================================================================
// fzo_dcpm_trib_find.sv : lowest tributary with a masked change
// =============================================================================

module fzo_dcpm_trib_find
  import fzo_pkg::*;
#(
    parameter int unsigned TRIB_NUM = 5376
) (
    input logic clk,
    input logic rst_n,

    input logic [TRIB_NUM-1:0] leaf_i,

    output logic      next_valid_o,
    output fzo_trib_t next_trib_o
);

  localparam int unsigned WORD_NUM = (TRIB_NUM + 31) / 32;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUP_NUM = (WORD_NUM + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUP_NUM);

  // ===========================================================================
  // Words of 32 tributaries
  // ===========================================================================

  logic [   WORD_NUM-1:0]      word_any_q;
  logic [   WORD_NUM-1:0][4:0] word_bit_q;
  logic [32*WORD_NUM-1:0]      leaf_words;

  // The 12-slot line ends halfway through its last word
  assign leaf_words = (32 * WORD_NUM)'(leaf_i);

  for (genvar w = 0; w < WORD_NUM; w++) begin : g_word
    logic [31:0] bits;
    logic [ 4:0] lowest;

    assign bits = leaf_words[32*w+:32];

    always_comb begin
      lowest = '0;
      for (int i = 31; i >= 0; i--) begin
        if (bits[i]) begin
          lowest = 5'(i);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_any_q[w] <= 1'b0;
        word_bit_q[w] <= '0;
      end else begin
        word_any_q[w] <= |bits;
        word_bit_q[w] <= lowest;
      end
    end
  end

  // ===========================================================================
  // Groups of eight words
  // ===========================================================================

  logic [GROUP_NUM-1:0]      group_any_q;
  logic [GROUP_NUM-1:0][7:0] group_pos_q;

  for (genvar g = 0; g < GROUP_NUM; g++) begin : g_group
    logic       any;
    logic [7:0] pos;

    always_comb begin
      any = 1'b0;
      pos = '0;
      for (int k = GROUP_SIZE - 1; k >= 0; k--) begin
        if ((g * GROUP_SIZE + k < WORD_NUM) && word_any_q[g*GROUP_SIZE+k]) begin
          any = 1'b1;
          pos = {3'(k), word_bit_q[g*GROUP_SIZE+k]};
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_any_q[g] <= 1'b0;
        group_pos_q[g] <= '0;
      end else begin
        group_any_q[g] <= any;
        group_pos_q[g] <= pos;
      end
    end
  end

  // ===========================================================================
  // Lowest group
  // ===========================================================================

  logic               any;
  logic [GROUP_W-1:0] group;

  always_comb begin
    any   = 1'b0;
    group = '0;
    for (int g = GROUP_NUM - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        any   = 1'b1;
        group = GROUP_W'(g);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_o <= 1'b0;
      next_trib_o  <= '0;
    end else begin
      next_valid_o <= any;
      next_trib_o  <= TRIB_W'({group, group_pos_q[group]});
    end
  end

endmodule
