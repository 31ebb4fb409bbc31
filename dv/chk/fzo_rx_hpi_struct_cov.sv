// =============================================================================
// fzo_rx_hpi_struct_cov.sv : concatenation structure change cover points
// =============================================================================

module fzo_rx_hpi_struct_cov
  import fzo_pkg::*;
#(
    parameter int unsigned GROUP_NUM = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      snap,
    input logic                      hold,
    input fzo_conc_e [GROUP_NUM-1:0] level_old,
    input fzo_conc_e [GROUP_NUM-1:0] level_new
);

  logic split;
  logic joined;

  always_comb begin
    split  = 1'b0;
    joined = 1'b0;
    for (int g = 0; g < GROUP_NUM; g++) begin
      split |= level_old[g] == CONC_3C && level_new[g] == CONC_1;
      joined |= level_old[g] == CONC_1 && level_new[g] == CONC_3C;
    end
  end

  C30_sts3c_split_in_service :
  cover property (@(posedge clk) disable iff (!rst_n) snap && !hold && split);

  C30_sts3c_joined_in_service :
  cover property (@(posedge clk) disable iff (!rst_n) snap && !hold && joined);

endmodule

bind fzo_rx_hpi fzo_rx_hpi_struct_cov #(
    .GROUP_NUM(GROUP_NUM)
) u_struct_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .snap     (level_snap),
    .hold     (hold_q),
    .level_old(level_q),
    .level_new(level_next)
);
