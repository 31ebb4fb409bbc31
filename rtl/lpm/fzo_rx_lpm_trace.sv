// =============================================================================
// fzo_rx_lpm_trace.sv : J2 compare, acceptance and TIM of one byte
// =============================================================================

module fzo_rx_lpm_trace
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
(
    input logic                        j2_i,
    input logic                        tim_en_i,
    input lpm_rec_t                    rec_i,
    input logic                        store_i,
    input logic      [TRACE_POS_W-1:0] at_i,
    input logic                        end_i,
    input logic                        crc_bad_i,
    input fzo_byte_t                   byte_i,
    input fzo_byte_t                   exp_i,
    input fzo_byte_t                   acc_i,
    input fzo_byte_t                   cand_i,

    output lpm_rec_t rec_o,
    output logic     swap_o,
    output logic     change_o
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
  assign ref_byte = rec_i.j2_ref_acc ? acc_i : cand_i;
  assign first    = at_i == '0;
  assign same     = byte_i == ref_byte && (first || rec_i.j2_match);
  assign rx_diff  = byte_i != exp_i || (!first && rec_i.j2_rx_diff);
  assign acc_diff = acc_i != exp_i || (!first && rec_i.j2_acc_diff);
  assign new_diff = byte_i != acc_i || (!first && rec_i.j2_new_diff);

  // ===========================================================================
  // Message count, acceptance and TIM
  // ===========================================================================

  logic accept;

  always_comb begin
    rec_o    = rec_i;
    accept   = 1'b0;
    swap_o   = 1'b0;
    change_o = 1'b0;

    if (j2_i && store_i) begin
      rec_o.j2_match    = same;
      rec_o.j2_rx_diff  = rx_diff;
      rec_o.j2_acc_diff = acc_diff;
      rec_o.j2_new_diff = new_diff;
    end

    if (j2_i && end_i && !crc_bad_i) begin
      if (rec_i.j2_cnt == '0 || !same) begin
        rec_o.j2_cnt = J2_CNT_W'(1);
      end else if (rec_i.j2_cnt != J2_PERSIST) begin
        rec_o.j2_cnt = rec_i.j2_cnt + J2_CNT_W'(1);
      end
      accept = rec_o.j2_cnt == J2_PERSIST;
    end

    if (j2_i && end_i) begin
      swap_o           = accept;
      change_o         = accept && (!rec_i.j2_ok || new_diff);
      rec_o.j2_ref_acc = accept;
      rec_o.j2_ok      = rec_i.j2_ok || accept;
    end

    // TIM off is applied at once, TIM on waits for a message boundary
    if (j2_i && !tim_en_i) begin
      rec_o.def.tim = 1'b0;
    end else if (j2_i && end_i) begin
      rec_o.def.tim = accept ? rx_diff : rec_i.j2_ok && acc_diff;
    end
  end

endmodule
