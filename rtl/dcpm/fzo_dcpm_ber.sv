// =============================================================================
// fzo_dcpm_ber.sv : SONET dEXC and dDEG sliding-window detectors
// =============================================================================

module fzo_dcpm_ber
  import fzo_pkg::*;
  import fzo_dcpm_pkg::*;
#(
    parameter  int unsigned STS_NUM  = 192,
    parameter  int unsigned CHAN_NUM = 256,
    parameter  int unsigned PORT_NUM = 4,
    parameter  bit          LINE     = 1'b0,
    localparam int unsigned INDEX_W  = (CHAN_NUM > 1) ? $clog2(CHAN_NUM) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic sys_frame_i,

    input logic [3:0] exc_x_i,
    input logic [3:0] deg_x_i,

    input logic [PORT_NUM-1:0]              inc_valid_i,
    input logic [PORT_NUM-1:0][INDEX_W-1:0] inc_chan_i,
    input logic [PORT_NUM-1:0][  CNT_W-1:0] inc_amount_i,
    input logic [CHAN_NUM-1:0]              clear_i,

    output logic [CHAN_NUM-1:0] exc_o,
    output logic [CHAN_NUM-1:0] deg_o
);

  localparam int unsigned COUNT_W = BER_COUNT_W;
  localparam int unsigned SUM_W = BER_SUM_W;
  localparam int unsigned DET_NUM = 2;
  localparam ber_kind_e KIND = LINE ? BER_B2 : BER_B3;
  localparam bit B2_SIZE = (STS_NUM == 12) || (STS_NUM == 24) || (STS_NUM == 48) || (STS_NUM == 192);

  if (LINE && !B2_SIZE) begin : g_size_check
    $error("fzo_dcpm_ber has no B2 rules for this slot count");
  end

  ber_rule_t [DET_NUM-1:0] rule_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_q <= '0;
    end else begin
      rule_q[0] <= ber_rule(KIND, STS_NUM, exc_x_i);
      rule_q[1] <= ber_rule(KIND, STS_NUM, deg_x_i);
    end
  end

  // ===========================================================================
  // Block timers
  // ===========================================================================

  logic [DET_NUM-1:0][BER_BLOCK_W-1:0] frames_q;
  logic [DET_NUM-1:0]                  block_end;
  logic [DET_NUM-1:0]                  judge_q;

  for (genvar d = 0; d < DET_NUM; d++) begin : g_timer
    assign block_end[d] = sys_frame_i && (frames_q[d] + 1'b1 >= rule_q[d].block);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frames_q[d] <= '0;
      end else if (sys_frame_i) begin
        frames_q[d] <= block_end[d] ? '0 : frames_q[d] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        judge_q[d] <= 1'b0;
      end else begin
        judge_q[d] <= block_end[d];
      end
    end
  end

  // ===========================================================================
  // Channel windows
  // ===========================================================================

  for (genvar c = 0; c < CHAN_NUM; c++) begin : g_chan
    localparam int unsigned PORT = c % PORT_NUM;

    logic                            hit;
    logic [COUNT_W-1:0]              amount;
    logic [DET_NUM-1:0][COUNT_W-1:0] count_q;
    logic [DET_NUM-1:0][  SUM_W-1:0] sum_q;
    logic [DET_NUM-1:0]              state_q;

    assign hit = inc_valid_i[PORT] && (32'(inc_chan_i[PORT]) == c);
    assign amount = (inc_amount_i[PORT] > CNT_W'({COUNT_W{1'b1}})) ? '1 :
        inc_amount_i[PORT][COUNT_W-1:0];

    for (genvar d = 0; d < DET_NUM; d++) begin : g_det
      // A block end closes the count into the window, and a record in the
      // same cycle opens the next block.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[d] <= '0;
          sum_q[d]   <= '0;
        end else if (clear_i[c]) begin
          count_q[d] <= '0;
          sum_q[d]   <= '0;
        end else if (block_end[d]) begin
          count_q[d] <= hit ? amount : '0;
          sum_q[d]   <= ber_close(sum_q[d], count_q[d]);
        end else if (hit) begin
          count_q[d] <= ber_add(count_q[d], amount);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[d] <= 1'b0;
        end else if (clear_i[c]) begin
          state_q[d] <= 1'b0;
        end else if (judge_q[d]) begin
          state_q[d] <= ber_judge(sum_q[d], state_q[d], rule_q[d].set, rule_q[d].clear);
        end
      end
    end

    assign exc_o[c] = state_q[0];
    assign deg_o[c] = state_q[1];
  end

endmodule
