// =============================================================================
// fzo_trace_check.sv : trace compare, acceptance and TIM
// =============================================================================

module fzo_trace_check
  import fzo_pkg::*;
  import fzo_trace_pkg::*;
(
    input logic                       valid_i,
    input logic                       tim_en_i,
    input logic                       tim_i,
    input fzo_trace_t                 trc_i,
    input logic                       store_i,
    input logic       [MSG_POS_W-1:0] at_i,
    input logic                       end_i,
    input logic                       crc_bad_i,
    input fzo_byte_t                  byte_i,
    input fzo_byte_t                  exp_i,
    input fzo_byte_t                  acc_i,
    input fzo_byte_t                  cand_i,

    output fzo_trace_t trc_o,
    output logic       tim_o,
    output logic       swap_o,
    output logic       change_o
);

  // ===========================================================================
  // Byte compare
  // ===========================================================================

  logic      first;
  fzo_byte_t ref_byte;
  logic      same;
  logic      rx_diff;
  logic      acc_diff;
  logic      new_diff;

  // After a swap the previous message sits in the accepted buffer
  assign ref_byte = trc_i.ref_acc ? acc_i : cand_i;
  assign first    = at_i == '0;
  assign same     = byte_i == ref_byte && (first || trc_i.match);
  assign rx_diff  = byte_i != exp_i || (!first && trc_i.rx_diff);
  assign acc_diff = acc_i != exp_i || (!first && trc_i.acc_diff);
  assign new_diff = byte_i != acc_i || (!first && trc_i.new_diff);

  // ===========================================================================
  // Message count, acceptance and TIM
  // ===========================================================================

  logic accept;

  always_comb begin
    trc_o    = trc_i;
    tim_o    = tim_i;
    accept   = 1'b0;
    swap_o   = 1'b0;
    change_o = 1'b0;

    if (valid_i && store_i) begin
      trc_o.match    = same;
      trc_o.rx_diff  = rx_diff;
      trc_o.acc_diff = acc_diff;
      trc_o.new_diff = new_diff;
    end

    if (valid_i && end_i && !crc_bad_i) begin
      if (trc_i.cnt == '0 || !same) begin
        trc_o.cnt = MSG_CNT_W'(1);
      end else if (trc_i.cnt != MSG_PERSIST) begin
        trc_o.cnt = trc_i.cnt + MSG_CNT_W'(1);
      end
      accept = trc_o.cnt == MSG_PERSIST;
    end

    if (valid_i && end_i) begin
      swap_o        = accept;
      change_o      = accept && (!trc_i.ok || new_diff);
      trc_o.ref_acc = accept;
      trc_o.ok      = trc_i.ok || accept;
    end

    // TIM off is applied at once, TIM on waits for a message boundary
    if (valid_i && !tim_en_i) begin
      tim_o = 1'b0;
    end else if (valid_i && end_i) begin
      tim_o = accept ? rx_diff : trc_i.ok && acc_diff;
    end
  end

endmodule
