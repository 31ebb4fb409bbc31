// =============================================================================
// fzo_rx_lpi_regs.sv : low-order pointer interpreter registers
// =============================================================================

module fzo_rx_lpi_regs
  import fzo_pkg::*;
  import fzo_rx_lpi_pkg::*;
#(
    parameter  int unsigned STS_NUM = 192,
    localparam int unsigned WORD_IW = $clog2(STS_NUM / 4)
) (
    input logic clk,
    input logic rst_n,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,

    output logic                      vote_o,
    output logic                      ss_check_o,
    output lpi_struct_t [STS_NUM-1:0] slot_cfg_o,

    // slot tables of the lanes
    output fzo_slot_t   host_slot_o,
    input  lpi_struct_t host_act_i,
    // verilator lint_off UNUSEDSIGNAL
    input  lpi_mf_t     host_mf_i,
    // verilator lint_on UNUSEDSIGNAL

    // tributary records in the lane memories
    output logic       [LANE_NUM-1:0] host_lane_req_o,
    output logic       [ WORD_IW-1:0] host_lane_word_o,
    output lpi_tslot_t                host_lane_tslot_o,
    input  logic       [LANE_NUM-1:0] lane_host_ack_i,
    input  lpi_rec_t   [LANE_NUM-1:0] lane_host_rec_i,
    input  logic       [LANE_NUM-1:0] lane_host_pend_i,

    input  logic lop_change_i,
    input  logic ais_change_i,
    input  logic lom_change_i,
    input  logic any_lom_i,
    input  logic init_busy_i,
    output logic irq_o
);

  localparam logic [WIN_AW-1:0] ADDR_CTRL = 18'h00000;
  localparam logic [WIN_AW-1:0] ADDR_IRQ_CHG = 18'h00001;
  localparam logic [WIN_AW-1:0] ADDR_IRQ_MASK = 18'h00002;
  localparam logic [WIN_AW-1:0] ADDR_STATUS = 18'h00003;
  localparam logic [WIN_AW-1:0] ADDR_SLOT = 18'h00100;
  localparam logic [WIN_AW-1:0] ADDR_ACTIVE = 18'h00200;
  localparam logic [WIN_AW-1:0] ADDR_PATH = 18'h00300;
  localparam logic [WIN_AW-1:0] ADDR_TRIB = 18'h02000;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned TRIB_SPAN = 32;

  // ===========================================================================
  // Request capture
  // ===========================================================================

  logic                   act_q;
  logic                   trib_wait_q;
  logic                   write_q;
  logic      [WIN_AW-1:0] addr_q;
  logic      [      15:0] wdata_q;
  logic      [       1:0] wstrb_q;
  logic                   trib_read;
  logic                   trib_done;
  logic                   mapped;
  fzo_data_t              rdata_d;
  fzo_data_t              trib_word;

  // A TRIB read waits for its lane memory, every other access is answered at once.
  fzo_win_port #(
      .WDATA_W(16),
      .WSTRB_W(2)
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
      .wait_i      (trib_read),
      .late_i      (trib_done),
      .late_rdata_i(trib_word)
  );

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic      is_ctrl;
  logic      is_chg;
  logic      is_mask;
  logic      is_status;
  logic      is_slot;
  logic      is_active;
  logic      is_path;
  logic      is_trib;
  fzo_slot_t slot_sel;
  fzo_slot_t trib_slot;

  assign is_ctrl = addr_q == ADDR_CTRL;
  assign is_chg = addr_q == ADDR_IRQ_CHG;
  assign is_mask = addr_q == ADDR_IRQ_MASK;
  assign is_status = addr_q == ADDR_STATUS;
  assign is_slot = (addr_q >= ADDR_SLOT) && (addr_q < ADDR_SLOT + WIN_AW'(STS_NUM));
  assign is_active = (addr_q >= ADDR_ACTIVE) && (addr_q < ADDR_ACTIVE + WIN_AW'(STS_NUM));
  assign is_path = (addr_q >= ADDR_PATH) && (addr_q < ADDR_PATH + WIN_AW'(STS_NUM));
  assign is_trib   = (addr_q >= ADDR_TRIB) && (addr_q < ADDR_TRIB + WIN_AW'(TRIB_SPAN * STS_NUM))
                   && (addr_q[4:0] < 5'(TRIB_PER_STS));
  assign mapped    = is_ctrl || is_chg || is_mask || is_status || is_slot || is_active || is_path
                   || is_trib;
  assign slot_sel = SLOT_W'(addr_q[7:0]);
  assign trib_slot = SLOT_W'(addr_q[12:5]);

  assign trib_read = is_trib && !write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trib_wait_q <= 1'b0;
    end else if (act_q && trib_read) begin
      trib_wait_q <= 1'b1;
    end else if (trib_done) begin
      trib_wait_q <= 1'b0;
    end
  end

  assign trib_done         = trib_wait_q && lane_host_ack_i[trib_slot[LANE_W-1:0]];
  assign host_lane_word_o  = WORD_IW'(trib_slot >> LANE_W);
  assign host_lane_tslot_o = addr_q[4:0];
  assign host_slot_o       = is_trib ? trib_slot : slot_sel;

  always_comb begin
    host_lane_req_o                        = '0;
    host_lane_req_o[trib_slot[LANE_W-1:0]] = trib_wait_q;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                      byte0_write;
  logic                      byte1_write;
  logic                      vote_q;
  logic                      ss_check_q;
  lpi_struct_t [STS_NUM-1:0] slot_q;

  assign byte0_write = act_q && write_q && wstrb_q[0];
  assign byte1_write = act_q && write_q && wstrb_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_q     <= 1'b0;
      ss_check_q <= 1'b0;
    end else if (byte0_write && is_ctrl) begin
      vote_q     <= wdata_q[0];
      ss_check_q <= wdata_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (is_slot) begin
      if (byte0_write) slot_q[slot_sel][7:0] <= wdata_q[7:0];
      if (byte1_write) slot_q[slot_sel][15:8] <= wdata_q[15:8];
    end
  end

  assign vote_o     = vote_q;
  assign ss_check_o = ss_check_q;
  assign slot_cfg_o = slot_q;

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [IRQ_W-1:0] toggle_q;
  logic [IRQ_W-1:0] irq_change;
  logic [IRQ_W-1:0] irq_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_q <= '0;
    end else begin
      toggle_q <= toggle_q ^ {lom_change_i, ais_change_i, lop_change_i};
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

  // The host sees the offset, state and counts of a record
  /* verilator lint_off UNUSEDSIGNAL */
  lpi_rec_t  trib_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  fzo_data_t path_word;

  assign trib_rec = lane_host_rec_i[trib_slot[LANE_W-1:0]];

  always_comb begin
    trib_word        = '0;
    trib_word[9:0]   = trib_rec.off;
    trib_word[12:10] = trib_rec.state;
    trib_word[23:16] = trib_rec.inc_num;
    trib_word[31:24] = trib_rec.dec_num;
    if (lane_host_pend_i[trib_slot[LANE_W-1:0]]) begin
      trib_word        = '0;
      trib_word[12:10] = PTR_LOP;
      trib_word[13]    = 1'b1;
    end
  end

  always_comb begin
    path_word = '0;
    if (host_mf_i.run) begin
      path_word[1:0]  = host_mf_i.phase;
      path_word[2]    = host_mf_i.im;
      path_word[3]    = host_mf_i.lom;
      path_word[4]    = 1'b1;
      path_word[7:5]  = host_mf_i.seq;
      path_word[11:8] = host_mf_i.oom;
    end
  end

  always_comb begin
    rdata_d = '0;
    if (is_ctrl) rdata_d[1:0] = {ss_check_q, vote_q};
    if (is_chg) rdata_d[IRQ_W-1:0] = irq_change;
    if (is_mask) rdata_d[IRQ_W-1:0] = irq_mask;
    if (is_status) rdata_d[1:0] = {init_busy_i, any_lom_i};
    if (is_slot) rdata_d[STRUCT_W-1:0] = slot_q[slot_sel];
    if (is_active) rdata_d[STRUCT_W-1:0] = host_act_i;
    if (is_path) rdata_d = path_word;
  end

endmodule
