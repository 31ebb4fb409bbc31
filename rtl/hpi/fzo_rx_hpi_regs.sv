// =============================================================================
// fzo_rx_hpi_regs.sv : pointer interpreter registers and slot table
// =============================================================================

module fzo_rx_hpi_regs
  import fzo_pkg::*;
  import fzo_rx_hpi_pkg::*;
#(
    parameter int unsigned STS_NUM   = 192,
    parameter int unsigned GROUP_NUM = STS_NUM / 3
) (
    input logic clk,
    input logic rst_n,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,

    output logic                      vote_o,
    output logic      [GROUP_NUM-1:0] fixed_o,
    output fzo_conc_e [GROUP_NUM-1:0] fixed_level_o,

    output fzo_slot_t host_slot_o,
    input  fzo_data_t host_slot_data_i,

    input  logic lop_change_i,
    input  logic ais_change_i,
    input  logic any_lop_i,
    input  logic any_ais_i,
    output logic irq_o
);

  localparam logic [WIN_AW-1:0] ADDR_CTRL = 18'h00000;
  localparam logic [WIN_AW-1:0] ADDR_IRQ_CHG = 18'h00001;
  localparam logic [WIN_AW-1:0] ADDR_IRQ_MASK = 18'h00002;
  localparam logic [WIN_AW-1:0] ADDR_STATUS = 18'h00003;
  localparam logic [WIN_AW-1:0] ADDR_CONC = 18'h00040;
  localparam logic [WIN_AW-1:0] ADDR_SLOT = 18'h01000;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned CONC_W = 4;

  // ===========================================================================
  // Request capture
  // ===========================================================================

  logic                   act_q;
  logic                   write_q;
  logic      [WIN_AW-1:0] addr_q;
  logic      [CONC_W-1:0] wdata_q;
  logic                   wstrb_q;
  logic                   mapped;
  fzo_data_t              rdata_d;

  fzo_win_port #(
      .WDATA_W(CONC_W),
      .WSTRB_W(1)
  ) u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .win_req_i   (win_req_i),
      .win_rsp_o   (win_rsp_o),
      .act_o       (act_q),
      .write_o     (write_q),
      .addr_o      (addr_q),
      .wdata_o     (wdata_q),
      .wstrb_o     (wstrb_q),
      .mapped_i    (mapped),
      .rdata_i     (rdata_d),
      .wait_i      (1'b0),
      .late_i      (1'b0),
      .late_rdata_i('0)
  );

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic is_ctrl;
  logic is_chg;
  logic is_mask;
  logic is_status;
  logic is_conc;
  logic is_slot;

  assign is_ctrl   = addr_q == ADDR_CTRL;
  assign is_chg    = addr_q == ADDR_IRQ_CHG;
  assign is_mask   = addr_q == ADDR_IRQ_MASK;
  assign is_status = addr_q == ADDR_STATUS;
  assign is_conc   = (addr_q >= ADDR_CONC) && (addr_q < ADDR_CONC + WIN_AW'(GROUP_NUM));
  assign is_slot   = (addr_q >= ADDR_SLOT) && (addr_q < ADDR_SLOT + WIN_AW'(STS_NUM));
  assign mapped    = is_ctrl || is_chg || is_mask || is_status || is_conc || is_slot;

  logic [GROUP_NUM-1:0] conc_sel;
  logic                 byte0_write;

  assign byte0_write = act_q && write_q && wstrb_q;
  assign host_slot_o = fzo_slot_t'(addr_q - ADDR_SLOT);

  always_comb begin
    for (int g = 0; g < GROUP_NUM; g++) begin
      conc_sel[g] = is_conc && (addr_q[$clog2(GROUP_NUM)-1:0] == g[$clog2(GROUP_NUM)-1:0]);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                             vote_q;
  logic [GROUP_NUM-1:0][CONC_W-1:0] conc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_q <= 1'b0;
    end else if (byte0_write && is_ctrl) begin
      vote_q <= wdata_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conc_q <= '0;
    end else begin
      for (int g = 0; g < GROUP_NUM; g++) begin
        if (byte0_write && conc_sel[g]) conc_q[g] <= wdata_q[CONC_W-1:0];
      end
    end
  end

  assign vote_o = vote_q;

  always_comb begin
    for (int g = 0; g < GROUP_NUM; g++) begin
      fixed_o[g]       = conc_q[g][CONC_W-1];
      fixed_level_o[g] = fzo_conc_e'(conc_q[g][CONC_W-2:0]);
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  // Each change pulse toggles a level, so back-to-back changes are all seen.
  logic [IRQ_W-1:0] toggle_q;
  logic [IRQ_W-1:0] irq_change;
  logic [IRQ_W-1:0] irq_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_q <= '0;
    end else begin
      toggle_q <= toggle_q ^ {ais_change_i, lop_change_i};
    end
  end

  fzo_irq_reg #(
      .WIDTH(IRQ_W)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .level_i     (toggle_q),
      .clear_i     (byte0_write && is_chg),
      .clear_mask_i(wdata_q[IRQ_W-1:0]),
      .mask_write_i(byte0_write && is_mask),
      .mask_wdata_i(wdata_q[IRQ_W-1:0]),
      .change_o    (irq_change),
      .mask_o      (irq_mask),
      .irq_o       (irq_o)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    rdata_d = '0;
    if (is_ctrl) rdata_d[0] = vote_q;
    if (is_chg) rdata_d[IRQ_W-1:0] = irq_change;
    if (is_mask) rdata_d[IRQ_W-1:0] = irq_mask;
    if (is_status) rdata_d[1:0] = {any_ais_i, any_lop_i};
    for (int g = 0; g < GROUP_NUM; g++) begin
      if (conc_sel[g]) rdata_d[CONC_W-1:0] = conc_q[g];
    end
    if (is_slot) rdata_d = host_slot_data_i;
  end

endmodule
