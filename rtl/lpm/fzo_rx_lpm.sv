// =============================================================================
// fzo_rx_lpm.sv : low-order path monitor
// =============================================================================

module fzo_rx_lpm
  import fzo_pkg::*;
// Shell until the unit is built: the ports are final, the body is not.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,
    input fzo_clr_t      hpi_all_clr_i,
    input fzo_clr_t      lpi_all_clr_i,

    input  fzo_rx_word_t hpm_lpm_word_i,
    output fzo_rx_word_t lpm_es_word_o,

    output fzo_event_t   [LANE_NUM-1:0] lpm_dcpm_event_o,
    output fzo_trib_t    [LANE_NUM-1:0] lpm_dcpm_ais_trib_o,
    input  logic         [LANE_NUM-1:0] dcpm_lpm_ais_i,
    input  logic         [ STS_MAX-1:0] dcpm_lpm_tu3_ais_i,
    input  fzo_win_req_t                win_req_i,
    output fzo_win_rsp_t                win_rsp_o,
    output logic                        init_busy_o,
    output logic                        irq_o
);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on UNUSEDPARAM

  // Pass-through until the monitor is built
  assign lpm_es_word_o       = hpm_lpm_word_i;
  assign lpm_dcpm_event_o    = '0;
  assign lpm_dcpm_ais_trib_o = '0;
  assign win_rsp_o           = '{ack: win_req_i.req, err: 1'b1, rdata: '0};
  assign init_busy_o         = 1'b0;
  assign irq_o               = 1'b0;

endmodule
