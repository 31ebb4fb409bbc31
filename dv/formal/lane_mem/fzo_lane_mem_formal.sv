// =============================================================================
// fzo_lane_mem_formal.sv : proof harness for the lane memory
// =============================================================================

module fzo_lane_mem_formal #(
    parameter  int unsigned             DEPTH      = 8,
    parameter  int unsigned             WIDTH      = 4,
    parameter  int unsigned             INFLIGHT   = 4,
    parameter  logic        [WIDTH-1:0] INIT_VALUE = 4'hA,
    parameter  int unsigned             BANKS      = 2,
    parameter  bit                      FORWARD    = 1'b0,
    localparam int unsigned             AW         = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic             rd_valid_i,
    input logic             rd_rmw_i,
    input logic             rd_scrub_i,
    input logic [   AW-1:0] rd_addr_i,
    input logic             wb_valid_i,
    input logic [   AW-1:0] wb_addr_i,
    input logic [WIDTH-1:0] wb_data_i,
    input logic             host_req_i,
    input logic             host_write_i,
    input logic [   AW-1:0] host_addr_i,
    input logic [WIDTH-1:0] host_wdata_i
);

  logic             rd_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             wb_drop;
  logic [   AW-1:0] wb_drop_addr;
  logic             host_ack;
  logic [WIDTH-1:0] host_rdata;
  logic             init_busy;

  // The proof starts in reset. Later resets are free.
  logic             started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  fzo_lane_mem #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .INFLIGHT  (INFLIGHT),
      .INIT_VALUE(INIT_VALUE),
      .BANKS     (BANKS),
      .FORWARD   (FORWARD)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (rd_valid_i),
      .rd_rmw_i      (rd_rmw_i),
      .rd_scrub_i    (rd_scrub_i),
      .rd_addr_i     (rd_addr_i),
      .rd_ready_o    (rd_ready),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .wb_valid_i    (wb_valid_i),
      .wb_addr_i     (wb_addr_i),
      .wb_data_i     (wb_data_i),
      .wb_drop_o     (wb_drop),
      .wb_drop_addr_o(wb_drop_addr),
      .host_req_i    (host_req_i),
      .host_write_i  (host_write_i),
      .host_addr_i   (host_addr_i),
      .host_wdata_i  (host_wdata_i),
      .host_ack_o    (host_ack),
      .host_rdata_o  (host_rdata),
      .init_busy_o   (init_busy)
  );

endmodule
