// =============================================================================
// fzo_tx_toh_j0.sv : transmit section trace and CRC-7
// =============================================================================

module fzo_tx_toh_j0 (
    input logic clk,
    input logic rst_n,

    input logic [1:0] cfg_j0_mode_i,

    input  logic                     host_write_i,
    input  logic               [5:0] host_idx_i,
    input  fzo_pkg::fzo_byte_t       host_wdata_i,
    output fzo_pkg::fzo_byte_t       host_rdata_o,

    input  logic                     j0_stb_i,
    output fzo_pkg::fzo_byte_t       j0_byte_o,
    output logic               [5:0] j0_index_o
);

  import fzo_pkg::*;

  localparam int unsigned TRACE_LEN = 64;
  localparam int unsigned SHORT_LEN = 16;
  localparam int unsigned CRC_W = 7;
  localparam logic [1:0] MODE_16 = 2'd1;
  localparam logic [1:0] MODE_64 = 2'd2;

  // CRC-7 of the 16-byte message, byte 0 taken as 80h
  function automatic logic [CRC_W-1:0] crc7(fzo_byte_t [TRACE_LEN-1:0] trace);
    logic [CRC_W-1:0] c;
    c = '0;
    for (int i = 0; i < SHORT_LEN; i++) begin
      c = fzo_trace_pkg::crc7_byte(c, (i == 0) ? 8'h80 : {1'b0, trace[i][6:0]});
    end
    return c;
  endfunction

  // ===========================================================================
  // Trace table
  // ===========================================================================

  fzo_byte_t [TRACE_LEN-1:0] trace_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_q <= '0;
    end else if (host_write_i) begin
      trace_q[host_idx_i] <= host_wdata_i;
    end
  end

  assign host_rdata_o = trace_q[host_idx_i];

  // ===========================================================================
  // Message index
  // ===========================================================================

  logic [1:0] mode_q;
  logic [5:0] index_q;
  logic [5:0] index_last;

  always_comb begin
    case (mode_q)
      MODE_16: index_last = 6'(SHORT_LEN - 1);
      MODE_64: index_last = 6'(TRACE_LEN - 1);
      default: index_last = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q  <= '0;
      index_q <= '0;
    end else if (cfg_j0_mode_i != mode_q) begin
      mode_q  <= cfg_j0_mode_i;
      index_q <= '0;
    end else if (j0_stb_i) begin
      index_q <= (index_q == index_last) ? '0 : index_q + 6'd1;
    end
  end

  // ===========================================================================
  // Byte to send
  // ===========================================================================

  logic      [CRC_W-1:0] crc_q;
  fzo_byte_t             byte_q;
  fzo_byte_t             byte_d;

  always_comb begin
    case (mode_q)
      MODE_16: byte_d = (index_q == '0) ? {1'b1, crc_q} : {1'b0, trace_q[index_q][6:0]};
      MODE_64: byte_d = trace_q[index_q];
      default: byte_d = trace_q[0];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q  <= '0;
      byte_q <= '0;
    end else begin
      crc_q  <= crc7(trace_q);
      byte_q <= byte_d;
    end
  end

  assign j0_byte_o  = byte_q;
  assign j0_index_o = index_q;

endmodule
