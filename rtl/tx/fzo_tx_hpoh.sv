// =============================================================================
// fzo_tx_hpoh.sv : transmit high-order path overhead
// =============================================================================

module fzo_tx_hpoh
  import fzo_pkg::*;
// Shell until the stage is built: the ports are final, the body is not.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,
    input fzo_clr_t      hpi_clr_i,

    input  fzo_tx_word_t hptr_hpoh_word_i,
    output fzo_tx_word_t hpoh_toh_word_o,

    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_path_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_path_rsp_i,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on UNUSEDPARAM

  assign hpoh_toh_word_o    = hptr_hpoh_word_i;
  assign tx_dcpm_path_req_o = '0;
  assign win_rsp_o          = '{ack: win_req_i.req, err: 1'b1, rdata: '0};
  assign init_busy_o        = 1'b0;
  assign irq_o              = 1'b0;

endmodule
