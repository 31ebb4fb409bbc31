// =============================================================================
// fzo_tx.sv : transmit overhead generator
// =============================================================================

module fzo_tx
  import fzo_pkg::*;
// Shell until the unit is built: the ports are final, the body is not.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL
#(
    parameter int unsigned STS_NUM = 192,
    parameter bit          LO_EN   = 1'b1,
    parameter bit          DCC_EN  = 1'b1
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,

    // add bus, requests made by the system timing
    input logic            es_tx_req_i,
    input logic            es_tx_fs_req_i,
    input fzo_data_t       add_data_i,
    input logic            add_valid_i,
    input logic      [3:0] add_spe_i,
    input logic      [3:0] add_j1_i,
    input logic      [3:0] add_v1_i,

    // back-reporting
    input  logic          [  REIL_W-1:0] dcpm_tx_line_rei_i,
    input  logic                         dcpm_tx_line_rdi_i,
    output logic                         tx_dcpm_line_take_o,
    output logic          [  REIL_W-1:0] tx_dcpm_line_rei_max_o,
    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_path_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_path_rsp_i,
    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_trib_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_trib_rsp_i,

    // transmitted K bytes, for the receive failure-of-protocol check
    output fzo_aps_t tx_soh_aps_o,

    // line
    output fzo_data_t line_tx_data_o,
    output logic      line_tx_valid_o,
    output logic      tx_es_busy_o,

    // DCC and order-wire add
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

  // Idle until the generator is built
  assign tx_dcpm_line_take_o    = 1'b0;
  assign tx_dcpm_line_rei_max_o = '0;
  assign tx_dcpm_path_req_o     = '0;
  assign tx_dcpm_trib_req_o     = '0;
  assign tx_soh_aps_o           = '0;
  assign line_tx_data_o         = '0;
  assign line_tx_valid_o        = 1'b0;
  assign tx_es_busy_o           = 1'b0;
  assign dcc_add_req_o          = 1'b0;
  assign dcc_add_index_o        = '0;
  assign ow_add_req_o           = 1'b0;
  assign ow_add_index_o         = '0;
  assign win_rsp_o              = '{ack: win_req_i.req, err: 1'b1, rdata: '0};
  assign init_busy_o            = 1'b0;
  assign irq_o                  = 1'b0;

endmodule
