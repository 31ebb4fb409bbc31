// =============================================================================
// fzo_trace_frame.sv : trace byte alignment and CRC-7
// =============================================================================

module fzo_trace_frame
  import fzo_pkg::*;
  import fzo_trace_pkg::*;
(
    input fzo_trace_t trc_i,
    input fzo_byte_t  byte_i,
    input logic       long_i,
    input logic       crc_check_i,

    output fzo_trace_t                 trc_o,
    output logic                       store_o,
    output logic       [MSG_POS_W-1:0] at_o,
    output logic                       end_o,
    output logic                       crc_bad_o
);

  logic                 crlf;
  logic [MSG_POS_W-1:0] next;
  logic [   CRC7_W-1:0] crc;

  always_comb begin
    trc_o     = trc_i;
    store_o   = 1'b0;
    end_o     = 1'b0;
    at_o      = trc_i.pos;
    crc_bad_o = 1'b0;

    // format change restarts the framing
    if (trc_i.long_fmt != long_i) begin
      trc_o.long_fmt = long_i;
      trc_o.aligned  = 1'b0;
      trc_o.cnt      = '0;
      trc_o.prev_cr  = 1'b0;
    end

    // all-zeros byte count for the NIM unequipped rule
    if (byte_i != '0) begin
      trc_o.zero = '0;
    end else if (trc_o.zero != ZERO_PERSIST) begin
      trc_o.zero = trc_o.zero + ZERO_CNT_W'(1);
    end

    crlf = trc_o.prev_cr && byte_i == TRACE_LF;
    next = at_o + MSG_POS_W'(1);

    if (!long_i) begin
      // 16-byte format: the MSB marks position 0
      if (byte_i[7]) begin
        if (!(trc_o.aligned && trc_o.pos == '0)) begin
          trc_o.cnt = '0;
        end
        trc_o.aligned = 1'b1;
        at_o          = '0;
        store_o       = 1'b1;
      end else if (trc_o.aligned) begin
        if (trc_o.pos == '0) begin
          trc_o.aligned = 1'b0;
          trc_o.cnt     = '0;
        end else begin
          store_o = 1'b1;
        end
      end
      end_o = store_o && at_o == MSG_POS_W'(MSG_SHORT - 1);
      next  = (at_o + MSG_POS_W'(1)) & MSG_POS_W'(MSG_SHORT - 1);
    end else begin
      // 64-byte format: CR LF ends the message
      if (!trc_o.aligned) begin
        if (crlf) begin
          trc_o.aligned = 1'b1;
          trc_o.cnt     = '0;
          next          = '0;
        end
      end else begin
        store_o = 1'b1;
        if (at_o == MSG_POS_W'(MSG_LONG - 1)) begin
          if (crlf) begin
            end_o = 1'b1;
          end else begin
            trc_o.aligned = 1'b0;
            trc_o.cnt     = '0;
          end
        end else if (crlf) begin
          trc_o.cnt = '0;
          next      = '0;
        end
      end
    end
    trc_o.prev_cr = byte_i == TRACE_CR;

    if (store_o || trc_o.aligned) begin
      trc_o.pos = next;
    end

    // CRC-7 over the message with the CRC bits of byte 0 taken as zero
    if (at_o == '0) begin
      crc = crc7_byte('0, {byte_i[7], 7'd0});
    end else begin
      crc = crc7_byte(trc_i.crc, byte_i);
    end
    if (store_o) begin
      trc_o.crc = crc;
      if (at_o == '0) begin
        trc_o.crc_rx = byte_i[CRC7_W-1:0];
      end
    end
    if (end_o && crc_check_i && crc != trc_o.crc_rx) begin
      crc_bad_o = 1'b1;
      trc_o.cnt = '0;
    end
  end

endmodule
