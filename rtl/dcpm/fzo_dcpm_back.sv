// =============================================================================
// fzo_dcpm_back.sv : line and path back-reporting for transmit
// =============================================================================

module fzo_dcpm_back
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM  = 192,
    localparam int unsigned PATH_NUM = STS_NUM * 4 / 3,
    localparam int unsigned ENTRY_W  = $clog2(PATH_NUM / LANE_NUM),
    localparam int unsigned IDX_W    = $clog2(PATH_NUM)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    // verilator lint_off UNUSEDSIGNAL
    input fzo_event_t                soh_dcpm_event_i,
    // verilator lint_on UNUSEDSIGNAL
    input fzo_event_t [LANE_NUM-1:0] hpm_dcpm_event_i,

    // path table state
    input logic [PATH_NUM-1:0]      path_clear_i,
    input logic [PATH_NUM-1:0][1:0] path_class_i,
    input logic                     line_ais_i,

    // line
    output logic [REIL_W-1:0] dcpm_tx_line_rei_o,
    output logic              dcpm_tx_line_rdi_o,
    input  logic              tx_dcpm_line_take_i,
    input  logic [REIL_W-1:0] tx_dcpm_line_rei_max_i,

    // path lookups
    input  fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_path_req_i,
    output fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_path_rsp_o
);

  localparam int unsigned ENTRY_NUM = PATH_NUM / LANE_NUM;
  localparam int unsigned REIP_W = 4;
  localparam logic [REIP_W-1:0] REIP_MAX = 4'd8;
  localparam int unsigned LINE_SUM_W = CNT_W + 1;

  // Defect classes, as coded by fzo_dcpm_path
  localparam logic [1:0] CLASS_NONE = 2'd0;
  localparam logic [1:0] CLASS_PAYLOAD = 2'd1;
  localparam logic [1:0] CLASS_SERVER = 2'd2;
  localparam logic [1:0] CLASS_CONN = 2'd3;

  function automatic fzo_back_rsp_t class_level(logic [1:0] class_code, logic sdh);
    fzo_back_rsp_t rsp;
    rsp     = '0;
    rsp.rdi = (class_code == CLASS_SERVER) || (sdh && (class_code == CLASS_CONN));
    case (class_code)
      CLASS_PAYLOAD: rsp.erdi = 3'b010;
      CLASS_SERVER:  rsp.erdi = 3'b101;
      CLASS_CONN:    rsp.erdi = 3'b110;
      default:       rsp.erdi = 3'b001;
    endcase
    return rsp;
  endfunction

  logic unused_class_none;
  assign unused_class_none = ^CLASS_NONE;

  // ===========================================================================
  // Line REI and RDI
  // ===========================================================================

  logic [     CNT_W-1:0] line_add_q1;
  logic [    REIL_W-1:0] line_rei_q;
  logic [LINE_SUM_W-1:0] line_sum;
  logic                  line_rdi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_add_q1 <= '0;
    end else begin
      line_add_q1 <= (soh_dcpm_event_i.valid && (soh_dcpm_event_i.layer == LAYER_MS) &&
                      (soh_dcpm_event_i.chan == '0) && soh_dcpm_event_i.bip_valid) ?
          soh_dcpm_event_i.bip_err : '0;
    end
  end

  // The sum is clipped to the current maximum in every cycle, so a lowered
  // maximum also clips a count that is already stored.
  assign line_sum = LINE_SUM_W'(tx_dcpm_line_take_i ? '0 : line_rei_q) + LINE_SUM_W'(line_add_q1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_rei_q <= '0;
      line_rdi_q <= 1'b0;
    end else begin
      line_rei_q <= (line_sum > LINE_SUM_W'(tx_dcpm_line_rei_max_i)) ?
          tx_dcpm_line_rei_max_i : line_sum[REIL_W-1:0];
      line_rdi_q <= line_ais_i;
    end
  end

  assign dcpm_tx_line_rei_o = line_rei_q;
  assign dcpm_tx_line_rdi_o = line_rdi_q;

  // ===========================================================================
  // Path REI counts and lookups, per lane
  // ===========================================================================

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    // verilator lint_off UNUSEDSIGNAL
    fzo_event_t                                event_in;
    fzo_back_req_t                             req_in;
    // verilator lint_on UNUSEDSIGNAL

    logic                                      add_valid_q1;
    logic          [  ENTRY_W-1:0]             add_entry_q1;
    logic          [   REIP_W-1:0]             add_amount_q1;
    logic                                      req_valid_q1;
    logic                                      req_take_q1;
    logic          [    IDX_W-1:0]             req_idx_q1;
    logic          [ENTRY_NUM-1:0][REIP_W-1:0] rei_q;
    fzo_back_rsp_t                             rsp_q2;

    assign event_in = hpm_dcpm_event_i[l];
    assign req_in   = tx_dcpm_path_req_i[l];

    // record intake
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        add_valid_q1  <= 1'b0;
        add_entry_q1  <= '0;
        add_amount_q1 <= '0;
      end else begin
        add_valid_q1 <= event_in.valid && (event_in.layer == LAYER_HP) &&
            (32'(event_in.chan) < PATH_NUM) && (event_in.chan[LANE_W-1:0] == LANE_W'(l)) &&
            !event_in.prov.nim && event_in.bip_valid && (event_in.bip_err != '0);
        add_entry_q1 <= event_in.chan[IDX_W-1:LANE_W];
        add_amount_q1 <= (event_in.bip_err > CNT_W'(REIP_MAX)) ? REIP_MAX :
            event_in.bip_err[REIP_W-1:0];
      end
    end

    // request intake
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_valid_q1 <= 1'b0;
        req_take_q1  <= 1'b0;
        req_idx_q1   <= '0;
      end else begin
        req_valid_q1 <= req_in.valid && (32'(req_in.chan) < PATH_NUM) &&
            (req_in.chan[LANE_W-1:0] == LANE_W'(l));
        req_take_q1 <= req_in.take;
        req_idx_q1 <= req_in.chan[IDX_W-1:0];
      end
    end

    // pending counts
    for (genvar e = 0; e < ENTRY_NUM; e++) begin : g_entry
      localparam int unsigned PATH = e * LANE_NUM + l;

      logic            add_hit;
      logic            take_hit;
      logic [REIP_W:0] sum;

      assign add_hit = add_valid_q1 && (32'(add_entry_q1) == e);
      assign take_hit = req_valid_q1 && req_take_q1 && (32'(req_idx_q1[IDX_W-1:LANE_W]) == e);
      assign sum = (REIP_W + 1)'(take_hit ? '0 : rei_q[e]) +
          (REIP_W + 1)'(add_hit ? add_amount_q1 : '0);

      // A clear wins over a record and a take in the same cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rei_q[e] <= '0;
        end else if (add_hit || take_hit || path_clear_i[PATH]) begin
          if (path_clear_i[PATH]) begin
            rei_q[e] <= '0;
          end else begin
            rei_q[e] <= (sum > (REIP_W + 1)'(REIP_MAX)) ? REIP_MAX : sum[REIP_W-1:0];
          end
        end
      end
    end

    // answer
    fzo_back_rsp_t rsp_d;

    always_comb begin
      rsp_d = '0;
      if (req_valid_q1) begin
        rsp_d     = class_level(path_class_i[req_idx_q1], sdh_i);
        rsp_d.rei = rei_q[req_idx_q1[IDX_W-1:LANE_W]];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_q2 <= '0;
      end else begin
        rsp_q2 <= rsp_d;
      end
    end

    assign dcpm_tx_path_rsp_o[l] = rsp_q2;
  end

endmodule
