// =============================================================================
// fzo_ram_sp_one_entry.sv : one-entry model of fzo_ram_sp for proofs
// =============================================================================

// Only entry TRACK_ENTRY keeps its data, and every other read returns a free
// value, so the model allows every behaviour of the real RAM. A proof sets
// the entry with FZO_TRACK_ENTRY and runs setundef on the free data.
`ifndef FZO_TRACK_ENTRY
`define FZO_TRACK_ENTRY 0
`endif

module fzo_ram_sp #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned TRACK_ENTRY = `FZO_TRACK_ENTRY,
    localparam int unsigned AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             write_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] free_data;
  logic [WIDTH-1:0] entry_data_q;
  logic             rd_hit_q;
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk) begin
    if (en_i && write_i && addr_i == AW'(TRACK_ENTRY)) begin
      entry_data_q <= wdata_i;
    end
  end

  always_ff @(posedge clk) begin
    if (en_i && !write_i) begin
      rd_hit_q  <= addr_i == AW'(TRACK_ENTRY);
      rd_data_q <= entry_data_q;
    end
  end

  assign rdata_o = rd_hit_q ? rd_data_q : free_data;

endmodule
