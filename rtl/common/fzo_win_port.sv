// =============================================================================
// fzo_win_port.sv : host window request capture and answer
// =============================================================================

module fzo_win_port
  import fzo_pkg::*;
#(
    parameter int unsigned WDATA_W = 16,
    parameter int unsigned WSTRB_W = 2
) (
    input logic clk,
    input logic rst_n,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,

    // Captured request, act_o for one cycle
    output logic               act_o,
    output logic               write_o,
    output logic [ WIN_AW-1:0] addr_o,
    output logic [WDATA_W-1:0] wdata_o,
    output logic [WSTRB_W-1:0] wstrb_o,

    // Answer in the act_o cycle, or later when wait_i is set
    input logic      mapped_i,
    input fzo_data_t rdata_i,
    input logic      wait_i,
    input logic      late_i,
    input fzo_data_t late_rdata_i
);

  // ===========================================================================
  // Request capture
  // ===========================================================================

  logic               busy_q;
  logic               act_q;
  logic               ack_q;
  logic               write_q;
  logic [ WIN_AW-1:0] addr_q;
  logic [WDATA_W-1:0] wdata_q;
  logic [WSTRB_W-1:0] wstrb_q;
  logic               start;

  assign start = win_req_i.req && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      act_q  <= 1'b0;
    end else begin
      act_q <= start;
      if (start) busy_q <= 1'b1;
      else if (ack_q) busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
    end else if (start) begin
      write_q <= win_req_i.write;
      addr_q  <= win_req_i.addr;
      wdata_q <= win_req_i.wdata[WDATA_W-1:0];
      wstrb_q <= win_req_i.wstrb[WSTRB_W-1:0];
    end
  end

  assign act_o   = act_q;
  assign write_o = write_q;
  assign addr_o  = addr_q;
  assign wdata_o = wdata_q;
  assign wstrb_o = wstrb_q;

  // ===========================================================================
  // Answer
  // ===========================================================================

  logic      err_q;
  fzo_data_t rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= (act_q && !wait_i) || late_i;
      if (act_q) begin
        err_q   <= !mapped_i;
        rdata_q <= write_q ? '0 : rdata_i;
      end else if (late_i) begin
        err_q   <= 1'b0;
        rdata_q <= late_rdata_i;
      end
    end
  end

  assign win_rsp_o = '{ack: ack_q, err: err_q, rdata: rdata_q};

endmodule
