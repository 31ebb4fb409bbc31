// =============================================================================
// fzo_tx_hpoh_pkg.sv : transmit path overhead types and constants
// =============================================================================

// Nothing reads these constants until the transmit unit instantiates the
// stage, so the package waives unused parameters for itself.
// verilator lint_off UNUSEDPARAM
package fzo_tx_hpoh_pkg;

  import fzo_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned TRACE_LEN = 64;
  localparam int unsigned TRACE_SHORT = 16;
  localparam int unsigned TRACE_POS_W = $clog2(TRACE_LEN);
  localparam int unsigned TRACE_WORDS = TRACE_LEN / 4;
  localparam int unsigned TRACE_WORD_W = $clog2(TRACE_WORDS);
  localparam int unsigned CRC_W = 7;
  localparam fzo_byte_t J1_FIRST = 8'h80;
  // CRC-7 of the all-zero trace, byte 0 taken as J1_FIRST
  localparam logic [CRC_W-1:0] CRC_EMPTY = 7'h09;

  localparam int unsigned HOLD_W = 5;
  localparam logic [HOLD_W-1:0] HOLD_SDH = 5'd0;
  localparam logic [HOLD_W-1:0] HOLD_SONET = 5'd19;
  localparam logic [3:0] REI_MAX = 4'd8;
  localparam logic [2:0] ERDI_PAYLOAD = 3'b010;

  localparam fzo_byte_t C2_EQUIPPED = 8'h01;
  localparam fzo_byte_t BYTE_AIS = 8'hFF;
  localparam fzo_byte_t BYTE_UNEQ = 8'h00;

  // POH rows
  localparam logic [3:0] ROW_J1 = 4'd0;
  localparam logic [3:0] ROW_B3 = 4'd1;
  localparam logic [3:0] ROW_C2 = 4'd2;
  localparam logic [3:0] ROW_G1 = 4'd3;

  // Window map, sub-window word offsets
  localparam int unsigned SUB_AW = 15;
  localparam logic [SUB_AW-1:0] ADDR_STATUS = 15'h0000;
  localparam logic [SUB_AW-1:0] ADDR_CFG = 15'h0400;
  localparam logic [SUB_AW-1:0] ADDR_TRACE = 15'h1000;

  // ===========================================================================
  // Path configuration and records
  // ===========================================================================

  typedef struct packed {
    fzo_byte_t c2;
    logic      erdi_en;
    logic      j1_64;
    logic      term;
  } hpoh_cfg_t;

  localparam hpoh_cfg_t CFG_RESET = '{c2: C2_EQUIPPED, erdi_en: 1'b0, j1_64: 1'b0, term: 1'b0};

  typedef struct packed {logic [TRACE_POS_W-1:0] pos;} hpoh_j1_rec_t;

  typedef struct packed {
    logic [2:0]        held;
    logic [HOLD_W-1:0] count;
  } hpoh_g1_rec_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Message bits of trace word w as they enter the CRC-7. Byte 0 carries the
  // CRC itself, so it is left out, and bytes 1 to 15 lose their MSB.
  function automatic fzo_data_t crc7_mask(logic [1:0] w, fzo_data_t word);
    fzo_data_t m;
    m = word & 32'h7F7F_7F7F;
    if (w == 2'd0) begin
      m[31:24] = '0;
    end
    return m;
  endfunction

  // CRC-7 of a 16-byte message that holds word d at word w and zeros
  // elsewhere. The CRC starts from 0, so it is linear in the message and a
  // changed word moves it by the CRC of the difference.
  function automatic logic [CRC_W-1:0] crc7_word(logic [1:0] w, fzo_data_t d);
    logic      [CRC_W-1:0] c;
    fzo_byte_t             b;
    c = '0;
    for (int i = 0; i < TRACE_SHORT; i++) begin
      b = (i / 4 == int'(w)) ? d[DATA_W-1-8*(i%4)-:BYTE_W] : '0;
      c = fzo_trace_pkg::crc7_byte(c, b);
    end
    return c;
  endfunction

  // Reserved bits of the word are dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic hpoh_cfg_t cfg_from_word(fzo_data_t word);
    hpoh_cfg_t cfg;
    cfg.term    = word[0];
    cfg.j1_64   = word[1];
    cfg.erdi_en = word[2];
    cfg.c2      = word[15:8];
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic fzo_data_t cfg_to_word(hpoh_cfg_t cfg);
    return {16'h0, cfg.c2, 5'h0, cfg.erdi_en, cfg.j1_64, cfg.term};
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
