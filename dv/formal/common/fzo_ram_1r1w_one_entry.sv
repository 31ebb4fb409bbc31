// =============================================================================
// fzo_ram_1r1w_one_entry.sv : one-entry model of fzo_ram_1r1w for proofs
// =============================================================================

// Only entry TRACK_ENTRY keeps its data, and every other read returns a free
// value, so the model allows every behaviour of the real RAM. A proof sets
// the entry with FZO_TRACK_ENTRY and runs setundef on the free data.
`ifndef FZO_TRACK_ENTRY
`define FZO_TRACK_ENTRY 0
`endif

module fzo_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    parameter  bit          FORCE_MACRO = 1'b0,
    parameter  int unsigned TRACK_ENTRY = `FZO_TRACK_ENTRY,
    localparam int unsigned AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i
);

  logic [WIDTH-1:0] free_data;
  logic [WIDTH-1:0] entry_data_q;
  logic             rd_hit_q;
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk) begin
    if (wr_en_i && wr_addr_i == AW'(TRACK_ENTRY)) begin
      entry_data_q <= wr_data_i;
    end
  end

  // A read in the cycle of a write returns the old data
  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      rd_hit_q  <= rd_addr_i == AW'(TRACK_ENTRY);
      rd_data_q <= entry_data_q;
    end
  end

  assign rd_data_o = rd_hit_q ? rd_data_q : free_data;

  logic unused_ram;
  assign unused_ram = FORCE_MACRO;

endmodule
