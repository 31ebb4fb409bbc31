// =============================================================================
// fzo_es_drop.sv : drop telecom bus formatter
// =============================================================================

module fzo_es_drop (
    input logic clk,
    input logic rst_n,

    input fzo_es_pkg::fzo_es_fmt_word_t fmt_i,
    input logic [fzo_pkg::LANE_NUM-1:0][fzo_es_pkg::ENTRY_W-1:0] ram_rd_data_i,

    output fzo_pkg::fzo_data_t       drop_data_o,
    output logic                     drop_valid_o,
    output logic                     drop_fs_o,
    output logic               [3:0] drop_spe_o,
    output logic               [3:0] drop_j1_o,
    output logic               [3:0] drop_v1_o
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  localparam fzo_byte_t ALL_ONES = 8'hFF;
  localparam logic [3:0] NDF_OFF = 4'b0110;
  localparam logic [3:0] NDF_ON = 4'b1001;
  localparam logic [1:0] SS_BITS = 2'b10;
  localparam fzo_byte_t CI_H1 = {NDF_ON, SS_BITS, 2'b11};

  fzo_data_t                data_d;
  logic      [LANE_NUM-1:0] spe_d;
  logic      [LANE_NUM-1:0] j1_d;
  logic      [LANE_NUM-1:0] v1_d;

  // ===========================================================================
  // Byte content by position
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      fzo_es_fmt_t fmt;
      fzo_byte_t   fifo_byte;
      fzo_byte_t   out_byte;
      logic        spe;
      logic        tag_j1;
      logic        tag_v1;

      fmt       = fmt_i.lane[l];
      fifo_byte = ram_rd_data_i[l][BYTE_W-1:0];
      tag_j1    = ram_rd_data_i[l][ENTRY_W-1];
      tag_v1    = ram_rd_data_i[l][ENTRY_W-2];
      out_byte  = '0;
      spe       = 1'b0;

      if (fmt.h1) begin
        if (fmt.ais) begin
          out_byte = ALL_ONES;
        end else if (fmt.head) begin
          out_byte = {fmt.ndf ? NDF_ON : NDF_OFF, SS_BITS, fmt.ptr_tx[9:8]};
        end else begin
          out_byte = CI_H1;
        end
      end else if (fmt.h2) begin
        out_byte = (fmt.ais || !fmt.head) ? ALL_ONES : fmt.ptr_tx[7:0];
      end else if (fmt.h3) begin
        spe      = fmt.rd;
        out_byte = fmt.ais ? ALL_ONES : (fmt.rd ? fifo_byte : '0);
      end else if (!fmt.toh && !fmt.stuff) begin
        spe      = 1'b1;
        out_byte = fmt.ais ? ALL_ONES : fifo_byte;
      end

      data_d[(LANE_NUM-1-l)*BYTE_W+:BYTE_W] = out_byte;
      spe_d[LANE_NUM-1-l]                   = spe;
      j1_d[LANE_NUM-1-l]                    = spe && fmt.rd && !fmt.ais && tag_j1;
      v1_d[LANE_NUM-1-l]                    = spe && fmt.rd && !fmt.ais && tag_v1;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_o <= 1'b0;
      drop_fs_o    <= 1'b0;
      drop_data_o  <= '0;
      drop_spe_o   <= '0;
      drop_j1_o    <= '0;
      drop_v1_o    <= '0;
    end else begin
      drop_valid_o <= fmt_i.valid && fmt_i.open;
      drop_fs_o    <= fmt_i.fs && fmt_i.open;
      if (fmt_i.valid && fmt_i.open) begin
        drop_data_o <= data_d;
        drop_spe_o  <= spe_d;
        drop_j1_o   <= j1_d;
        drop_v1_o   <= v1_d;
      end else begin
        drop_data_o <= '0;
        drop_spe_o  <= '0;
        drop_j1_o   <= '0;
        drop_v1_o   <= '0;
      end
    end
  end

endmodule
