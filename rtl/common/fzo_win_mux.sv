// =============================================================================
// fzo_win_mux.sv : host window split between sub-units
// =============================================================================

module fzo_win_mux
  import fzo_pkg::*;
#(
    parameter int unsigned SUB_NUM = 4,
    parameter int unsigned SEL_W   = 3
) (
    input  fzo_win_req_t               win_req_i,
    output fzo_win_rsp_t               win_rsp_o,
    output fzo_win_req_t [SUB_NUM-1:0] sub_req_o,
    input  fzo_win_rsp_t [SUB_NUM-1:0] sub_rsp_i
);

  localparam int unsigned SUB_AW = WIN_AW - SEL_W;

  logic [SEL_W-1:0] sel;

  assign sel = win_req_i.addr[WIN_AW-1-:SEL_W];

  // Request routing, sub-unit address in the low bits
  always_comb begin
    for (int i = 0; i < SUB_NUM; i++) begin
      sub_req_o[i]      = win_req_i;
      sub_req_o[i].req  = win_req_i.req && (sel == SEL_W'(i));
      sub_req_o[i].addr = {{SEL_W{1'b0}}, win_req_i.addr[SUB_AW-1:0]};
    end
  end

  // Only the addressed sub-unit can answer. A select past the last sub-unit
  // is answered at once with an error.
  always_comb begin
    win_rsp_o = '0;
    for (int i = 0; i < SUB_NUM; i++) begin
      if (sel == SEL_W'(i)) begin
        win_rsp_o = sub_rsp_i[i];
      end
    end
    if (32'(sel) >= SUB_NUM) begin
      win_rsp_o.ack = win_req_i.req;
      win_rsp_o.err = 1'b1;
    end
  end

endmodule
