// =============================================================================
// fzo_es_mem.sv : FIFO memory of one lane, entries packed
// =============================================================================

// Entry p of word index w lives in RAM word (w div PACK) * DEPTH + p, field
// w mod PACK. A write sets the mask of its own field only, so it never reads
// the word back, and the other slots' fields in that word keep their data.
module fzo_es_mem #(
    parameter  int unsigned WORDS   = 48,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned WW      = $clog2(WORDS),
    localparam int unsigned DW      = $clog2(DEPTH),
    localparam int unsigned AW      = WW + DW,
    localparam int unsigned ENTRY_W = fzo_es_pkg::ENTRY_W
) (
    input  logic               clk,
    input  logic               rd_en_i,
    input  logic [     AW-1:0] rd_addr_i,
    output logic [ENTRY_W-1:0] rd_data_o,
    input  logic               wr_en_i,
    input  logic [     AW-1:0] wr_addr_i,
    input  logic [ENTRY_W-1:0] wr_data_i
);

  // ===========================================================================
  // Packing
  // ===========================================================================

  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned PACK = (WORDS < MACRO_WIDTH / ENTRY_W) ? WORDS : MACRO_WIDTH / ENTRY_W;
  localparam int unsigned GROUPS = (WORDS + PACK - 1) / PACK;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PART_W = (PACK > 1) ? $clog2(PACK) : 1;
  localparam int unsigned RAM_DEPTH = GROUPS * DEPTH;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [PACK-1:0][ENTRY_W-1:0] ram_word_t;

  // Constant tables of word index to RAM group and field
  function automatic group_t [WORDS-1:0] group_table();
    group_t [WORDS-1:0] table_value;
    for (int w = 0; w < WORDS; w++) begin
      table_value[w] = group_t'(w / PACK);
    end
    return table_value;
  endfunction

  function automatic part_t [WORDS-1:0] part_table();
    part_t [WORDS-1:0] table_value;
    for (int w = 0; w < WORDS; w++) begin
      table_value[w] = part_t'(w % PACK);
    end
    return table_value;
  endfunction

  localparam group_t [WORDS-1:0] GROUP_OF = group_table();
  localparam part_t [WORDS-1:0] PART_OF = part_table();

  // ===========================================================================
  // Address map
  // ===========================================================================

  logic      [    WW-1:0] rd_word;
  logic      [    WW-1:0] wr_word;
  logic      [RAM_AW-1:0] rd_ram_addr;
  logic      [RAM_AW-1:0] wr_ram_addr;
  part_t                  wr_part;
  ram_word_t              wr_ram_data;
  ram_word_t              wr_ram_mask;
  ram_word_t              rd_ram_data;
  part_t                  rd_part_q;

  assign rd_word     = rd_addr_i[AW-1:DW];
  assign wr_word     = wr_addr_i[AW-1:DW];
  assign rd_ram_addr = RAM_AW'({GROUP_OF[rd_word], rd_addr_i[DW-1:0]});
  assign wr_ram_addr = RAM_AW'({GROUP_OF[wr_word], wr_addr_i[DW-1:0]});
  assign wr_part     = PART_OF[wr_word];

  always_comb begin
    for (int k = 0; k < PACK; k++) begin
      wr_ram_data[k] = wr_data_i;
      wr_ram_mask[k] = {ENTRY_W{wr_part == part_t'(k)}};
    end
  end

  // Field of the word last read, not reset because read data is undefined
  // until the first read anyway
  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      rd_part_q <= PART_OF[rd_word];
    end
  end

  assign rd_data_o = rd_ram_data[rd_part_q];

  // ===========================================================================
  // RAM
  // ===========================================================================

  fzo_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(PACK * ENTRY_W)
  ) u_ram (
      .clk      (clk),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_ram_addr),
      .rd_data_o(rd_ram_data),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_ram_addr),
      .wr_data_i(wr_ram_data),
      .wr_mask_i(wr_ram_mask)
  );

endmodule
