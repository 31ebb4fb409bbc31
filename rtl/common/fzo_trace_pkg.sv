// =============================================================================
// fzo_trace_pkg.sv : path trace machine state and CRC-7
// =============================================================================

package fzo_trace_pkg;

  import fzo_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned MSG_LONG = 64;
  localparam int unsigned MSG_SHORT = 16;
  localparam int unsigned MSG_POS_W = $clog2(MSG_LONG);
  localparam int unsigned MSG_CNT_W = 2;
  localparam int unsigned ZERO_CNT_W = 3;
  localparam int unsigned CRC7_W = 7;

  localparam logic [MSG_CNT_W-1:0] MSG_PERSIST = 2'd3;
  localparam logic [ZERO_CNT_W-1:0] ZERO_PERSIST = 3'd5;
  localparam logic [CRC7_W-1:0] CRC7_POLY = 7'h09;
  localparam fzo_byte_t TRACE_CR = 8'h0D;
  localparam fzo_byte_t TRACE_LF = 8'h0A;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Trace state kept in a path or tributary record. The message bytes live
  // in the trace memory.
  typedef struct packed {
    logic                  long_fmt;
    logic                  aligned;
    logic [MSG_POS_W-1:0]  pos;
    logic                  prev_cr;
    logic                  match;
    logic [MSG_CNT_W-1:0]  cnt;
    logic                  ok;
    logic [ZERO_CNT_W-1:0] zero;
    logic                  ref_acc;
    logic                  rx_diff;
    logic                  acc_diff;
    logic                  new_diff;
    logic [CRC7_W-1:0]     crc;
    logic [CRC7_W-1:0]     crc_rx;
  } fzo_trace_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // CRC-7 of G.707, one byte MSB first
  function automatic logic [CRC7_W-1:0] crc7_byte(logic [CRC7_W-1:0] crc, fzo_byte_t data);
    logic [CRC7_W-1:0] c;
    logic              f;
    c = crc;
    for (int i = BYTE_W - 1; i >= 0; i--) begin
      f = c[CRC7_W-1] ^ data[i];
      c = {c[CRC7_W-2:0], 1'b0} ^ (f ? CRC7_POLY : '0);
    end
    return c;
  endfunction

endpackage
