// =============================================================================
// fzo_tx_scr.sv : transmit frame scrambler and B1 parity
// =============================================================================

module fzo_tx_scr (
    input logic clk,
    input logic rst_n,

    input logic cfg_scr_off_i,

    input logic               valid_i,
    input logic               fs_i,
    input logic               scr_start_i,
    input logic               clear_text_i,
    input fzo_pkg::fzo_data_t data_i,

    output logic               line_tx_valid_o,
    output fzo_pkg::fzo_data_t line_tx_data_o,
    output fzo_pkg::fzo_byte_t b1_o
);

  import fzo_pkg::*;

  localparam int unsigned SCR_W = 7;
  localparam logic [SCR_W-1:0] SCR_SEED = 7'h7F;

  // 32 key bits from one state, first bit in bit 31
  function automatic fzo_data_t scr_key(logic [SCR_W-1:0] state);
    logic      [SCR_W-1:0] s;
    fzo_data_t             key;
    s = state;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      key[i] = s[SCR_W-1];
      s      = {s[SCR_W-2:0], s[SCR_W-1] ^ s[SCR_W-2]};
    end
    return key;
  endfunction

  function automatic logic [SCR_W-1:0] scr_advance(logic [SCR_W-1:0] state);
    logic [SCR_W-1:0] s;
    s = state;
    for (int i = 0; i < DATA_W; i++) begin
      s = {s[SCR_W-2:0], s[SCR_W-1] ^ s[SCR_W-2]};
    end
    return s;
  endfunction

  function automatic fzo_byte_t byte_parity(fzo_data_t word);
    return word[31:24] ^ word[23:16] ^ word[15:8] ^ word[7:0];
  endfunction

  // ===========================================================================
  // Scrambler
  // ===========================================================================

  logic      [SCR_W-1:0] state_q;
  logic      [SCR_W-1:0] state;
  fzo_data_t             key;
  logic                  valid_q;
  logic                  fs_q;
  fzo_data_t             data_q;

  assign state = scr_start_i ? SCR_SEED : state_q;
  assign key   = (clear_text_i || cfg_scr_off_i) ? '0 : scr_key(state);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCR_SEED;
    end else if (valid_i) begin
      state_q <= scr_advance(state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      fs_q    <= 1'b0;
      data_q  <= '0;
    end else begin
      valid_q <= valid_i;
      fs_q    <= valid_i && fs_i;
      if (valid_i) begin
        data_q <= data_i ^ key;
      end
    end
  end

  assign line_tx_valid_o = valid_q;
  assign line_tx_data_o  = valid_q ? data_q : '0;

  // ===========================================================================
  // B1 over the scrambled output
  // ===========================================================================

  fzo_byte_t bip_q;
  fzo_byte_t b1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_q <= '0;
      b1_q  <= '0;
    end else if (valid_q) begin
      bip_q <= (fs_q ? '0 : bip_q) ^ byte_parity(data_q);
      if (fs_q) begin
        b1_q <= bip_q;
      end
    end
  end

  assign b1_o = b1_q;

endmodule
