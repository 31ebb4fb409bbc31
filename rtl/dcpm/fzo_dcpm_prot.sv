// =============================================================================
// fzo_dcpm_prot.sv : SF and SD change events by scan
// =============================================================================

module fzo_dcpm_prot
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM  = 192,
    localparam int unsigned PATH_NUM = STS_NUM * 4 / 3,
    localparam int unsigned CHAN_NUM = PATH_NUM + 2,
    localparam int unsigned SCAN_W   = $clog2(CHAN_NUM)
) (
    input logic clk,
    input logic rst_n,

    input logic                rs_sf_i,
    input logic                rs_sd_i,
    input logic                ms_sf_i,
    input logic                ms_sd_i,
    input logic [PATH_NUM-1:0] path_sf_i,
    input logic [PATH_NUM-1:0] path_sd_i,

    // tributary events take the cycles without a path event
    input  fzo_prot_t trib_event_i,
    output logic      path_busy_o,

    output fzo_prot_t dcpm_prot_o
);

  // Scan index 0 is the RS channel, 1 the MS channel, 2 + p path p
  logic [CHAN_NUM-1:0] sf_all;
  logic [CHAN_NUM-1:0] sd_all;
  logic [CHAN_NUM-1:0] sent_sf_q;
  logic [CHAN_NUM-1:0] sent_sd_q;
  logic [  SCAN_W-1:0] scan_q;
  logic                visit_sf;
  logic                visit_sd;
  logic                pending;

  assign sf_all      = {path_sf_i, ms_sf_i, rs_sf_i};
  assign sd_all      = {path_sd_i, ms_sd_i, rs_sd_i};
  assign visit_sf    = sf_all[scan_q];
  assign visit_sd    = sd_all[scan_q];
  assign pending     = (visit_sf != sent_sf_q[scan_q]) || (visit_sd != sent_sd_q[scan_q]);
  assign path_busy_o = pending;

  // ===========================================================================
  // Scan
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else begin
      scan_q <= (32'(scan_q) == CHAN_NUM - 1) ? '0 : scan_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_sf_q <= '0;
      sent_sd_q <= '0;
    end else if (pending) begin
      sent_sf_q[scan_q] <= visit_sf;
      sent_sd_q[scan_q] <= visit_sd;
    end
  end

  // ===========================================================================
  // Event
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcpm_prot_o <= '0;
    end else if (!pending) begin
      dcpm_prot_o <= trib_event_i;
    end else begin
      dcpm_prot_o.valid <= pending;
      dcpm_prot_o.sf    <= visit_sf;
      dcpm_prot_o.sd    <= visit_sd;
      if (scan_q == '0) begin
        dcpm_prot_o.layer <= LAYER_RS;
        dcpm_prot_o.chan  <= '0;
      end else if (scan_q == SCAN_W'(1)) begin
        dcpm_prot_o.layer <= LAYER_MS;
        dcpm_prot_o.chan  <= '0;
      end else begin
        dcpm_prot_o.layer <= LAYER_HP;
        dcpm_prot_o.chan  <= CHAN_W'(scan_q - SCAN_W'(2));
      end
    end
  end

endmodule
