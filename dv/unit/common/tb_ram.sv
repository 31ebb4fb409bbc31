// =============================================================================
// tb_ram.sv : RAM wrappers against an array model
// =============================================================================

`timescale 1ns / 1ps

module tb_ram #(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned WIDTH       = 32,
    parameter bit          FORCE_MACRO = 1'b0
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             clk;
  logic             sp_en;
  logic             sp_write;
  logic [   AW-1:0] sp_addr;
  logic [WIDTH-1:0] sp_wdata;
  logic [WIDTH-1:0] sp_rdata;
  logic             rf_rd_en;
  logic [   AW-1:0] rf_rd_addr;
  logic [WIDTH-1:0] rf_rd_data;
  logic             rf_wr_en;
  logic [   AW-1:0] rf_wr_addr;
  logic [WIDTH-1:0] rf_wr_data;
  logic [WIDTH-1:0] rf_wr_mask;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fzo_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk    (clk),
      .en_i   (sp_en),
      .write_i(sp_write),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  fzo_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_rf (
      .clk      (clk),
      .rd_en_i  (rf_rd_en),
      .rd_addr_i(rf_rd_addr),
      .rd_data_o(rf_rd_data),
      .wr_en_i  (rf_wr_en),
      .wr_addr_i(rf_wr_addr),
      .wr_data_i(rf_wr_data),
      .wr_mask_i(rf_wr_mask)
  );

  // ===========================================================================
  // Models
  // ===========================================================================

  logic        [WIDTH-1:0] sp_model     [DEPTH];
  logic        [WIDTH-1:0] rf_model     [DEPTH];
  bit                      sp_written   [DEPTH];
  bit                      rf_written   [DEPTH];
  logic        [WIDTH-1:0] sp_expect;
  logic        [WIDTH-1:0] rf_expect;
  bit                      sp_known;
  bit                      rf_known;
  int unsigned             cycle;
  int unsigned             cycles_total;
  int unsigned             seed;
  int unsigned             sp_reads;
  int unsigned             rf_reads;
  int unsigned             rf_masked;

  function automatic void fail(string why);
    $display("TEST FAILED: %s at cycle %0d", why, cycle);
    $fatal(1, "TEST FAILED: %s", why);
  endfunction

  // A write keeps every bit, one random field or random bits
  function automatic logic [WIDTH-1:0] random_mask();
    int unsigned kind;
    int unsigned low;
    int unsigned high;
    kind = $urandom_range(3);
    case (kind)
      0, 1: return '1;
      2: begin
        low  = $urandom_range(WIDTH - 1);
        high = $urandom_range(WIDTH - 1, low);
        return (WIDTH'(1) << high << 1) - (WIDTH'(1) << low);
      end
      default: return random_word();
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 20000;
    void'($urandom(seed));
    for (int a = 0; a < DEPTH; a++) begin
      sp_written[a] = 1'b0;
      rf_written[a] = 1'b0;
    end
    sp_known = 1'b0;
    rf_known = 1'b0;
    sp_en    = 1'b0;
    rf_rd_en = 1'b0;
    rf_wr_en = 1'b0;

    // fill every record first, so reads compare known data
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      sp_en         = 1'b1;
      sp_write      = 1'b1;
      sp_addr       = AW'(a);
      sp_wdata      = random_word();
      rf_wr_en      = 1'b1;
      rf_wr_addr    = AW'(a);
      rf_wr_data    = random_word();
      rf_wr_mask    = '1;
      sp_model[a]   = sp_wdata;
      rf_model[a]   = rf_wr_data;
      sp_written[a] = 1'b1;
      rf_written[a] = 1'b1;
    end

    for (cycle = 0; cycle < cycles_total; cycle++) begin
      @(negedge clk);
      if (sp_known && sp_rdata !== sp_expect) begin
        fail($sformatf("single-port read %h, expected %h", sp_rdata, sp_expect));
      end
      if (rf_known && rf_rd_data !== rf_expect) begin
        fail($sformatf("register-file read %h, expected %h", rf_rd_data, rf_expect));
      end

      // single port, read data holds across writes and idle cycles
      sp_en    = ($urandom_range(99) < 80);
      sp_write = $urandom_range(1);
      sp_addr  = AW'($urandom_range(DEPTH - 1));
      sp_wdata = random_word();
      if (sp_en && !sp_write) begin
        sp_expect = sp_model[sp_addr];
        sp_known  = 1'b1;
        sp_reads++;
      end
      if (sp_en && sp_write) begin
        sp_model[sp_addr] = sp_wdata;
      end

      // one read one write, a same-address pair returns the old data
      rf_rd_en   = ($urandom_range(99) < 70);
      rf_rd_addr = AW'($urandom_range(DEPTH - 1));
      rf_wr_en   = ($urandom_range(99) < 70);
      rf_wr_addr = ($urandom_range(3) == 0) ? rf_rd_addr : AW'($urandom_range(DEPTH - 1));
      rf_wr_data = random_word();
      rf_wr_mask = random_mask();
      if (rf_rd_en) begin
        rf_expect = rf_model[rf_rd_addr];
        rf_known  = 1'b1;
        rf_reads++;
      end
      if (rf_wr_en) begin
        rf_model[rf_wr_addr] = (rf_model[rf_wr_addr] & ~rf_wr_mask) | (rf_wr_data & rf_wr_mask);
        if (rf_wr_mask != '1) begin
          rf_masked++;
        end
      end
    end

    $display("FIGURE common_ram_sp_reads %0d", sp_reads);
    $display("FIGURE common_ram_1r1w_reads %0d", rf_reads);
    $display("FIGURE common_ram_1r1w_masked_writes %0d", rf_masked);
    if (rf_masked == 0) begin
      fail("no masked write");
    end
    if (DEPTH * WIDTH > u_sp.FLOP_MAX_BITS) begin
      $display("FIGURE common_ram_sp_macro %s tiles %0d", u_sp.MACRO.name(),
               u_sp.TILES_DEEP * u_sp.TILES_WIDE);
      $display("FIGURE common_ram_1r1w_macro %s tiles %0d", u_rf.MACRO.name(),
               u_rf.TILES_DEEP * u_rf.TILES_WIDE);
    end
    if (FORCE_MACRO) begin
      $display("FIGURE common_ram_1r1w_packed %s tiles %0d entries a word %0d", u_rf.MACRO.name(),
               u_rf.TILES_DEEP * u_rf.TILES_WIDE, u_rf.PACK);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    int unsigned ticks;
    ticks = 0;
    forever begin
      @(posedge clk);
      ticks++;
      if (ticks > 2 * cycles_total + 2 * DEPTH + 1000) begin
        $display("TEST FAILED: watchdog after %0d cycles", ticks);
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
