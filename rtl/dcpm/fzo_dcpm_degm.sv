// =============================================================================
// fzo_dcpm_degm.sv : SDH dDEG from one-second errored blocks
// =============================================================================

module fzo_dcpm_degm
  import fzo_dcpm_pkg::*;
#(
    parameter  int unsigned CHAN_NUM = 256,
    parameter  int unsigned PORT_NUM = 4,
    parameter  int unsigned PM_W     = 16,
    localparam int unsigned INDEX_W  = (CHAN_NUM > 1) ? $clog2(CHAN_NUM) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [PM_W-1:0] degthr_i,
    input logic [     3:0] degm_i,

    // one result per channel and second
    input logic [PORT_NUM-1:0]              second_valid_i,
    input logic [PORT_NUM-1:0][INDEX_W-1:0] second_chan_i,
    input logic [PORT_NUM-1:0][   PM_W-1:0] second_count_i,
    input logic [CHAN_NUM-1:0]              clear_i,

    output logic [CHAN_NUM-1:0] deg_o
);

  logic [3:0] degm;

  assign degm = degm_clamp(degm_i);

  for (genvar c = 0; c < CHAN_NUM; c++) begin : g_chan
    localparam int unsigned PORT = c % PORT_NUM;

    logic       hit;
    logic       bad;
    logic [3:0] run_q;
    logic       state_q;

    assign hit = second_valid_i[PORT] && (32'(second_chan_i[PORT]) == c);
    assign bad = second_count_i[PORT] >= degthr_i;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q   <= '0;
        state_q <= 1'b0;
      end else if (clear_i[c]) begin
        run_q   <= '0;
        state_q <= 1'b0;
      end else if (hit) begin
        {run_q, state_q} <= persist_step(run_q, state_q, bad, degm, degm);
      end
    end

    assign deg_o[c] = state_q;
  end

endmodule
