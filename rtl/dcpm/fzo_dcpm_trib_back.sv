// =============================================================================
// fzo_dcpm_trib_back.sv : tributary action and back-reporting RAMs of a lane
// =============================================================================

module fzo_dcpm_trib_back
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    localparam int unsigned SLOT_NUM  = STS_NUM / LANE_NUM,
    localparam int unsigned ENTRY_NUM = SLOT_NUM * TRIB_PER_STS,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    // reset sweep of the lane
    input logic               init_busy_i,
    input logic [ENTRY_W-1:0] init_addr_i,

    // pending clears, one bit per entry
    input logic [ENTRY_NUM-1:0] pending_i,

    // defect table writeback
    input logic               wb_valid_i,
    input logic [ENTRY_W-1:0] wb_entry_i,
    input logic               wb_ais_i,
    input logic [        1:0] wb_class_i,
    input logic               wb_rfi_i,
    input logic               wb_rei_tag_i,

    // take tag of the entry the defect table starts, one cycle later
    input  logic               tag_rd_i,
    input  logic [ENTRY_W-1:0] tag_entry_i,
    output logic               tag_o,

    // AIS lookup, one cycle after the request
    input  logic               ais_valid_i,
    input  logic [ENTRY_W-1:0] ais_entry_i,
    output logic               ais_o,

    // back-reporting request, one cycle after the request
    input  logic                        req_valid_i,
    input  logic                        req_take_i,
    input  logic          [ENTRY_W-1:0] req_entry_i,
    output fzo_back_rsp_t               rsp_o
);

  localparam logic [1:0] CLASS_NONE = 2'd0;
  localparam logic [1:0] CLASS_PAYLOAD = 2'd1;
  localparam logic [1:0] CLASS_SERVER = 2'd2;
  localparam logic [1:0] CLASS_CONN = 2'd3;

  typedef struct packed {
    logic [1:0] class_code;
    logic       rfi;
    logic       rei_tag;
  } rep_t;

  localparam int unsigned REP_W = $bits(rep_t);

  // ===========================================================================
  // Writeback of the defect table
  // ===========================================================================

  // The RAMs return the old word for a read in the cycle of a write, so the
  // write of that cycle is kept and replaces the read data one cycle later.
  rep_t wb_rep;
  logic wb_ais_q;
  rep_t wb_rep_q;

  assign wb_rep = '{class_code: wb_class_i, rfi: wb_rfi_i, rei_tag: wb_rei_tag_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_ais_q <= 1'b0;
      wb_rep_q <= '0;
    end else if (wb_valid_i) begin
      wb_ais_q <= wb_ais_i;
      wb_rep_q <= wb_rep;
    end
  end

  // ===========================================================================
  // AIS lookup
  // ===========================================================================

  logic               ais_wb_hit;
  logic               ais_valid_q;
  logic [ENTRY_W-1:0] ais_entry_q;
  logic               ais_masked_q;
  logic               ais_hit_q;
  logic               ram_ais;

  // A write of the entry in the cycle of the read has applied its pending
  // clear, so the entry answers from that write.
  assign ais_wb_hit = wb_valid_i && (wb_entry_i == ais_entry_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ais_valid_q  <= 1'b0;
      ais_entry_q  <= '0;
      ais_masked_q <= 1'b0;
      ais_hit_q    <= 1'b0;
    end else begin
      ais_valid_q  <= ais_valid_i;
      ais_entry_q  <= ais_entry_i;
      ais_masked_q <= init_busy_i || (pending_i[ais_entry_i] && !ais_wb_hit);
      ais_hit_q    <= ais_wb_hit;
    end
  end

  // Every lookup RAM is built from macros, packed by the write mask, in
  // every build. In flops they would take the lane past its 4,096 bits.
  fzo_ram_1r1w #(
      .DEPTH      (ENTRY_NUM),
      .WIDTH      (1),
      .FORCE_MACRO(1'b1)
  ) u_ais_ram (
      .clk      (clk),
      .rd_en_i  (ais_valid_i),
      .rd_addr_i(ais_entry_i),
      .rd_data_o(ram_ais),
      .wr_en_i  (init_busy_i || wb_valid_i),
      .wr_addr_i(init_busy_i ? init_addr_i : wb_entry_i),
      .wr_data_i(!init_busy_i && wb_ais_i)
  );

  assign ais_o = ais_valid_q && !ais_masked_q && (ais_hit_q ? wb_ais_q : ram_ais);

  logic unused_ais_entry;
  assign unused_ais_entry = ^ais_entry_q;

  // ===========================================================================
  // Back-reporting lookup and REI take
  // ===========================================================================

  // The pending REI is the difference of two tags. The defect table owns
  // rei_tag and sets it to the inverse of the take tag to raise the REI, and
  // a take copies rei_tag into the take tag, so each tag has one writer.
  logic               req_wb_hit;
  logic               req_valid_q;
  logic               req_take_q;
  logic [ENTRY_W-1:0] req_entry_q;
  logic               req_masked_q;
  logic               req_wb_hit_q;
  logic               req_take_hit_q;
  rep_t               ram_rep;
  logic               ram_take;
  rep_t               rep;
  logic [        1:0] rep_class;
  logic               take_tag;
  logic               rei_pending;
  logic               take_valid;
  logic               take_tag_q;

  assign req_wb_hit = wb_valid_i && (wb_entry_i == req_entry_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q    <= 1'b0;
      req_take_q     <= 1'b0;
      req_entry_q    <= '0;
      req_masked_q   <= 1'b0;
      req_wb_hit_q   <= 1'b0;
      req_take_hit_q <= 1'b0;
    end else begin
      req_valid_q    <= req_valid_i;
      req_take_q     <= req_take_i;
      req_entry_q    <= req_entry_i;
      req_masked_q   <= init_busy_i || (pending_i[req_entry_i] && !req_wb_hit);
      req_wb_hit_q   <= req_wb_hit;
      req_take_hit_q <= take_valid && (req_entry_q == req_entry_i);
    end
  end

  fzo_ram_1r1w #(
      .DEPTH      (ENTRY_NUM),
      .WIDTH      (REP_W),
      .FORCE_MACRO(1'b1)
  ) u_rep_ram (
      .clk      (clk),
      .rd_en_i  (req_valid_i),
      .rd_addr_i(req_entry_i),
      .rd_data_o(ram_rep),
      .wr_en_i  (init_busy_i || wb_valid_i),
      .wr_addr_i(init_busy_i ? init_addr_i : wb_entry_i),
      .wr_data_i(init_busy_i ? '0 : wb_rep)
  );

  assign rep = req_wb_hit_q ? wb_rep_q : ram_rep;
  assign take_tag = req_take_hit_q ? take_tag_q : ram_take;
  assign rei_pending = rep.rei_tag != take_tag;
  assign take_valid = req_valid_q && req_take_q && !req_masked_q && rei_pending;

  // A pending clear answers as a cleared entry, with class none
  assign rep_class = req_masked_q ? CLASS_NONE : rep.class_code;

  always_comb begin
    rsp_o = '0;
    if (req_valid_q) begin
      rsp_o.rei = 4'(rei_pending && !req_masked_q);
      rsp_o.rfi = rep.rfi && !req_masked_q;
      case (rep_class)
        CLASS_PAYLOAD: rsp_o.erdi = 3'b010;
        CLASS_SERVER:  rsp_o.erdi = 3'b101;
        CLASS_CONN:    rsp_o.erdi = 3'b110;
        default:       rsp_o.erdi = 3'b001;
      endcase
      rsp_o.rdi = (rep_class == CLASS_SERVER) || (sdh_i && (rep_class == CLASS_CONN));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_tag_q <= 1'b0;
    end else if (take_valid) begin
      take_tag_q <= rep.rei_tag;
    end
  end

  // Two copies of the take tag, one read by the lookup and one by the defect
  // table, both written by the take
  logic               take_wr_en;
  logic [ENTRY_W-1:0] take_wr_addr;
  logic               take_wr_data;
  logic               ram_tag;

  assign take_wr_en   = init_busy_i || take_valid;
  assign take_wr_addr = init_busy_i ? init_addr_i : req_entry_q;
  assign take_wr_data = !init_busy_i && rep.rei_tag;

  fzo_ram_1r1w #(
      .DEPTH      (ENTRY_NUM),
      .WIDTH      (1),
      .FORCE_MACRO(1'b1)
  ) u_take_ram (
      .clk      (clk),
      .rd_en_i  (req_valid_i),
      .rd_addr_i(req_entry_i),
      .rd_data_o(ram_take),
      .wr_en_i  (take_wr_en),
      .wr_addr_i(take_wr_addr),
      .wr_data_i(take_wr_data)
  );

  fzo_ram_1r1w #(
      .DEPTH      (ENTRY_NUM),
      .WIDTH      (1),
      .FORCE_MACRO(1'b1)
  ) u_tag_ram (
      .clk      (clk),
      .rd_en_i  (tag_rd_i),
      .rd_addr_i(tag_entry_i),
      .rd_data_o(ram_tag),
      .wr_en_i  (take_wr_en),
      .wr_addr_i(take_wr_addr),
      .wr_data_i(take_wr_data)
  );

  // ===========================================================================
  // Take tag towards the defect table
  // ===========================================================================

  logic               tag_hit_q;
  logic [ENTRY_W-1:0] tag_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_hit_q   <= 1'b0;
      tag_entry_q <= '0;
    end else if (tag_rd_i) begin
      tag_hit_q   <= take_valid && (req_entry_q == tag_entry_i);
      tag_entry_q <= tag_entry_i;
    end
  end

  // A take in the cycle of the read is missed by the RAM, and a take in the
  // cycle after it is not yet written.
  always_comb begin
    tag_o = tag_hit_q ? take_tag_q : ram_tag;
    if (take_valid && (req_entry_q == tag_entry_q)) begin
      tag_o = rep.rei_tag;
    end
  end

endmodule
