// =============================================================================
// fzo_dcpm_pkg.sv : correlator error-rate and persistence rules
// =============================================================================

package fzo_dcpm_pkg;

  localparam int unsigned BER_BLOCK_W = 26;
  localparam int unsigned BER_COUNT_W = 10;
  localparam int unsigned BER_SUM_W = 13;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned SIZE_NUM = 3;
  localparam int unsigned LO_COUNT_W = 9;
  localparam int unsigned LO_SUM_W = 12;

  typedef enum logic [1:0] {
    BER_B3 = 2'd0,
    BER_B2 = 2'd1,
    BER_V5 = 2'd2
  } ber_kind_e;

  typedef struct packed {
    logic [BER_BLOCK_W-1:0] block;
    logic [BER_SUM_W-1:0]   set;
    logic [BER_SUM_W-1:0]   clear;
  } ber_rule_t;

  // ===========================================================================
  // Window rules
  // ===========================================================================

  // Block length in system frames and window thresholds per x. The B3 and B2
  // SET and CLR are half and a quarter of the sum settled at a ratio of
  // 10^-x, and at least 32 and 16, which separates 10^-x from 10^-(x+1).
  function automatic ber_rule_t ber_rule(ber_kind_e kind, int unsigned sts_num, logic [3:0] x);
    logic [3:0] xc;
    xc = (x < 4'd3) ? 4'd3 : ((x > 4'd9) ? 4'd9 : x);
    if (kind == BER_B3) begin
      case (xc)
        4'd3:    return '{block: 26'd3, set: 13'd37, clear: 13'd18};
        4'd4:    return '{block: 26'd14, set: 13'd32, clear: 13'd16};
        4'd5:    return '{block: 26'd129, set: 13'd32, clear: 13'd16};
        4'd6:    return '{block: 26'd1278, set: 13'd32, clear: 13'd16};
        4'd7:    return '{block: 26'd12772, set: 13'd32, clear: 13'd16};
        4'd8:    return '{block: 26'd127715, set: 13'd32, clear: 13'd16};
        default: return '{block: 26'd1277140, set: 13'd32, clear: 13'd16};
      endcase
    end else if (kind == BER_V5) begin
      return ber_rule_v5(2'd0, x);
    end
    return ber_rule_b2(sts_num, xc);
  endfunction

  // B2 rules per slot count
  function automatic ber_rule_t ber_rule_b2(int unsigned sts_num, logic [3:0] xc);
    case (sts_num)
      12: begin
        case (xc)
          4'd3:    return '{block: 26'd1, set: 13'd153, clear: 13'd76};
          4'd4:    return '{block: 26'd1, set: 13'd32, clear: 13'd16};
          4'd5:    return '{block: 26'd10, set: 13'd32, clear: 13'd16};
          4'd6:    return '{block: 26'd104, set: 13'd32, clear: 13'd16};
          4'd7:    return '{block: 26'd1040, set: 13'd32, clear: 13'd16};
          4'd8:    return '{block: 26'd10404, set: 13'd32, clear: 13'd16};
          default: return '{block: 26'd104037, set: 13'd32, clear: 13'd16};
        endcase
      end
      24: begin
        case (xc)
          4'd3:    return '{block: 26'd1, set: 13'd306, clear: 13'd153};
          4'd4:    return '{block: 26'd1, set: 13'd56, clear: 13'd28};
          4'd5:    return '{block: 26'd5, set: 13'd32, clear: 13'd16};
          4'd6:    return '{block: 26'd52, set: 13'd32, clear: 13'd16};
          4'd7:    return '{block: 26'd520, set: 13'd32, clear: 13'd16};
          4'd8:    return '{block: 26'd5202, set: 13'd32, clear: 13'd16};
          default: return '{block: 26'd52018, set: 13'd32, clear: 13'd16};
        endcase
      end
      48: begin
        case (xc)
          4'd3:    return '{block: 26'd1, set: 13'd613, clear: 13'd306};
          4'd4:    return '{block: 26'd1, set: 13'd113, clear: 13'd56};
          4'd5:    return '{block: 26'd3, set: 13'd36, clear: 13'd18};
          4'd6:    return '{block: 26'd26, set: 13'd32, clear: 13'd16};
          4'd7:    return '{block: 26'd260, set: 13'd32, clear: 13'd16};
          4'd8:    return '{block: 26'd2601, set: 13'd32, clear: 13'd16};
          default: return '{block: 26'd26009, set: 13'd32, clear: 13'd16};
        endcase
      end
      // 192 slots, the only other size that fzo_dcpm_ber accepts
      default: begin
        case (xc)
          4'd3:    return '{block: 26'd1, set: 13'd2454, clear: 13'd1227};
          4'd4:    return '{block: 26'd1, set: 13'd454, clear: 13'd227};
          4'd5:    return '{block: 26'd1, set: 13'd48, clear: 13'd24};
          4'd6:    return '{block: 26'd7, set: 13'd34, clear: 13'd17};
          4'd7:    return '{block: 26'd65, set: 13'd32, clear: 13'd16};
          4'd8:    return '{block: 26'd650, set: 13'd32, clear: 13'd16};
          default: return '{block: 26'd6502, set: 13'd32, clear: 13'd16};
        endcase
      end
    endcase
  endfunction

  // V5 blocks are whole multiframes of the tributary's own size: 416, 560 and
  // 1,712 bits per BIP-2 parity bit for size 0 (VT1.5), 1 (VT2) and 2 (VT6).
  // BIP-2 of a VT6 is near saturation at 10^-3, where 10^-4 still settles
  // near 18, so its clear threshold at x = 3 is 24.
  function automatic ber_rule_t ber_rule_v5(logic [1:0] size, logic [3:0] x);
    logic [3:0] xc;
    xc = (x < 4'd3) ? 4'd3 : ((x > 4'd9) ? 4'd9 : x);
    if (size == 2'd1) begin
      case (xc)
        4'd3:    return '{block: 26'd48, set: 13'd32, clear: 13'd16};
        4'd4:    return '{block: 26'd300, set: 13'd32, clear: 13'd16};
        4'd5:    return '{block: 26'd2872, set: 13'd32, clear: 13'd16};
        4'd6:    return '{block: 26'd28588, set: 13'd32, clear: 13'd16};
        4'd7:    return '{block: 26'd285732, set: 13'd32, clear: 13'd16};
        4'd8:    return '{block: 26'd2857160, set: 13'd32, clear: 13'd16};
        default: return '{block: 26'd28571444, set: 13'd32, clear: 13'd16};
      endcase
    end else if (size == 2'd2) begin
      case (xc)
        4'd3:    return '{block: 26'd32, set: 13'd32, clear: 13'd24};
        4'd4:    return '{block: 26'd112, set: 13'd32, clear: 13'd16};
        4'd5:    return '{block: 26'd952, set: 13'd32, clear: 13'd16};
        4'd6:    return '{block: 26'd9360, set: 13'd32, clear: 13'd16};
        4'd7:    return '{block: 26'd93472, set: 13'd32, clear: 13'd16};
        4'd8:    return '{block: 26'd934596, set: 13'd32, clear: 13'd16};
        default: return '{block: 26'd9345812, set: 13'd32, clear: 13'd16};
      endcase
    end
    case (xc)
      4'd3:    return '{block: 26'd56, set: 13'd32, clear: 13'd16};
      4'd4:    return '{block: 26'd400, set: 13'd32, clear: 13'd16};
      4'd5:    return '{block: 26'd3864, set: 13'd32, clear: 13'd16};
      4'd6:    return '{block: 26'd38476, set: 13'd32, clear: 13'd16};
      4'd7:    return '{block: 26'd384632, set: 13'd32, clear: 13'd16};
      4'd8:    return '{block: 26'd3846168, set: 13'd32, clear: 13'd16};
      default: return '{block: 26'd38461552, set: 13'd32, clear: 13'd16};
    endcase
  endfunction

  // ===========================================================================
  // Window steps
  // ===========================================================================

  function automatic logic [BER_SUM_W-1:0] ber_close(logic [BER_SUM_W-1:0] sum,
                                                     logic [BER_COUNT_W-1:0] count);
    return sum - (sum >> 3) + BER_SUM_W'(count);
  endfunction

  function automatic logic ber_judge(logic [BER_SUM_W-1:0] sum, logic state,
                                     logic [BER_SUM_W-1:0] set, logic [BER_SUM_W-1:0] clear);
    if (sum >= set) begin
      return 1'b1;
    end else if (sum < clear) begin
      return 1'b0;
    end
    return state;
  endfunction

  function automatic logic [BER_COUNT_W-1:0] ber_add(logic [BER_COUNT_W-1:0] count,
                                                     logic [BER_COUNT_W-1:0] amount);
    logic [BER_COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[BER_COUNT_W] ? '1 : sum[BER_COUNT_W-1:0];
  endfunction

  // ===========================================================================
  // Persistence
  // ===========================================================================

  function automatic logic [3:0] degm_clamp(logic [3:0] degm);
    return (degm < 4'd2) ? 4'd2 : ((degm > 4'd10) ? 4'd10 : degm);
  endfunction

  // The run counts evaluations that disagree with the state and restarts on
  // one that agrees. The state flips when the run reaches the length given
  // for the new state.
  function automatic logic [RUN_W:0] persist_step(logic [RUN_W-1:0] run, logic state, logic bad,
                                                  logic [RUN_W-1:0] set_len,
                                                  logic [RUN_W-1:0] clear_len);
    logic [RUN_W-1:0] length;
    length = state ? clear_len : set_len;
    if (bad == state) begin
      return {RUN_W'(0), state};
    end else if (run + 1'b1 >= length) begin
      return {RUN_W'(0), bad};
    end
    return {run + 1'b1, state};
  endfunction

endpackage
