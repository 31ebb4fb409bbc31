// =============================================================================
// fzo_tx_toh.sv : transmit transport overhead and scrambler
// =============================================================================

module fzo_tx_toh
  import fzo_pkg::*;
// Shell until the stage is built: the ports are final, the body is not.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL
#(
    parameter int unsigned STS_NUM = 192,
    parameter bit          DCC_EN  = 1'b1
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,

    // request timing, for the DCC and order-wire add requests
    input logic es_tx_req_i,
    input logic es_tx_fs_req_i,

    input  fzo_tx_word_t hpoh_toh_word_i,
    output fzo_data_t    line_tx_data_o,
    output logic         line_tx_valid_o,

    input  logic     [REIL_W-1:0] dcpm_tx_line_rei_i,
    input  logic                  dcpm_tx_line_rdi_i,
    output logic                  tx_dcpm_line_take_o,
    output logic     [REIL_W-1:0] tx_dcpm_line_rei_max_o,
    output fzo_aps_t              tx_soh_aps_o,

    output logic            dcc_add_req_o,
    output logic      [3:0] dcc_add_index_o,
    input  fzo_byte_t       dcc_add_data_i,
    output logic            ow_add_req_o,
    output logic      [1:0] ow_add_index_o,
    input  fzo_byte_t       ow_add_data_i,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on UNUSEDPARAM

  assign line_tx_data_o         = '0;
  assign line_tx_valid_o        = 1'b0;
  assign tx_dcpm_line_take_o    = 1'b0;
  assign tx_dcpm_line_rei_max_o = '0;
  assign tx_soh_aps_o           = '0;
  assign dcc_add_req_o          = 1'b0;
  assign dcc_add_index_o        = '0;
  assign ow_add_req_o           = 1'b0;
  assign ow_add_index_o         = '0;
  assign win_rsp_o              = '{ack: win_req_i.req, err: 1'b1, rdata: '0};
  assign init_busy_o            = 1'b0;
  assign irq_o                  = 1'b0;

endmodule
