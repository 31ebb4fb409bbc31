// =============================================================================
// fzo_rx_soh_regs.sv : section and line monitor host registers
// =============================================================================

module fzo_rx_soh_regs #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  irq_o,

    output logic [1:0] cfg_j0_mode_o,
    output logic       cfg_m0m1_o,
    output logic       cfg_tim_en_o,
    output logic       cfg_tim_ais_o,
    output logic       cfg_ring_o,
    output logic       cfg_arch_1n_o,

    input logic                     sts_ais_i,
    input logic                     sts_rdi_i,
    input logic                     sts_tim_i,
    input logic                     sts_fop_i,
    input logic                     sts_fop_incons_i,
    input logic                     sts_fop_code_i,
    input logic                     sts_fop_mode_i,
    input logic                     sts_fop_chan_i,
    input logic                     sts_j0_valid_i,
    input fzo_pkg::fzo_byte_t       sts_j0_byte_i,
    input fzo_pkg::fzo_aps_t        sts_aps_i,
    input logic                     sts_k_change_i,
    input fzo_pkg::fzo_byte_t       sts_s1_i,
    input logic               [3:0] sts_s1_ql_i,
    input logic                     sts_s1_valid_i,
    input logic                     sts_s1_change_i,
    input logic                     sts_j0_accept_i,

    input logic [ 3:0] inc_b1_viol_i,
    input logic        inc_b1_eb_i,
    input logic [ 5:0] inc_b2_viol_i,
    input logic        inc_b2_eb_i,
    input logic [10:0] inc_rei_i,
    input logic        inc_rei_eb_i,
    input logic        inc_j0_crc_i,

    output logic [$clog2(STS_NUM/fzo_pkg::LANE_NUM)-1:0]       host_b2_idx_o,
    output logic [                fzo_pkg::LANE_NUM-1:0]       host_b2_clear_o,
    input  logic [                fzo_pkg::LANE_NUM-1:0][15:0] host_b2_count_i,

    output logic                     host_exp_write_o,
    output logic               [5:0] host_j0_idx_o,
    output fzo_pkg::fzo_byte_t       host_exp_wdata_o,
    input  fzo_pkg::fzo_byte_t       host_j0_exp_i,
    input  fzo_pkg::fzo_byte_t       host_j0_acc_i
);

  import fzo_pkg::*;

  localparam int unsigned B2_IDX_W = $clog2(STS_NUM / LANE_NUM);
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned COUNTER_NUM = 7;

  localparam logic [WIN_AW-1:0] ADDR_CFG = 18'h00000;
  localparam logic [WIN_AW-1:0] ADDR_STATUS = 18'h00001;
  localparam logic [WIN_AW-1:0] ADDR_APS = 18'h00002;
  localparam logic [WIN_AW-1:0] ADDR_SYNC = 18'h00003;
  localparam logic [WIN_AW-1:0] ADDR_IRQ_CHANGE = 18'h00004;
  localparam logic [WIN_AW-1:0] ADDR_IRQ_MASK = 18'h00005;
  localparam logic [WIN_AW-1:0] ADDR_COUNT_BASE = 18'h00010;
  localparam logic [WIN_AW-1:0] ADDR_B2_BASE = 18'h01000;
  localparam logic [WIN_AW-1:0] ADDR_J0_EXP = 18'h01100;
  localparam logic [WIN_AW-1:0] ADDR_J0_ACC = 18'h01140;

  typedef enum logic [2:0] {
    COUNT_B1_VIOL = 3'd0,
    COUNT_B1_EB   = 3'd1,
    COUNT_B2_VIOL = 3'd2,
    COUNT_B2_EB   = 3'd3,
    COUNT_REI     = 3'd4,
    COUNT_REI_EB  = 3'd5,
    COUNT_J0_CRC  = 3'd6
  } count_e;

  typedef struct packed {
    logic       arch_1n;
    logic       ring;
    logic       tim_ais;
    logic       tim_en;
    logic       m0m1;
    logic [1:0] j0_mode;
  } cfg_t;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic              ack_q;
  logic              take;
  logic              do_write;
  logic [WIN_AW-1:0] addr;
  logic              sel_cfg;
  logic              sel_status;
  logic              sel_aps;
  logic              sel_sync;
  logic              sel_irq_change;
  logic              sel_irq_mask;
  logic              sel_count;
  logic              sel_b2;
  logic              sel_exp;
  logic              sel_acc;
  logic              mapped;
  logic [       2:0] count_idx;
  logic [       7:0] b2_slot;

  assign take = win_req_i.req && !ack_q;
  assign do_write = take && win_req_i.write;
  assign addr = win_req_i.addr;
  assign count_idx = addr[2:0];
  assign b2_slot = addr[7:0];

  assign sel_cfg = (addr == ADDR_CFG);
  assign sel_status = (addr == ADDR_STATUS);
  assign sel_aps = (addr == ADDR_APS);
  assign sel_sync = (addr == ADDR_SYNC);
  assign sel_irq_change = (addr == ADDR_IRQ_CHANGE);
  assign sel_irq_mask = (addr == ADDR_IRQ_MASK);
  assign sel_count      = (addr[WIN_AW-1:3] == ADDR_COUNT_BASE[WIN_AW-1:3]) &&
                          (count_idx < 3'(COUNTER_NUM));
  assign sel_b2 = (addr[WIN_AW-1:8] == ADDR_B2_BASE[WIN_AW-1:8]) && (32'(b2_slot) < STS_NUM);
  assign sel_exp = (addr[WIN_AW-1:6] == ADDR_J0_EXP[WIN_AW-1:6]);
  assign sel_acc = (addr[WIN_AW-1:6] == ADDR_J0_ACC[WIN_AW-1:6]);
  assign mapped         = sel_cfg || sel_status || sel_aps || sel_sync || sel_irq_change ||
                          sel_irq_mask || sel_count || sel_b2 || sel_exp || sel_acc;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  cfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (do_write && sel_cfg) begin
      cfg_q <= win_req_i.wdata[$bits(cfg_t)-1:0];
    end
  end

  assign cfg_j0_mode_o = cfg_q.j0_mode;
  assign cfg_m0m1_o    = cfg_q.m0m1;
  assign cfg_tim_en_o  = cfg_q.tim_en;
  assign cfg_tim_ais_o = cfg_q.tim_ais;
  assign cfg_ring_o    = cfg_q.ring;
  assign cfg_arch_1n_o = cfg_q.arch_1n;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic             j0_toggle_q;
  logic [IRQ_W-1:0] irq_level;
  logic [IRQ_W-1:0] irq_change;
  logic [IRQ_W-1:0] irq_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j0_toggle_q <= 1'b0;
    end else if (sts_j0_accept_i) begin
      j0_toggle_q <= !j0_toggle_q;
    end
  end

  assign irq_level = {
    j0_toggle_q, sts_s1_change_i, sts_k_change_i, sts_fop_i, sts_tim_i, sts_rdi_i, sts_ais_i
  };

  fzo_irq_reg #(
      .WIDTH(IRQ_W)
  ) u_irq_reg (
      .clk         (clk),
      .rst_n       (rst_n),
      .level_i     (irq_level),
      .clear_i     (do_write && sel_irq_change),
      .clear_mask_i(win_req_i.wdata[IRQ_W-1:0]),
      .mask_write_i(do_write && sel_irq_mask),
      .mask_wdata_i(win_req_i.wdata[IRQ_W-1:0]),
      .change_o    (irq_change),
      .mask_o      (irq_mask),
      .irq_o       (irq_o)
  );

  // ===========================================================================
  // Line counters
  // ===========================================================================

  // A clear and an increment in one cycle leave the increment, so no event
  // is lost.
  fzo_data_t [COUNTER_NUM-1:0] count_q;
  fzo_data_t [COUNTER_NUM-1:0] count_inc;

  always_comb begin
    count_inc                = '0;
    count_inc[COUNT_B1_VIOL] = DATA_W'(inc_b1_viol_i);
    count_inc[COUNT_B1_EB]   = DATA_W'(inc_b1_eb_i);
    count_inc[COUNT_B2_VIOL] = DATA_W'(inc_b2_viol_i);
    count_inc[COUNT_B2_EB]   = DATA_W'(inc_b2_eb_i);
    count_inc[COUNT_REI]     = DATA_W'(inc_rei_i);
    count_inc[COUNT_REI_EB]  = DATA_W'(inc_rei_eb_i);
    count_inc[COUNT_J0_CRC]  = DATA_W'(inc_j0_crc_i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int i = 0; i < COUNTER_NUM; i++) begin
        if (do_write && sel_count && (count_idx == 3'(i))) begin
          count_q[i] <= count_inc[i];
        end else begin
          count_q[i] <= count_q[i] + count_inc[i];
        end
      end
    end
  end

  // ===========================================================================
  // Tables
  // ===========================================================================

  assign host_b2_idx_o    = B2_IDX_W'(b2_slot[7:2]);
  assign host_j0_idx_o    = addr[5:0];
  assign host_exp_write_o = do_write && sel_exp;
  assign host_exp_wdata_o = win_req_i.wdata[BYTE_W-1:0];

  always_comb begin
    host_b2_clear_o = '0;
    if (do_write && sel_b2) begin
      host_b2_clear_o[b2_slot[1:0]] = 1'b1;
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  fzo_data_t rdata;
  fzo_data_t status_word;
  fzo_data_t rdata_q;
  logic      err_q;

  always_comb begin
    status_word       = '0;
    status_word[0]    = sts_ais_i;
    status_word[1]    = sts_rdi_i;
    status_word[2]    = sts_tim_i;
    status_word[3]    = sts_fop_i;
    status_word[4]    = sts_j0_valid_i;
    status_word[5]    = sts_fop_incons_i;
    status_word[6]    = sts_fop_code_i;
    status_word[7]    = sts_fop_mode_i;
    status_word[15:8] = sts_j0_byte_i;
    status_word[16]   = sts_fop_chan_i;
  end

  always_comb begin
    rdata = '0;
    if (sel_cfg) begin
      rdata = DATA_W'(cfg_q);
    end else if (sel_status) begin
      rdata = status_word;
    end else if (sel_aps) begin
      rdata = {15'd0, sts_aps_i.fop, sts_aps_i.k2, sts_aps_i.k1};
    end else if (sel_sync) begin
      rdata = {19'd0, sts_s1_valid_i, sts_s1_ql_i, sts_s1_i};
    end else if (sel_irq_change) begin
      rdata = DATA_W'(irq_change);
    end else if (sel_irq_mask) begin
      rdata = DATA_W'(irq_mask);
    end else if (sel_count) begin
      rdata = count_q[count_idx];
    end else if (sel_b2) begin
      rdata = DATA_W'(host_b2_count_i[b2_slot[1:0]]);
    end else if (sel_exp) begin
      rdata = DATA_W'(host_j0_exp_i);
    end else if (sel_acc) begin
      rdata = DATA_W'(host_j0_acc_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= take;
      err_q   <= take && !mapped;
      rdata_q <= (take && !win_req_i.write) ? rdata : '0;
    end
  end

  assign win_rsp_o = '{ack: ack_q, err: err_q, rdata: rdata_q};

  // Byte strobes are ignored, every write is a whole word
  logic unused_fields;

  assign unused_fields = ^{win_req_i.wstrb, sts_aps_i.valid};

endmodule
