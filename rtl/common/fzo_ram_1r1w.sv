// =============================================================================
// fzo_ram_1r1w.sv : one-read one-write RAM wrapper, flops or ASAP7 macros
// =============================================================================

// Read data appears the cycle after the read and holds until the next read.
// A read and a write of the same address in one cycle return the old data.
// A write changes only the bits set in its mask, which defaults to all ones.
module fzo_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AW          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic [WIDTH-1:0] wr_mask_i = '1
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned TILE_OVERHEAD = 1000;
  localparam int unsigned MACRO_COUNT = 3;

  typedef enum int unsigned {
    RF_32X46,
    RF_64X64,
    RF_128X64
  } macro_e;

  // Depth, width and footprint of the fakeregfile macros. The footprint is
  // the LEF outline grown by a 2 um placement halo on every side, in 0.01 um2.
  function automatic int unsigned macro_depth(macro_e m);
    case (m)
      RF_32X46: return 32;
      RF_64X64: return 64;
      default:  return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e m);
    case (m)
      RF_32X46: return 46;
      default:  return 64;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(macro_e m);
    case (m)
      RF_32X46: return 20966;
      RF_64X64: return 39552;
      default:  return 46474;
    endcase
  endfunction

  function automatic int unsigned macro_cost(macro_e m, int unsigned depth, int unsigned width);
    int unsigned tiles;
    tiles = ((depth + macro_depth(m) - 1) / macro_depth(m)) *
        ((width + macro_width(m) - 1) / macro_width(m));
    return tiles * (macro_footprint(m) + TILE_OVERHEAD);
  endfunction

  // Least total footprint, each tile charged 10 um2 more for its share of
  // the read multiplexer and wiring, so fewer larger tiles win a near tie
  function automatic macro_e pick_macro(int unsigned depth, int unsigned width);
    macro_e      best;
    int unsigned best_cost;
    best      = RF_32X46;
    best_cost = '1;
    for (int m = 0; m < MACRO_COUNT; m++) begin
      if (macro_cost(macro_e'(m), depth, width) < best_cost) begin
        best      = macro_e'(m);
        best_cost = macro_cost(macro_e'(m), depth, width);
      end
    end
    return best;
  endfunction

  // A forced macro may pack several narrow entries into one macro word and
  // write its own entry through the bit write mask, so a small copy takes
  // one tile instead of one tile per 128 entries. The pack of least
  // footprint is taken, the smaller pack on a tie.
  function automatic int unsigned pick_pack(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    int unsigned words;
    int unsigned cost;
    best      = 1;
    best_cost = '1;
    for (int unsigned pack = 1; pack * width <= 64; pack = 2 * pack) begin
      words = (depth + pack - 1) / pack;
      cost  = macro_cost(pick_macro(words, pack * width), words, pack * width);
      if (cost < best_cost) begin
        best      = pack;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned PACK = FORCE_MACRO ? pick_pack(DEPTH, WIDTH) : 1;
  localparam int unsigned PACK_W = (PACK > 1) ? $clog2(PACK) : 1;
  localparam int unsigned WORD_DEPTH = (DEPTH + PACK - 1) / PACK;
  localparam int unsigned WORD_WIDTH = WIDTH * PACK;
  localparam int unsigned WORD_AW = (WORD_DEPTH > 1) ? $clog2(WORD_DEPTH) : 1;
  localparam macro_e MACRO = pick_macro(WORD_DEPTH, WORD_WIDTH);
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned TILES_DEEP = (WORD_DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned TILES_WIDE = (WORD_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SELW = (TILES_DEEP > 1) ? $clog2(TILES_DEEP) : 1;

  if (!FORCE_MACRO && (DEPTH * WIDTH <= FLOP_MAX_BITS)) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // One whole-entry write keeps the array out of per-bit scheduling
    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macro

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [TILES_WIDE*MACRO_WIDTH-1:0]                             wr_data_wide;
    logic [TILES_WIDE*MACRO_WIDTH-1:0]                             wr_mask_wide;
    logic [            TILES_DEEP-1:0][TILES_WIDE*MACRO_WIDTH-1:0] rd_data_tile;
    logic [               WORD_AW-1:0]                             rd_word;
    logic [               WORD_AW-1:0]                             wr_word;
    logic [                  SELW-1:0]                             rd_sel;
    logic [                  SELW-1:0]                             rd_sel_q;
    logic [                  SELW-1:0]                             wr_sel;

    if (PACK > 1) begin : g_pack
      logic [PACK_W-1:0] rd_part_q;
      logic [PACK_W-1:0] wr_part;

      assign rd_word = WORD_AW'(rd_addr_i >> PACK_W);
      assign wr_word = WORD_AW'(wr_addr_i >> PACK_W);
      assign wr_part = PACK_W'(wr_addr_i);
      assign wr_data_wide = (TILES_WIDE * MACRO_WIDTH)'({PACK{wr_data_i}});
      assign wr_mask_wide = (TILES_WIDE * MACRO_WIDTH)'(wr_mask_i) << (wr_part * WIDTH);

      // Entry select of the word last read
      always_ff @(posedge clk) begin
        if (rd_en_i) begin
          rd_part_q <= PACK_W'(rd_addr_i);
        end
      end

      assign rd_data_o = WIDTH'(rd_data_tile[rd_sel_q] >> (rd_part_q * WIDTH));
    end else begin : g_word
      assign rd_word      = rd_addr_i;
      assign wr_word      = wr_addr_i;
      assign wr_data_wide = (TILES_WIDE * MACRO_WIDTH)'(wr_data_i);
      assign wr_mask_wide = (TILES_WIDE * MACRO_WIDTH)'(wr_mask_i);
      assign rd_data_o    = WIDTH'(rd_data_tile[rd_sel_q]);
    end

    if (TILES_DEEP > 1) begin : g_sel
      assign rd_sel = SELW'(rd_word >> MACRO_AW);
      assign wr_sel = SELW'(wr_word >> MACRO_AW);
    end else begin : g_one
      assign rd_sel = '0;
      assign wr_sel = '0;
    end

    // Data select for the tile last read, not reset because read data is
    // undefined until the first read anyway
    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_sel_q <= rd_sel;
      end
    end

    for (genvar d = 0; d < TILES_DEEP; d++) begin : g_deep
      logic ren;
      logic wen;
      assign ren = rd_en_i && rd_sel == SELW'(d);
      assign wen = wr_en_i && wr_sel == SELW'(d);

      for (genvar w = 0; w < TILES_WIDE; w++) begin : g_wide
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] wm;
        logic [MACRO_WIDTH-1:0] rd;
        assign wd = wr_data_wide[w*MACRO_WIDTH+:MACRO_WIDTH];
        assign wm = wr_mask_wide[w*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_tile[d][w*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        case (MACRO)
          RF_32X46: begin : g_m
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (MACRO_AW'(rd_word)),
                .rdata_out(rd),
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (MACRO_AW'(wr_word)),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
          RF_64X64: begin : g_m
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (MACRO_AW'(rd_word)),
                .rdata_out(rd),
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (MACRO_AW'(wr_word)),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
          default:
          begin : g_m
            fakeregfile_128x64 u_ram (
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (MACRO_AW'(rd_word)),
                .rdata_out(rd),
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (MACRO_AW'(wr_word)),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
        endcase
      end
    end

  end

endmodule
